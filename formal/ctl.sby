[tasks]
mem
stream
csr

[options]
mode prove
depth 10

[engines]
smtbmc yices

[script]
mem: read_slang -DFORMAL ngb_pkg.sv ngb_ctl.sv ngb_formal_reset.sv ngb_formal_ctl.sv --top ngb_formal_ctl
stream: read_slang -DFORMAL -G SENSOR_BUILD=1 ngb_pkg.sv ngb_ctl.sv ngb_formal_reset.sv ngb_formal_ctl.sv --top ngb_formal_ctl
csr: read_slang -DFORMAL -DNGB_FORMAL_CSR ngb_pkg.sv ngb_ctl.sv ngb_formal_reset.sv ngb_formal_ctl.sv --top ngb_formal_ctl
# Drop the assumptions and assertions inside the sequencer so that every input stays free
~csr: select -set inside_ctl a:src=*ngb_ctl.sv*
~csr: chformal -remove @inside_ctl
prep -top ngb_formal_ctl

[files]
../rtl/ngb_pkg.sv
../rtl/ngb_ctl.sv
ngb_formal_reset.sv
ngb_formal_ctl.sv
