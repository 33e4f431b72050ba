rtl/ngb_pkg.sv
rtl/ngb_sram_sp.sv
rtl/ngb_fbuf.sv
-f dv/unit/common/files.f
