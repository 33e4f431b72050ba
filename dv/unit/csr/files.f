-f dv/unit/ctl/files.f
dv/unit/ctl/tb_ctl.sv
