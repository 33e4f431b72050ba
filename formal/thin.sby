[tasks]
decide

[options]
decide: mode prove
decide: depth 1

[engines]
decide: smtbmc yices

[script]
decide: read_slang -DFORMAL ngb_pkg.sv ngb_thin_decide.sv ngb_formal_thin_decide.sv --top ngb_formal_thin_decide
decide: prep -top ngb_formal_thin_decide

[files]
../rtl/ngb_pkg.sv
../rtl/ngb_thin_decide.sv
ngb_formal_thin_decide.sv
