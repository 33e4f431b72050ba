rtl/ngb_pkg.sv
rtl/ngb_freq_pkg.sv
rtl/ngb_sram_sp.sv
rtl/ngb_fbuf.sv
rtl/ngb_bmap.sv
rtl/ngb_freq_walk.sv
rtl/ngb_freq_peaks.sv
rtl/ngb_freq_fill.sv
rtl/ngb_freq_sequencer.sv
rtl/ngb_freq.sv
dv/model/ngb_model.c
dv/unit/freq/freq_reference.c
-f dv/unit/common/files.f
