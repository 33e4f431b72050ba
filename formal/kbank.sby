[tasks]
prove

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -DFORMAL ngb_pkg.sv ngb_formal_sram_sp.sv ngb_kbank.sv ngb_formal_reset.sv ngb_formal_kbank.sv --top ngb_formal_kbank
prep -top ngb_formal_kbank

[files]
../rtl/ngb_pkg.sv
../rtl/ngb_kbank.sv
ngb_formal_sram_sp.sv
ngb_formal_reset.sv
ngb_formal_kbank.sv
