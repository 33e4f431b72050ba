rtl/ngb_sram_sp.sv
