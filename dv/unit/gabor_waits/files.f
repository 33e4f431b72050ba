rtl/ngb_pkg.sv
rtl/ngb_gabor_pkg.sv
rtl/ngb_sram_sp.sv
rtl/ngb_fifo.sv
rtl/ngb_clock_gate.sv
rtl/ngb_kbank.sv
rtl/ngb_gabor_add_level.sv
rtl/ngb_gabor_records.sv
rtl/ngb_gabor_plan.sv
rtl/ngb_gabor_issue.sv
rtl/ngb_gabor_prenorm.sv
rtl/ngb_gabor_column.sv
rtl/ngb_gabor_window.sv
rtl/ngb_gabor_tree.sv
rtl/ngb_gabor_blend.sv
rtl/ngb_gabor.sv
-f dv/unit/common/files.f
