rtl/ngb_pkg.sv
rtl/ngb_fifo.sv
rtl/ngb_fill_axi.sv
