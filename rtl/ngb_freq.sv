// Ridge frequency
module ngb_freq
  import ngb_pkg::*;
  import ngb_freq_pkg::*;
(
    input  logic                                                   i_clk,
    input  logic                                                   i_rst_n,
    input  logic                                                   i_start,
    input  logic                                                   i_abort,
    input  job_config_t                                            i_config,
    output logic                                                   o_busy,
    output logic                                                   o_fill_in,
    // Gather port
    output logic                                                   o_gather_valid,
    output gather_sample_t [  GATHER_SAMPLES-1:0]                  o_gather_samples,
    output logic           [GATHER_TAG_WIDTH-1:0]                  o_gather_tag,
    input  logic                                                   i_gather_ready,
    input  logic                                                   i_gather_valid,
    input  logic           [  GATHER_SAMPLES-1:0][PIXEL_WIDTH-1:0] i_gather_pixels,
    input  logic           [GATHER_TAG_WIDTH-1:0]                  i_gather_tag,
    // Block map
    output logic                                                   o_bmap_valid,
    output bmap_request_t                                          o_bmap_request,
    input  logic                                                   i_bmap_grant,
    input  logic                                                   i_bmap_read_valid,
    input  logic           [    RECORD_WIDTH-1:0]                  i_bmap_read_data
);

  // Sequence the scan, the fill-in and the writes
  logic                                 clear;
  logic                                 block_valid;
  logic          [   BLOCK_Y_WIDTH-1:0] block_row;
  logic          [   BLOCK_X_WIDTH-1:0] block_col;
  logic          [ORIENT_BIN_WIDTH-1:0] block_bin;
  logic                                 block_ready;
  logic                                 walk_idle;
  logic                                 response_valid;
  logic                                 peaks_idle;
  logic                                 foreground_valid;
  logic          [   BLOCK_Y_WIDTH-1:0] foreground_row;
  logic          [   BLOCK_X_WIDTH-1:0] foreground_col;
  logic                                 foreground;
  logic                                 iterate;
  logic                                 iterate_done;
  logic          [   BLOCK_Y_WIDTH-1:0] read_row;
  logic          [   BLOCK_X_WIDTH-1:0] read_col;
  logic          [  FREQ_BIN_WIDTH-1:0] read_bin;
  logic                                 result_valid;
  block_result_t                        result;

  ngb_freq_sequencer u_sequencer (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_start                (i_start),
      .i_abort                (i_abort),
      .i_width                (i_config.width),
      .i_height               (i_config.height),
      .o_busy                 (o_busy),
      .o_fill_in              (o_fill_in),
      .o_clear                (clear),
      .o_block_valid          (block_valid),
      .o_block_row            (block_row),
      .o_block_col            (block_col),
      .o_block_bin            (block_bin),
      .i_block_ready          (block_ready),
      .i_walk_idle            (walk_idle),
      .i_gather_request_valid (o_gather_valid),
      .i_gather_request_ready (i_gather_ready),
      .i_gather_response_valid(i_gather_valid),
      .o_response_valid       (response_valid),
      .i_peaks_idle           (peaks_idle),
      .o_foreground_valid     (foreground_valid),
      .o_foreground_row       (foreground_row),
      .o_foreground_col       (foreground_col),
      .o_foreground           (foreground),
      .o_iterate              (iterate),
      .i_iterate_done         (iterate_done),
      .o_read_row             (read_row),
      .o_read_col             (read_col),
      .i_read_bin             (read_bin),
      .o_bmap_valid           (o_bmap_valid),
      .o_bmap_request         (o_bmap_request),
      .i_bmap_grant           (i_bmap_grant),
      .i_bmap_read_valid      (i_bmap_read_valid),
      .i_bmap_read_data       (i_bmap_read_data)
  );

  // Walk the sample grid of each foreground block
  ngb_freq_walk u_walk (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (clear),
      .i_width         (i_config.width),
      .i_height        (i_config.height),
      .i_block_valid   (block_valid),
      .i_block_row     (block_row),
      .i_block_col     (block_col),
      .i_block_bin     (block_bin),
      .o_block_ready   (block_ready),
      .o_gather_valid  (o_gather_valid),
      .o_gather_samples(o_gather_samples),
      .o_gather_tag    (o_gather_tag),
      .i_gather_ready  (i_gather_ready),
      .o_idle          (walk_idle)
  );

  // Accumulate and analyse signatures
  ngb_freq_peaks u_peaks (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_clear         (clear),
      .i_response_valid(response_valid),
      .i_pixels        (i_gather_pixels),
      .i_tag           (i_gather_tag),
      .o_result_valid  (result_valid),
      .o_result        (result),
      .o_idle          (peaks_idle)
  );

  // Fill in the frequency map
  ngb_freq_fill u_fill (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_clear           (clear),
      .i_height          (i_config.height),
      .i_default_bin     (i_config.default_frequency),
      .i_foreground_valid(foreground_valid),
      .i_foreground_row  (foreground_row),
      .i_foreground_col  (foreground_col),
      .i_foreground      (foreground),
      .i_result_valid    (result_valid),
      .i_result          (result),
      .i_iterate         (iterate),
      .o_iterate_done    (iterate_done),
      .i_read_row        (read_row),
      .i_read_col        (read_col),
      .o_read_bin        (read_bin)
  );

  // Ignore the configuration fields this unit does not use
  logic unused_inputs;
  assign unused_inputs = ^{
    i_config.thin,
    i_config.thin_threshold,
    i_config.thin_polarity,
    i_config.thin_max_iterations,
    i_config.bin_base,
    i_config.skel_base,
    i_config.blend,
    i_config.quad,
    i_config.odd_shift,
    i_config.odd_base,
    i_config.variance_threshold,
    i_config.coherence_threshold,
    i_config.target_deviation,
    i_config.output_shift,
    i_config.output_offset,
    i_config.fill_value,
    i_config.frame_base,
    i_config.image_base,
    i_config.map_base
  };

`ifndef SYNTHESIS
  // Check gather request held until taken
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   o_gather_valid && !i_gather_ready |=> o_gather_valid &&
                   $stable(
      o_gather_samples
  ) && $stable(
      o_gather_tag
  ))
  else $error("ngb_freq: gather request changed before it was taken");

  // Check idle outputs while not busy
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !o_busy |-> !o_gather_valid && !o_bmap_valid && !o_fill_in)
  else $error("ngb_freq: request while not busy");
`endif

endmodule
