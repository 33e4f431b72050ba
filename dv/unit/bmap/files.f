rtl/ngb_pkg.sv
rtl/ngb_sram_sp.sv
rtl/ngb_bmap.sv
-f dv/unit/common/files.f
