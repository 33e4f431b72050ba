rtl/ngb_pkg.sv
rtl/ngb_gabor_pkg.sv
rtl/ngb_fifo.sv
rtl/ngb_gabor_plan.sv
-f dv/unit/common/files.f
