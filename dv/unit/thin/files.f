rtl/ngb_pkg.sv
rtl/ngb_fifo.sv
rtl/ngb_sram_sp.sv
rtl/ngb_thin_decide.sv
rtl/ngb_thin_pack.sv
rtl/ngb_thin_pass.sv
rtl/ngb_thin.sv
-f dv/unit/common/files.f
