rtl/ngb_sync.sv
-f dv/unit/common/files.f
