rtl/ngb_pkg.sv
rtl/ngb_morph.sv
rtl/ngb_segm.sv
dv/model/ngb_model_dpi_pkg.sv
dv/model/ngb_model.c
dv/model/ngb_model_dpi.c
-f dv/unit/common/files.f
