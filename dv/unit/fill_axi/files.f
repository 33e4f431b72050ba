rtl/ngb_pkg.sv
rtl/ngb_fifo.sv
rtl/ngb_fill_axi.sv
-f dv/unit/common/files.f
dv/unit/common/ngb_unit_axi_pkg.sv
