rtl/ngb_pkg.sv
rtl/ngb_cordic.sv
rtl/ngb_orient.sv
dv/model/ngb_model_dpi_pkg.sv
dv/model/ngb_model.c
dv/model/ngb_model_dpi.c
-f dv/unit/common/files.f
