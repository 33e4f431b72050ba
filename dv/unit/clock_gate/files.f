rtl/ngb_clock_gate.sv
