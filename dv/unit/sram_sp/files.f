rtl/ngb_sram_sp.sv
-f dv/unit/common/files.f
