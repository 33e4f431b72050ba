rtl/ngb_pkg.sv
rtl/ngb_sram_sp.sv
rtl/ngb_kbank.sv
dv/unit/kbank/kbank_ref.c
