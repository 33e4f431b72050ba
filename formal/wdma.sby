[tasks]
address
write
data_even
data_odd
data_quad_even
data_quad_odd
data_map
data_bits
address_bmc
quad_data_bmc
quad_credit_bmc

[options]
address: mode prove
write: mode prove
data_even: mode prove
data_odd: mode prove
data_quad_even: mode prove
data_quad_odd: mode prove
data_map: mode prove
data_bits: mode prove
address: depth 3
write: depth 3
data_even: depth 2
data_odd: depth 2
data_quad_even: depth 2
data_quad_odd: depth 2
data_map: depth 2
data_bits: depth 2
address_bmc: mode bmc
address_bmc: depth 6
quad_data_bmc: mode bmc
quad_data_bmc: depth 22
quad_credit_bmc: mode bmc
quad_credit_bmc: depth 26

[engines]
address: smtbmc bitwuzla
write: smtbmc bitwuzla
data_even: smtbmc bitwuzla
data_odd: smtbmc bitwuzla
data_quad_even: smtbmc bitwuzla
data_quad_odd: smtbmc bitwuzla
data_map: smtbmc bitwuzla
data_bits: smtbmc bitwuzla
address_bmc: smtbmc bitwuzla
quad_data_bmc: abc bmc3
quad_credit_bmc: abc bmc3

[script]
data_map: read_slang -DFORMAL -DNGB_FORMAL_WRITE -DNGB_FORMAL_DATA_MAP ngb_pkg.sv ngb_fifo.sv ngb_wdma_bits.sv ngb_wdma.sv ngb_formal_reset.sv ngb_formal_wdma.sv --top ngb_formal_wdma
data_bits: read_slang -DFORMAL -DNGB_FORMAL_WRITE -DNGB_FORMAL_DATA_BITS ngb_pkg.sv ngb_fifo.sv ngb_wdma_bits.sv ngb_wdma.sv ngb_formal_reset.sv ngb_formal_wdma.sv --top ngb_formal_wdma
data_even: read_slang -DFORMAL -DNGB_FORMAL_WRITE -DNGB_FORMAL_DATA_IMAGE -DNGB_FORMAL_EVEN_ROW ngb_pkg.sv ngb_fifo.sv ngb_wdma_bits.sv ngb_wdma.sv ngb_formal_reset.sv ngb_formal_wdma.sv --top ngb_formal_wdma
data_odd: read_slang -DFORMAL -DNGB_FORMAL_WRITE -DNGB_FORMAL_DATA_IMAGE -DNGB_FORMAL_ODD_ROW ngb_pkg.sv ngb_fifo.sv ngb_wdma_bits.sv ngb_wdma.sv ngb_formal_reset.sv ngb_formal_wdma.sv --top ngb_formal_wdma
data_quad_even: read_slang -DFORMAL -DNGB_FORMAL_WRITE -DNGB_FORMAL_DATA_IMAGE -DNGB_FORMAL_ODD_IMAGE -DNGB_FORMAL_EVEN_ROW ngb_pkg.sv ngb_fifo.sv ngb_wdma_bits.sv ngb_wdma.sv ngb_formal_reset.sv ngb_formal_wdma.sv --top ngb_formal_wdma
data_quad_odd: read_slang -DFORMAL -DNGB_FORMAL_WRITE -DNGB_FORMAL_DATA_IMAGE -DNGB_FORMAL_ODD_IMAGE -DNGB_FORMAL_ODD_ROW ngb_pkg.sv ngb_fifo.sv ngb_wdma_bits.sv ngb_wdma.sv ngb_formal_reset.sv ngb_formal_wdma.sv --top ngb_formal_wdma
address: read_slang -DFORMAL ngb_pkg.sv ngb_fifo.sv ngb_wdma_bits.sv ngb_wdma.sv ngb_formal_reset.sv ngb_formal_wdma.sv --top ngb_formal_wdma
write: read_slang -DFORMAL -DNGB_FORMAL_WRITE ngb_pkg.sv ngb_fifo.sv ngb_wdma_bits.sv ngb_wdma.sv ngb_formal_reset.sv ngb_formal_wdma.sv --top ngb_formal_wdma
# The bounded task of the deliberate test bugs checks the first steps of a job
address_bmc: read_slang -DFORMAL ngb_pkg.sv ngb_fifo.sv ngb_wdma_bits.sv ngb_wdma.sv ngb_formal_reset.sv ngb_formal_wdma.sv --top ngb_formal_wdma
# The bounded tasks of the odd-image test bugs reach the first odd bursts. They read arrays as
# flops, so that the replay of a trace takes seconds instead of minutes.
quad_data_bmc: read_slang -DFORMAL -DNGB_FORMAL_QUAD_BMC -DNGB_FORMAL_QUAD_DATA --no-implicit-memories ngb_pkg.sv ngb_fifo.sv ngb_wdma_bits.sv ngb_wdma.sv ngb_formal_reset.sv ngb_formal_wdma.sv --top ngb_formal_wdma
quad_credit_bmc: read_slang -DFORMAL -DNGB_FORMAL_QUAD_BMC --no-implicit-memories ngb_pkg.sv ngb_fifo.sv ngb_wdma_bits.sv ngb_wdma.sv ngb_formal_reset.sv ngb_formal_wdma.sv --top ngb_formal_wdma
prep -top ngb_formal_wdma
# Fill out-of-range shifts with zeros, because the AIGER model of abc takes no x bits
quad_data_bmc: chtype -map $shiftx $shift

[files]
../rtl/ngb_pkg.sv
../rtl/ngb_fifo.sv
../rtl/ngb_wdma_bits.sv
../rtl/ngb_wdma.sv
ngb_formal_reset.sv
ngb_formal_wdma.sv
