// Lint waivers for the RTL

`verilator_config

// Every waiver names its rule, file and lines, with the reason on the line above it.
