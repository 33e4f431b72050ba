rtl/ngb_sync.sv
