rtl/ngb_pkg.sv
rtl/ngb_sram_sp.sv
rtl/ngb_clock_gate.sv
rtl/ngb_sync.sv
rtl/ngb_csr.sv
rtl/ngb_ctl.sv
rtl/ngb_fbuf.sv
rtl/ngb_bmap.sv
rtl/ngb_grad.sv
rtl/ngb_orient.sv
rtl/ngb_segm.sv
rtl/ngb_freq.sv
rtl/ngb_kbank.sv
rtl/ngb_gabor.sv
rtl/ngb_wdma.sv
rtl/ngb_engine.sv
rtl/ngb_fill_axi.sv
rtl/ngb_top_mem.sv
