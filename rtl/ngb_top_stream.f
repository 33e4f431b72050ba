rtl/ngb_pkg.sv
rtl/ngb_gabor_pkg.sv
rtl/ngb_freq_pkg.sv
rtl/ngb_sram_sp.sv
rtl/ngb_clock_gate.sv
rtl/ngb_sync.sv
rtl/ngb_fifo.sv
rtl/ngb_csr.sv
rtl/ngb_ctl.sv
rtl/ngb_fbuf.sv
rtl/ngb_bmap.sv
rtl/ngb_grad.sv
rtl/ngb_cordic.sv
rtl/ngb_orient.sv
rtl/ngb_morph.sv
rtl/ngb_segm.sv
rtl/ngb_freq_walk.sv
rtl/ngb_freq_peaks.sv
rtl/ngb_freq_fill.sv
rtl/ngb_freq_sequencer.sv
rtl/ngb_freq.sv
rtl/ngb_kbank.sv
rtl/ngb_gabor_add_level.sv
rtl/ngb_gabor_records.sv
rtl/ngb_gabor_plan.sv
rtl/ngb_gabor_issue.sv
rtl/ngb_gabor_prenorm.sv
rtl/ngb_gabor_column.sv
rtl/ngb_gabor_window.sv
rtl/ngb_gabor_tree.sv
rtl/ngb_gabor_blend.sv
rtl/ngb_gabor.sv
rtl/ngb_wdma_bits.sv
rtl/ngb_wdma.sv
rtl/ngb_thin_decide.sv
rtl/ngb_thin_pack.sv
rtl/ngb_thin_pass.sv
rtl/ngb_thin.sv
rtl/ngb_engine.sv
rtl/ngb_fill_stream.sv
rtl/ngb_top_stream.sv
