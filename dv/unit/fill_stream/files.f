rtl/ngb_pkg.sv
rtl/ngb_fill_stream.sv
-f dv/unit/common/files.f
