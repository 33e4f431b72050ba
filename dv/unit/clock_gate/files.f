rtl/ngb_clock_gate.sv
-f dv/unit/common/files.f
