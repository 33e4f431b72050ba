[tasks]
prove full_read
bmc
bmc_timing
cover full_read

[options]
prove: mode prove
prove: depth 3
bmc: mode bmc
bmc: depth 14
bmc_timing: mode bmc
bmc_timing: depth 16
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc bitwuzla
bmc: smtbmc bitwuzla
bmc_timing: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
# Read arrays as flops, so that counterexample traces map back to signal names
full_read: read_slang -DFORMAL --no-implicit-memories ngb_pkg.sv ngb_gabor_pkg.sv ngb_clock_gate.sv ngb_gabor_blend.sv ngb_formal_reset.sv ngb_formal_blend.sv --top ngb_formal_blend
bmc: read_slang -DFORMAL -DNGB_FORMAL_NO_HELPERS -DNGB_FORMAL_NO_BYTES --no-implicit-memories ngb_pkg.sv ngb_gabor_pkg.sv ngb_clock_gate.sv ngb_gabor_blend.sv ngb_formal_reset.sv ngb_formal_blend.sv --top ngb_formal_blend
# Check the output timing only, with the tree result tied to 0
bmc_timing: read_slang -DFORMAL -DNGB_FORMAL_NO_HELPERS -DNGB_FORMAL_TIMING_ONLY -DNGB_FORMAL_ZERO_ACC --no-implicit-memories ngb_pkg.sv ngb_gabor_pkg.sv ngb_clock_gate.sv ngb_gabor_blend.sv ngb_formal_reset.sv ngb_formal_blend.sv --top ngb_formal_blend
prep -top ngb_formal_blend
# Turn each clock gate into an enable on the flops behind it, so that one clock remains
flatten
formalff -declockgate
opt_clean
~cover: chformal -cover -remove

[files]
../rtl/ngb_pkg.sv
../rtl/ngb_gabor_pkg.sv
../rtl/ngb_clock_gate.sv
../rtl/ngb_gabor_blend.sv
ngb_formal_reset.sv
ngb_formal_blend.sv
