rtl/ngb_pkg.sv
rtl/ngb_fifo.sv
rtl/ngb_wdma_bits.sv
rtl/ngb_wdma.sv
-f dv/unit/common/files.f
dv/unit/common/ngb_unit_axi_pkg.sv
