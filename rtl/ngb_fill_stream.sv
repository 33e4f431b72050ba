// Sensor stream capture
module ngb_fill_stream
  import ngb_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    // Control
    input  logic                                 i_start,
    input  logic                                 i_kload_start,
    input  logic                                 i_kload_odd,
    input  logic                                 i_abort,
    input  job_config_t                          i_config,
    input  logic          [  AXI_ADDR_WIDTH-1:0] i_kernel_base,
    output logic                                 o_busy,
    output logic                                 o_error_valid,
    output error_report_t                        o_error,
    // Frame-buffer write port
    output logic                                 o_fbuf_write_valid,
    output logic          [       ROW_WIDTH-1:0] o_fbuf_write_row,
    output logic          [  COL_WORD_WIDTH-1:0] o_fbuf_write_col_word,
    output logic          [ FBUF_DATA_WIDTH-1:0] o_fbuf_write_data,
    // Kernel SRAM write port, unused in this build
    output logic                                 o_kernel_write_valid,
    output logic          [KSRAM_ADDR_WIDTH-1:0] o_kernel_write_address,
    output logic          [KSRAM_DATA_WIDTH-1:0] o_kernel_write_data,
    // AXI4-Stream slave
    input  logic          [ AXIS_DATA_WIDTH-1:0] i_tdata,
    input  logic                                 i_tuser,
    input  logic                                 i_tlast,
    input  logic                                 i_tvalid,
    output logic                                 o_tready
);

  // Beats per frame-buffer word and per line
  localparam int BEATS_PER_WORD = FBUF_DATA_WIDTH / AXIS_DATA_WIDTH;
  localparam int BEAT_LANE_WIDTH = $clog2(BEATS_PER_WORD);
  localparam int PIXELS_PER_BEAT = AXIS_DATA_WIDTH / PIXEL_WIDTH;
  localparam int BEAT_INDEX_WIDTH = COL_WORD_WIDTH + BEAT_LANE_WIDTH;
  localparam int PACK_WIDTH = FBUF_DATA_WIDTH - AXIS_DATA_WIDTH;

  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_ARMED,
    STATE_CAPTURE
  } state_e;

  state_e                        state_r;
  state_e                        state_nxt;
  logic   [BEAT_INDEX_WIDTH-1:0] beat_index_r;
  logic   [       ROW_WIDTH-1:0] line_r;
  logic   [      PACK_WIDTH-1:0] pack_r;
  logic                          fbuf_write_valid_r;
  logic                          fbuf_write_valid_nxt;
  logic   [       ROW_WIDTH-1:0] fbuf_write_row_r;
  logic   [  COL_WORD_WIDTH-1:0] fbuf_write_col_word_r;
  logic   [ FBUF_DATA_WIDTH-1:0] fbuf_write_data_r;
  logic                          error_valid_r;
  logic                          error_valid_nxt;
  logic                          busy_r;

  logic                          beat;
  logic                          take;
  logic                          line_end;
  logic                          frame_end;
  logic                          malformed;
  logic   [BEAT_INDEX_WIDTH-1:0] last_beat_index;

  // Decode the beat against the line position
  assign last_beat_index = BEAT_INDEX_WIDTH'(i_config.width[SIZE_WIDTH-1:$clog2(
      PIXELS_PER_BEAT
  )] - 1'b1);
  assign beat = i_tvalid && o_tready;
  assign line_end = (beat_index_r == last_beat_index);
  assign frame_end = line_end && (line_r == i_config.height - 1'b1);

  // Check markers of a taken beat
  always_comb begin
    take = 1'b0;
    malformed = 1'b0;
    if (beat && !i_abort) begin
      if (state_r == STATE_ARMED) begin
        take = i_tuser;
        malformed = i_tuser && (i_tlast != line_end);
      end else if (state_r == STATE_CAPTURE) begin
        take = 1'b1;
        malformed = i_tuser || (i_tlast != line_end);
      end
    end
  end

  // Step the capture
  always_comb begin
    state_nxt = state_r;
    if (state_r == STATE_IDLE) begin
      if (i_start) begin
        state_nxt = STATE_ARMED;
      end
    end else if (i_abort || malformed) begin
      state_nxt = STATE_IDLE;
    end else if (take) begin
      state_nxt = frame_end ? STATE_IDLE : STATE_CAPTURE;
    end
  end

  assign fbuf_write_valid_nxt = take && !malformed && (beat_index_r[BEAT_LANE_WIDTH-1:0] == '1);
  assign error_valid_nxt = malformed;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r            <= STATE_IDLE;
      fbuf_write_valid_r <= 1'b0;
      error_valid_r      <= 1'b0;
      busy_r             <= 1'b0;
    end else begin
      state_r            <= state_nxt;
      fbuf_write_valid_r <= fbuf_write_valid_nxt;
      error_valid_r      <= error_valid_nxt;
      // Stay busy until the last write and error report are out
      busy_r             <= (state_nxt != STATE_IDLE) || fbuf_write_valid_nxt || error_valid_nxt;
    end
  end

  // Count beats and lines
  always_ff @(posedge i_clk) begin
    if (state_r == STATE_IDLE) begin
      beat_index_r <= '0;
      line_r       <= '0;
    end else if (take) begin
      if (line_end) begin
        beat_index_r <= '0;
        line_r       <= line_r + 1'b1;
      end else begin
        beat_index_r <= beat_index_r + 1'b1;
      end
    end
  end

  // Pack four beats into a word
  always_ff @(posedge i_clk) begin
    if (take) begin
      for (int lane = 0; lane < BEATS_PER_WORD - 1; lane++) begin
        if (beat_index_r[BEAT_LANE_WIDTH-1:0] == BEAT_LANE_WIDTH'(lane)) begin
          pack_r[lane*AXIS_DATA_WIDTH+:AXIS_DATA_WIDTH] <= i_tdata;
        end
      end
    end
    if (fbuf_write_valid_nxt) begin
      fbuf_write_row_r      <= line_r;
      fbuf_write_col_word_r <= beat_index_r[BEAT_INDEX_WIDTH-1:BEAT_LANE_WIDTH];
      fbuf_write_data_r     <= {i_tdata, pack_r};
    end
  end

  // Drop ready while aborting, because the capture reaches idle one cycle later
  assign o_tready               = (state_r != STATE_IDLE) && !i_abort;
  assign o_busy                 = busy_r;
  assign o_error_valid          = error_valid_r;
  assign o_error.cause          = CAUSE_FRAME;
  assign o_error.address        = '0;
  assign o_fbuf_write_valid     = fbuf_write_valid_r;
  assign o_fbuf_write_row       = fbuf_write_row_r;
  assign o_fbuf_write_col_word  = fbuf_write_col_word_r;
  assign o_fbuf_write_data      = fbuf_write_data_r;

  // Tie off the kernel port, kernels come through the APB window
  assign o_kernel_write_valid   = 1'b0;
  assign o_kernel_write_address = '0;
  assign o_kernel_write_data    = '0;

  // Inputs not used by the stream capture
  logic unused_inputs;
  assign unused_inputs = ^{i_config.thin, i_config.thin_threshold, i_config.thin_polarity,
                           i_config.thin_max_iterations, i_config.bin_base, i_config.skel_base,
                           i_kload_start, i_kload_odd, i_kernel_base, i_config.blend, i_config.quad,
                           i_config.odd_shift, i_config.odd_base, i_config.variance_threshold,
                           i_config.coherence_threshold, i_config.target_deviation,
                           i_config.default_frequency, i_config.output_shift,
                           i_config.output_offset, i_config.fill_value, i_config.frame_base,
                           i_config.image_base, i_config.map_base, i_config.width[0]};

`ifndef SYNTHESIS
  // Check ready only while armed or capturing
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tready |-> busy_r)
  else $error("ngb_fill_stream: ready while idle");

  // Check writes stay inside the frame
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_fbuf_write_valid |-> (o_fbuf_write_row < i_config.height &&
                                           (SIZE_WIDTH'(o_fbuf_write_col_word) << 3) <
                                           i_config.width))
  else $error("ngb_fill_stream: write outside the frame");

  // Check idle outputs
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !busy_r |-> (!o_fbuf_write_valid && !o_error_valid && !o_tready))
  else $error("ngb_fill_stream: output active while idle");

  // Check return to idle after abort
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |=> (!o_tready && !o_busy))
  else $error("ngb_fill_stream: abort did not return to idle");

  // Check no beat is taken in an abort cycle
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |-> !o_tready)
  else $error("ngb_fill_stream: ready while aborting");
`endif

endmodule
