// Shared unit testbench helpers
dv/unit/common/ngb_unit_pkg.sv
dv/unit/common/ngb_unit_clock.sv
