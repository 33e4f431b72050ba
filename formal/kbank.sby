[tasks]
prove
bmc

[options]
prove: mode prove
prove: depth 4
bmc: mode bmc
bmc: depth 26
bmc: skip 12

[engines]
smtbmc bitwuzla

[script]
# Read arrays as flops, the pool compares every file's count and tag in one cycle
prove: read_slang -DFORMAL --no-implicit-memories ngb_pkg.sv ngb_clock_gate.sv ngb_formal_sram_sp.sv ngb_kbank.sv ngb_formal_reset.sv ngb_formal_kbank.sv --top ngb_formal_kbank
bmc: read_slang -DFORMAL -DNGB_FORMAL_NO_COEFFICIENTS --no-implicit-memories ngb_pkg.sv ngb_clock_gate.sv ngb_formal_sram_sp.sv ngb_kbank.sv ngb_formal_reset.sv ngb_formal_kbank.sv --top ngb_formal_kbank
prep -top ngb_formal_kbank
# Turn each clock gate into an enable on the flops behind it, so that one clock remains
flatten
formalff -declockgate
opt_clean

[files]
../rtl/ngb_pkg.sv
../rtl/ngb_clock_gate.sv
../rtl/ngb_kbank.sv
ngb_formal_sram_sp.sv
ngb_formal_reset.sv
ngb_formal_kbank.sv
