// Frame and kernel read master
module ngb_fill_axi
  import ngb_pkg::*;
#(
    parameter int MAX_OUTSTANDING = 4
) (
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
    // Kernel SRAM write port
    output logic                                 o_kernel_write_valid,
    output logic          [KSRAM_ADDR_WIDTH-1:0] o_kernel_write_address,
    output logic          [KSRAM_DATA_WIDTH-1:0] o_kernel_write_data,
    // AXI4 read address
    output logic          [    AXI_ID_WIDTH-1:0] o_arid,
    output logic          [  AXI_ADDR_WIDTH-1:0] o_araddr,
    output logic          [   AXI_LEN_WIDTH-1:0] o_arlen,
    output logic          [                 2:0] o_arsize,
    output logic          [                 1:0] o_arburst,
    output logic          [                 3:0] o_arcache,
    output logic          [                 2:0] o_arprot,
    output logic                                 o_arvalid,
    input  logic                                 i_arready,
    // AXI4 read data
    input  logic          [    AXI_ID_WIDTH-1:0] i_rid,
    input  logic          [  AXI_DATA_WIDTH-1:0] i_rdata,
    input  logic          [                 1:0] i_rresp,
    input  logic                                 i_rlast,
    input  logic                                 i_rvalid,
    output logic                                 o_rready
);

  // Burst geometry, counted in 8-byte beats
  localparam int BEAT_BYTES = AXI_DATA_WIDTH / 8;
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int MAX_BURST_BEATS = 16;
  localparam int PAGE_BEATS = 4096 / BEAT_BYTES;
  localparam int BEAT_COUNT_WIDTH = 10;
  localparam int KERNEL_BEATS = KERNEL_SET_WORDS * KSRAM_DATA_WIDTH / AXI_DATA_WIDTH;
  localparam int FIFO_COUNT_WIDTH = $clog2(MAX_OUTSTANDING + 1);
  localparam int BURST_INDEX_WIDTH = $clog2(MAX_BURST_BEATS);

  typedef logic [BEAT_COUNT_WIDTH-1:0] beats_t;
  typedef logic [BURST_INDEX_WIDTH-1:0] burst_index_t;

  // Issued burst, kept until its last beat
  typedef struct packed {
    logic [AXI_ADDR_WIDTH-1:0] address;
    burst_index_t              last_beat;
  } burst_t;

  // Control state
  logic                                 busy_r;
  logic                                 kernel_mode_r;
  logic                                 kernel_odd_r;
  logic                                 stopping_r;
  logic                                 issue_done_r;
  logic                                 burst_failed_r;
  logic                                 protocol_failed_r;
  // Address issue state
  logic          [  AXI_ADDR_WIDTH-1:0] issue_address_r;
  beats_t                               issue_beats_left_r;
  logic          [       ROW_WIDTH-1:0] issue_rows_left_r;
  logic                                 arvalid_r;
  logic          [  AXI_ADDR_WIDTH-1:0] araddr_r;
  logic          [   AXI_LEN_WIDTH-1:0] arlen_r;
  // Receive state
  logic          [       ROW_WIDTH-1:0] receive_row_r;
  logic          [  COL_WORD_WIDTH-1:0] receive_word_r;
  beats_t                               receive_beat_r;
  burst_index_t                         burst_beat_r;
  logic          [  AXI_DATA_WIDTH-1:0] kernel_low_r;
  // Output registers
  logic                                 fbuf_write_valid_r;
  logic          [       ROW_WIDTH-1:0] fbuf_write_row_r;
  logic          [  COL_WORD_WIDTH-1:0] fbuf_write_col_word_r;
  logic          [ FBUF_DATA_WIDTH-1:0] fbuf_write_data_r;
  logic                                 kernel_write_valid_r;
  logic          [KSRAM_ADDR_WIDTH-1:0] kernel_write_address_r;
  logic          [KSRAM_DATA_WIDTH-1:0] kernel_write_data_r;
  logic                                 error_valid_r;
  error_report_t                        error_r;

  // Combinational signals
  beats_t                               row_beats;
  beats_t                               page_beats;
  beats_t                               burst_beats;
  logic                                 address_slot_free;
  logic                                 issue;
  logic                                 beat;
  logic                                 head_accepted;
  logic                                 burst_beat;
  logic                                 stray_beat;
  logic                                 count_last;
  logic                                 burst_end;
  logic                                 protocol_error;
  logic                                 beat_error;
  logic                                 read_error;
  logic                                 report_protocol;
  logic                                 report_read;
  logic                                 stop_now;
  logic                                 write_allowed;
  logic                                 drained;
  logic          [KSRAM_ADDR_WIDTH-1:0] kernel_first_word;
  logic                                 finishing;
  burst_t                               issue_burst;
  burst_t                               head_burst;
  logic          [  AXI_ADDR_WIDTH-1:0] burst_address;
  logic          [FIFO_COUNT_WIDTH-1:0] burst_count;
  logic                                 burst_fifo_full;
  logic                                 burst_fifo_empty;

  // Size the next burst
  assign row_beats  = beats_t'(i_config.width[SIZE_WIDTH-1:BEAT_SHIFT]);
  assign page_beats = beats_t'(PAGE_BEATS) - beats_t'(issue_address_r[11:BEAT_SHIFT]);
  always_comb begin
    burst_beats = issue_beats_left_r;
    if (page_beats < burst_beats) begin
      burst_beats = page_beats;
    end
    if (beats_t'(MAX_BURST_BEATS) < burst_beats) begin
      burst_beats = beats_t'(MAX_BURST_BEATS);
    end
  end

  // Match beats to the head burst once its address is accepted
  assign head_accepted = !burst_fifo_empty && !(burst_count == FIFO_COUNT_WIDTH'(1) && arvalid_r);
  assign address_slot_free = !arvalid_r || i_arready;
  assign drained = burst_fifo_empty && !arvalid_r;
  assign finishing = (issue_done_r || stopping_r) && drained;

  // Decode read beats
  // Drop ready in the last busy cycle, because a beat taken then could not be reported.
  assign o_rready = busy_r && !finishing;
  assign beat = i_rvalid && o_rready;
  assign burst_beat = beat && head_accepted;
  assign stray_beat = beat && !head_accepted;
  assign burst_address = head_burst.address;

  // End a burst by count or by RLAST, whichever comes first
  assign count_last = burst_beat_r == head_burst.last_beat;
  assign burst_end = burst_beat && (count_last || i_rlast);
  assign protocol_error = stray_beat || (burst_beat && count_last != i_rlast);
  assign beat_error = beat && i_rresp[1];
  assign read_error = burst_beat && i_rresp[1] && !protocol_error;

  // Report the first protocol error of the job and the first read error of each burst
  assign report_protocol = protocol_error && !protocol_failed_r;
  assign report_read = read_error && !burst_failed_r;

  // Stop at any error, writing a protocol error beat but no error response
  assign stop_now = protocol_error || beat_error || i_abort;
  assign write_allowed = burst_beat && !beat_error && !stopping_r && !i_abort;

  // Issue a burst when a slot is free
  assign issue = busy_r && !stopping_r && !stop_now && !issue_done_r && address_slot_free &&
      (!burst_fifo_full || burst_end);

  // Keep the address and length of every issued burst
  assign issue_burst.address = issue_address_r;
  assign issue_burst.last_beat = BURST_INDEX_WIDTH'(burst_beats - 1'b1);

  ngb_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(MAX_OUTSTANDING)
  ) u_burst_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (issue),
      .i_push_data(issue_burst),
      .i_pop      (burst_end),
      .o_head     (head_burst),
      .o_count    (burst_count),
      .o_empty    (burst_fifo_empty),
      .o_full     (burst_fifo_full)
  );

  // Count the beats of the head burst
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !busy_r) begin
      burst_beat_r <= '0;
    end else if (burst_end) begin
      burst_beat_r <= '0;
    end else if (burst_beat) begin
      burst_beat_r <= burst_beat_r + 1'b1;
    end
  end

  // Sequence the job
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r            <= 1'b0;
      kernel_mode_r     <= 1'b0;
      kernel_odd_r      <= 1'b0;
      stopping_r        <= 1'b0;
      issue_done_r      <= 1'b0;
      burst_failed_r    <= 1'b0;
      protocol_failed_r <= 1'b0;
    end else if (!busy_r) begin
      if (i_start || i_kload_start) begin
        busy_r            <= 1'b1;
        kernel_mode_r     <= i_kload_start;
        kernel_odd_r      <= i_kload_start && i_kload_odd;
        stopping_r        <= 1'b0;
        issue_done_r      <= 1'b0;
        burst_failed_r    <= 1'b0;
        protocol_failed_r <= 1'b0;
      end
    end else begin
      if (stop_now) begin
        stopping_r <= 1'b1;
      end
      if (issue && burst_beats == issue_beats_left_r && issue_rows_left_r == '0) begin
        issue_done_r <= 1'b1;
      end
      if (burst_end) begin
        burst_failed_r <= 1'b0;
      end else if (read_error) begin
        burst_failed_r <= 1'b1;
      end
      if (protocol_error) begin
        protocol_failed_r <= 1'b1;
      end
      // Finish once every burst is back
      if (finishing) begin
        busy_r <= 1'b0;
      end
    end
  end

  // Walk the addresses
  always_ff @(posedge i_clk) begin
    if (!busy_r) begin
      if (i_kload_start) begin
        issue_address_r    <= i_kernel_base;
        issue_beats_left_r <= beats_t'(KERNEL_BEATS);
        issue_rows_left_r  <= '0;
      end else begin
        issue_address_r    <= i_config.frame_base;
        issue_beats_left_r <= row_beats;
        issue_rows_left_r  <= i_config.height - 1'b1;
      end
    end else if (issue) begin
      issue_address_r <= issue_address_r + (AXI_ADDR_WIDTH'(burst_beats) << BEAT_SHIFT);
      if (burst_beats == issue_beats_left_r && issue_rows_left_r != '0) begin
        issue_beats_left_r <= row_beats;
        issue_rows_left_r  <= issue_rows_left_r - 1'b1;
      end else begin
        issue_beats_left_r <= issue_beats_left_r - burst_beats;
      end
    end
  end

  // Drive the read address channel
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arvalid_r <= 1'b0;
    end else if (issue) begin
      arvalid_r <= 1'b1;
    end else if (i_arready) begin
      arvalid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      araddr_r <= issue_address_r;
      arlen_r  <= AXI_LEN_WIDTH'(burst_beats - 1'b1);
    end
  end

  assign o_arid    = '0;
  assign o_araddr  = araddr_r;
  assign o_arlen   = arlen_r;
  assign o_arsize  = AXI_SIZE_8_BYTES;
  assign o_arburst = AXI_BURST_INCR;
  assign o_arcache = AXI_CACHE_MODIFIABLE;
  assign o_arprot  = '0;
  assign o_arvalid = arvalid_r;

  // Place the odd set after the even one
  assign kernel_first_word = kernel_odd_r ? KSRAM_ADDR_WIDTH'(ODD_FIRST_WORD) : '0;

  // Count received beats
  always_ff @(posedge i_clk) begin
    if (!busy_r) begin
      receive_row_r  <= '0;
      receive_word_r <= '0;
      receive_beat_r <= '0;
    end else if (burst_beat) begin
      receive_beat_r <= receive_beat_r + 1'b1;
      if (beats_t'(receive_word_r) == row_beats - 1'b1) begin
        receive_word_r <= '0;
        receive_row_r  <= receive_row_r + 1'b1;
      end else begin
        receive_word_r <= receive_word_r + 1'b1;
      end
    end
  end

  // Write frame words and kernel words
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fbuf_write_valid_r   <= 1'b0;
      kernel_write_valid_r <= 1'b0;
    end else begin
      fbuf_write_valid_r   <= write_allowed && !kernel_mode_r;
      kernel_write_valid_r <= write_allowed && kernel_mode_r && receive_beat_r[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (burst_beat) begin
      fbuf_write_row_r       <= receive_row_r;
      fbuf_write_col_word_r  <= receive_word_r;
      fbuf_write_data_r      <= i_rdata;
      kernel_write_address_r <= KSRAM_ADDR_WIDTH'(receive_beat_r >> 1) + kernel_first_word;
      kernel_write_data_r    <= {i_rdata, kernel_low_r};
      if (!receive_beat_r[0]) begin
        kernel_low_r <= i_rdata;
      end
    end
  end

  assign o_fbuf_write_valid     = fbuf_write_valid_r;
  assign o_fbuf_write_row       = fbuf_write_row_r;
  assign o_fbuf_write_col_word  = fbuf_write_col_word_r;
  assign o_fbuf_write_data      = fbuf_write_data_r;
  assign o_kernel_write_valid   = kernel_write_valid_r;
  assign o_kernel_write_address = kernel_write_address_r;
  assign o_kernel_write_data    = kernel_write_data_r;

  // Report a protocol error before a read error
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_valid_r <= 1'b0;
    end else begin
      error_valid_r <= report_protocol || report_read;
    end
  end

  always_ff @(posedge i_clk) begin
    if (report_protocol) begin
      error_r.cause   <= CAUSE_PROTOCOL;
      error_r.address <= stray_beat ? '0 : burst_address;
    end else if (report_read) begin
      error_r.cause   <= kernel_mode_r ? CAUSE_KERNEL_READ : CAUSE_READ;
      error_r.address <= burst_address;
    end
  end

  assign o_busy        = busy_r;
  assign o_error_valid = error_valid_r;
  assign o_error       = error_r;

  // Inputs not used by the read master
  logic unused_inputs;
  assign unused_inputs = ^{i_config.thin, i_config.thin_threshold, i_config.thin_polarity,
                           i_config.thin_max_iterations, i_config.bin_base, i_config.skel_base,
                           i_rid, i_rresp[0], i_config.blend, i_config.quad, i_config.odd_shift,
                           i_config.odd_base, i_config.variance_threshold,
                           i_config.coherence_threshold, i_config.target_deviation,
                           i_config.default_frequency, i_config.output_shift,
                           i_config.output_offset, i_config.fill_value, i_config.image_base,
                           i_config.map_base, i_config.width[BEAT_SHIFT-1:0]};

`ifndef SYNTHESIS
  // Find a burst whose last beat leaves the page
  logic page_crossed;
  assign page_crossed = (13'(o_araddr[11:0]) + (13'(o_arlen) << BEAT_SHIFT)) >= 13'd4096;

  // Check address held until accepted
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_arvalid && !i_arready) |=> (o_arvalid && $stable(
      o_araddr
  ) && $stable(
      o_arlen
  )))
  else $error("ngb_fill_axi: read address changed before accepted");

  // Check burst length and 4 KB page
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_arvalid |-> (o_arlen < AXI_LEN_WIDTH'(MAX_BURST_BEATS) &&
                                  !page_crossed &&
                                  o_araddr[BEAT_SHIFT-1:0] == '0))
  else $error("ngb_fill_axi: burst too long, unaligned or across 4 KB");

  // Check outstanding limit
  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(burst_count) <= MAX_OUTSTANDING)
  else $error("ngb_fill_axi: too many bursts outstanding");

  // Check beat count within the head burst
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   burst_fifo_empty ? burst_beat_r == '0 : burst_beat_r <= head_burst.last_beat)
  else $error("ngb_fill_axi: beat count past the burst length");

  // Check a burst ends at its last beat by count or at RLAST
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   burst_beat |-> (burst_end == (count_last || i_rlast)))
  else $error("ngb_fill_axi: burst end differs from count and RLAST");

  // Check count advances on a beat inside a burst
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (burst_beat && !burst_end) |=> burst_beat_r == $past(
      burst_beat_r
  ) + 1'b1)
  else $error("ngb_fill_axi: beat count did not advance");

  // Check a count mismatch is reported with its burst
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (burst_beat && count_last != i_rlast && !protocol_failed_r) |=>
                   (o_error_valid && o_error.cause == CAUSE_PROTOCOL &&
                    o_error.address == $past(
      burst_address
  )))
  else $error("ngb_fill_axi: RLAST mismatch not reported");

  // Check a beat with no burst outstanding is reported with address 0
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (stray_beat && !protocol_failed_r) |=>
                   (o_error_valid && o_error.cause == CAUSE_PROTOCOL && o_error.address == '0))
  else $error("ngb_fill_axi: beat without a burst not reported");

  // Check no write after a protocol error or of a beat without a burst
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (protocol_failed_r || stray_beat) |-> !write_allowed)
  else $error("ngb_fill_axi: write after a protocol error");

  // Check no new address after error or abort
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (stopping_r || stop_now) |-> !issue)
  else $error("ngb_fill_axi: burst issued after error or abort");

  // Check kernel words stay inside the set of the load
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_kernel_write_valid |-> (o_kernel_write_address >= kernel_first_word &&
                                             32'(o_kernel_write_address) <
                                             32'(kernel_first_word) + KERNEL_SET_WORDS))
  else $error("ngb_fill_axi: kernel word outside the set of the load");

  // Check idle outputs
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !busy_r |-> (!o_arvalid && !o_fbuf_write_valid && !o_kernel_write_valid &&
                                !o_error_valid))
  else $error("ngb_fill_axi: output active while idle");
`endif

endmodule
