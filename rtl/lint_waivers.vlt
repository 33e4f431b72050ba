// Lint waivers for the RTL

`verilator_config

// Every waiver names its rule, file and lines, with the reason on the line above it.

// Package constants describe the formats for every unit, so some are unused in a build.
lint_off -rule UNUSEDPARAM -file "*rtl/ngb_pkg.sv"

// The specification ignores APB protection, so PPROT reaches no logic.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ngb_top_*.sv" -match "*i_pprot*"

// Pass 1 does not read the mode bits, the odd-image fields or the thinning fields of the job configuration.
lint_off -rule UNUSEDSIGNAL -file "*rtl/ngb_grad.sv" -match "*'i_config'[286:207,132:128,31:0]*"
