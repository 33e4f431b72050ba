rtl/ngb_pkg.sv
rtl/ngb_gabor_pkg.sv
rtl/ngb_clock_gate.sv
rtl/ngb_fifo.sv
rtl/ngb_gabor_plan.sv
rtl/ngb_gabor_blend.sv
-f dv/unit/common/files.f
