rtl/ngb_pkg.sv
rtl/ngb_sram_sp.sv
rtl/ngb_clock_gate.sv
rtl/ngb_kbank.sv
dv/unit/common/ngb_kernel_ref.c
-f dv/unit/common/files.f
