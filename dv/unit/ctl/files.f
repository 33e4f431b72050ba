rtl/ngb_pkg.sv
rtl/ngb_sync.sv
rtl/ngb_csr.sv
rtl/ngb_ctl.sv
-f dv/unit/common/files.f
