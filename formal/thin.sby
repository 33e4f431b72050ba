[tasks]
decide
bank full_read proof
bank_bmc pass4_read proof
bank_cover pass4_read

[options]
decide: mode prove
decide: depth 1
bank: mode prove
bank: depth 2
bank_bmc: mode bmc
bank_bmc: depth 20
bank_cover: mode cover
bank_cover: depth 16

[engines]
decide: smtbmc yices
bank: smtbmc bitwuzla
bank_bmc: smtbmc bitwuzla
bank_cover: smtbmc bitwuzla

[script]
decide: read_slang -DFORMAL ngb_pkg.sv ngb_thin_decide.sv ngb_formal_thin_decide.sv --top ngb_formal_thin_decide
decide: prep -top ngb_formal_thin_decide
full_read: read_slang -DFORMAL ngb_pkg.sv ngb_fifo.sv ngb_formal_sram_sp.sv ngb_thin_decide.sv ngb_thin_pack.sv ngb_thin_pass.sv ngb_thin.sv ngb_formal_reset.sv ngb_formal_thin.sv --top ngb_formal_thin
# The bounded tasks start pass 4 from reset without pass 3
pass4_read: read_slang -DFORMAL -DNGB_FORMAL_PASS4_ONLY ngb_pkg.sv ngb_fifo.sv ngb_formal_sram_sp.sv ngb_thin_decide.sv ngb_thin_pack.sv ngb_thin_pass.sv ngb_thin.sv ngb_formal_reset.sv ngb_formal_thin.sv --top ngb_formal_thin
~decide: prep -top ngb_formal_thin
proof: chformal -cover -remove

[files]
../rtl/ngb_pkg.sv
../rtl/ngb_fifo.sv
../rtl/ngb_thin_decide.sv
../rtl/ngb_thin_pack.sv
../rtl/ngb_thin_pass.sv
../rtl/ngb_thin.sv
ngb_formal_sram_sp.sv
ngb_formal_reset.sv
ngb_formal_thin_decide.sv
ngb_formal_thin.sv
