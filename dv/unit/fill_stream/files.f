rtl/ngb_pkg.sv
rtl/ngb_fill_stream.sv
