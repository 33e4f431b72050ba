// Thinning pass engine of pass 4
module ngb_thin_pass
  import ngb_pkg::*;
(
    input  logic                                                 i_clk,
    input  logic                                                 i_rst_n,
    input  logic                                                 i_start,
    input  logic                                                 i_abort,
    input  logic [          SIZE_WIDTH-1:0]                      i_width,
    input  logic [          SIZE_WIDTH-1:0]                      i_height,
    input  logic [THIN_ITERATION_WIDTH-1:0]                      i_max_iterations,
    // Store reads, data one step after the read
    output logic                                                 o_read,
    output logic [  $clog2(THIN_BANKS)-1:0]                      o_read_bank,
    output logic [     THIN_ADDR_WIDTH-1:0]                      o_read_address,
    input  logic [          THIN_BANKS-1:0][THIN_WORD_WIDTH-1:0] i_read_data,
    // Store writes
    output logic                                                 o_write,
    output logic [  $clog2(THIN_BANKS)-1:0]                      o_write_bank,
    output logic [     THIN_ADDR_WIDTH-1:0]                      o_write_address,
    output logic [     THIN_WORD_WIDTH-1:0]                      o_write_data,
    // Status
    output logic                                                 o_busy,
    output logic                                                 o_done,
    output logic [THIN_ITERATION_WIDTH-1:0]                      o_iterations,
    output logic                                                 o_converged,
    // Word streams
    output logic                                                 o_bin_valid,
    output logic [     THIN_WORD_WIDTH-1:0]                      o_bin_data,
    input  logic                                                 i_bin_ready,
    output logic                                                 o_skel_valid,
    output logic [     THIN_WORD_WIDTH-1:0]                      o_skel_data,
    input  logic                                                 i_skel_ready
);

  localparam int BANK_WIDTH = $clog2(THIN_BANKS);
  localparam int LINES = 4;
  localparam int LINE_INDEX_WIDTH = $clog2(LINES);
  localparam int LINE_WIDTH = THIN_ROW_WORDS * THIN_WORD_WIDTH;
  localparam int WORD_SHIFT = $clog2(THIN_WORD_WIDTH);
  localparam int STREAM_DEPTH = 2;
  // A decided row is written while the reads are this many rows further on
  localparam int WRITE_LAG = 3;
  // With one word per row a row is decided as row y + 3 is read, so it is written with row y + 5
  localparam int WRITE_LAG_SHORT = 5;
  // Reads reach the decision three steps later
  localparam int DECIDE_STAGES = 3;

  typedef logic [THIN_WORD_INDEX_WIDTH-1:0] word_index_t;
  typedef logic [THIN_ROW_WORDS-1:0][THIN_WORD_WIDTH-1:0] row_bits_t;
  typedef logic [SIZE_WIDTH-1:0] row_t;

  // Position of one read in the step pipeline
  typedef struct packed {
    logic        valid;
    row_t        row;
    word_index_t word;
  } position_t;

  typedef enum logic [2:0] {
    STATE_IDLE   = 3'd0,
    STATE_RUN    = 3'd1,
    STATE_NEXT   = 3'd2,
    STATE_DRAIN  = 3'd3,
    STATE_FINISH = 3'd4
  } state_e;

  // Control state
  state_e                                   state_r;
  logic                                     write_pass_r;
  logic                                     subiteration_r;
  logic                                     feed_bin_r;
  logic                                     feed_skel_r;
  logic                                     removed_r;
  logic        [  THIN_ITERATION_WIDTH-1:0] iterations_r;
  logic                                     converged_r;
  row_t                                     read_row_r;
  word_index_t                              read_word_r;
  position_t   [           DECIDE_STAGES:1] stage_r;
  // Old rows and decided rows
  row_bits_t   [                 LINES-1:0] line_r;
  row_bits_t   [            THIN_BANKS-1:0] decided_r;

  // Combinational signals
  word_index_t                              last_word;
  row_t                                     write_lag;
  logic                                     step;
  logic                                     last_step;
  logic                                     pass_begin;
  logic                                     next_pass;
  logic                                     capture_real;
  logic        [       THIN_WORD_WIDTH-1:0] capture_data;
  row_t                                     decide_row;
  logic                                     decide_valid;
  logic        [            LINE_WIDTH+1:0] above_line;
  logic        [            LINE_WIDTH+1:0] center_line;
  logic        [            LINE_WIDTH+1:0] below_line;
  logic        [       THIN_WORD_WIDTH+1:0] above_word;
  logic        [       THIN_WORD_WIDTH+1:0] center_word;
  logic        [       THIN_WORD_WIDTH+1:0] below_word;
  logic        [       THIN_WORD_WIDTH-1:0] remove;
  row_t                                     write_row;
  logic                                     bin_push;
  logic                                     skel_push;
  logic                                     bin_full;
  logic                                     skel_full;
  logic                                     bin_empty;
  logic                                     skel_empty;
  logic        [$clog2(STREAM_DEPTH+1)-1:0] bin_count;
  logic        [$clog2(STREAM_DEPTH+1)-1:0] skel_count;
  logic                                     stream_rst_n;

  // Decode the geometry
  assign last_word = word_index_t'((i_width - 1'b1) >> WORD_SHIFT);
  assign write_lag = (last_word == '0) ? row_t'(WRITE_LAG_SHORT) : row_t'(WRITE_LAG);

  // Step while the fed stream has room, and never in the abort cycle
  assign step = (state_r == STATE_RUN) && !i_abort && !(feed_bin_r && bin_full) &&
      !(feed_skel_r && skel_full);
  assign last_step = step && (read_row_r == i_height + write_lag - 1'b1) &&
      (read_word_r == last_word);
  assign pass_begin = (state_r == STATE_IDLE && i_start) || (state_r == STATE_NEXT && next_pass);
  assign next_pass = !feed_skel_r;

  // Sequence the passes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      state_r <= STATE_IDLE;
    end else begin
      case (state_r)
        STATE_IDLE:   if (i_start) state_r <= STATE_RUN;
        STATE_RUN:    if (last_step) state_r <= STATE_NEXT;
        STATE_NEXT:   state_r <= next_pass ? STATE_RUN : STATE_DRAIN;
        STATE_DRAIN:  if (bin_empty && skel_empty) state_r <= STATE_FINISH;
        STATE_FINISH: state_r <= STATE_IDLE;
        default:      state_r <= STATE_IDLE;
      endcase
    end
  end

  // Choose the next pass and count iterations
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_pass_r   <= 1'b0;
      subiteration_r <= 1'b0;
      feed_bin_r     <= 1'b0;
      feed_skel_r    <= 1'b0;
      removed_r      <= 1'b0;
      iterations_r   <= '0;
      converged_r    <= 1'b0;
    end else if (state_r == STATE_IDLE && i_start) begin
      // Start with the pass that feeds the binary image
      write_pass_r   <= (i_max_iterations != '0);
      subiteration_r <= 1'b0;
      feed_bin_r     <= 1'b1;
      feed_skel_r    <= 1'b0;
      removed_r      <= 1'b0;
      iterations_r   <= '0;
      converged_r    <= 1'b0;
    end else if (state_r == STATE_NEXT && next_pass) begin
      feed_bin_r <= 1'b0;
      if (!write_pass_r) begin
        feed_skel_r <= 1'b1;
      end else if (!subiteration_r) begin
        subiteration_r <= 1'b1;
      end else begin
        // End the iteration
        subiteration_r <= 1'b0;
        removed_r      <= 1'b0;
        if (!removed_r) begin
          converged_r  <= 1'b1;
          write_pass_r <= 1'b0;
          feed_skel_r  <= 1'b1;
        end else begin
          iterations_r <= iterations_r + 1'b1;
          if (iterations_r + 1'b1 == i_max_iterations) begin
            write_pass_r <= 1'b0;
            feed_skel_r  <= 1'b1;
          end
        end
      end
    end else if (step && decide_valid && write_pass_r && remove != '0) begin
      removed_r <= 1'b1;
    end
  end

  // Advance the read position and the pipeline behind it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || pass_begin) begin
      read_row_r  <= '0;
      read_word_r <= '0;
      stage_r     <= '0;
    end else if (step) begin
      if (read_word_r == last_word) begin
        read_word_r <= '0;
        read_row_r  <= read_row_r + 1'b1;
      end else begin
        read_word_r <= read_word_r + 1'b1;
      end
      stage_r[1] <= {1'b1, read_row_r, read_word_r};
      for (int stage = 2; stage <= DECIDE_STAGES; stage++) begin
        stage_r[stage] <= stage_r[stage-1];
      end
    end
  end

  // Read the store, rows past the frame only step
  assign o_read = step && (read_row_r < i_height);
  assign o_read_bank = read_row_r[BANK_WIDTH-1:0];
  assign o_read_address = {read_row_r[SIZE_WIDTH-1:1], read_word_r};

  // Capture the word read one step earlier
  assign capture_real = stage_r[1].valid && (stage_r[1].row < i_height);
  assign capture_data = capture_real ? i_read_data[stage_r[1].row[BANK_WIDTH-1:0]] : '0;

  always_ff @(posedge i_clk) begin
    if (pass_begin) begin
      line_r <= '0;
    end else if (step && stage_r[1].valid) begin
      line_r[stage_r[1].row[LINE_INDEX_WIDTH-1:0]][stage_r[1].word] <= capture_data;
    end
  end

  // Select the three rows around the decided word, zero outside the frame
  assign decide_row = stage_r[DECIDE_STAGES].row - 1'b1;
  assign decide_valid = stage_r[DECIDE_STAGES].valid && (stage_r[DECIDE_STAGES].row != '0) &&
      (decide_row < i_height);
  assign above_line = {1'b0, line_r[LINE_INDEX_WIDTH'(decide_row-1'b1)], 1'b0};
  assign center_line = {1'b0, line_r[LINE_INDEX_WIDTH'(decide_row)], 1'b0};
  assign below_line = {1'b0, line_r[LINE_INDEX_WIDTH'(decide_row+1'b1)], 1'b0};
  assign above_word = above_line[THIN_WORD_WIDTH*stage_r[DECIDE_STAGES].word+:THIN_WORD_WIDTH+2];
  assign center_word = center_line[THIN_WORD_WIDTH*stage_r[DECIDE_STAGES].word+:THIN_WORD_WIDTH+2];
  assign below_word = below_line[THIN_WORD_WIDTH*stage_r[DECIDE_STAGES].word+:THIN_WORD_WIDTH+2];

  // Decide 64 pixels
  ngb_thin_decide u_decide (
      .i_subiteration(subiteration_r),
      .i_above       (above_word),
      .i_center      (center_word),
      .i_below       (below_word),
      .o_remove      (remove)
  );

  // Hold the decided row until the reads are on the other bank
  always_ff @(posedge i_clk) begin
    if (step && decide_valid && write_pass_r) begin
      decided_r[decide_row[BANK_WIDTH-1:0]][stage_r[DECIDE_STAGES].word] <=
          center_word[THIN_WORD_WIDTH:1] & ~remove;
    end
  end

  // Write the row decided write_lag rows back
  assign write_row = read_row_r - write_lag;
  assign o_write = step && write_pass_r && (read_row_r >= write_lag) && (write_row < i_height);
  assign o_write_bank = write_row[BANK_WIDTH-1:0];
  assign o_write_address = {write_row[SIZE_WIDTH-1:1], read_word_r};
  assign o_write_data = decided_r[write_row[BANK_WIDTH-1:0]][read_word_r];

  // Queue the words read for the fed stream
  assign bin_push = step && capture_real && feed_bin_r;
  assign skel_push = step && capture_real && feed_skel_r;
  assign stream_rst_n = i_rst_n && !i_abort;

  ngb_fifo #(
      .WIDTH(THIN_WORD_WIDTH),
      .DEPTH(STREAM_DEPTH)
  ) u_bin_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (stream_rst_n),
      .i_push     (bin_push),
      .i_push_data(capture_data),
      .i_pop      (o_bin_valid && i_bin_ready),
      .o_head     (o_bin_data),
      .o_count    (bin_count),
      .o_empty    (bin_empty),
      .o_full     (bin_full)
  );

  ngb_fifo #(
      .WIDTH(THIN_WORD_WIDTH),
      .DEPTH(STREAM_DEPTH)
  ) u_skel_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (stream_rst_n),
      .i_push     (skel_push),
      .i_push_data(capture_data),
      .i_pop      (o_skel_valid && i_skel_ready),
      .o_head     (o_skel_data),
      .o_count    (skel_count),
      .o_empty    (skel_empty),
      .o_full     (skel_full)
  );

  assign o_bin_valid  = !bin_empty;
  assign o_skel_valid = !skel_empty;
  assign o_busy       = (state_r != STATE_IDLE);
  assign o_done       = (state_r == STATE_FINISH);
  assign o_iterations = iterations_r;
  assign o_converged  = converged_r;

  // Outputs not used by the engine
  logic unused_counts;
  assign unused_counts = ^{bin_count, skel_count};

`ifndef SYNTHESIS
  // Check no read and write on one bank
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_read && o_write) |-> (o_read_bank != o_write_bank))
  else $error("ngb_thin_pass: read and write on bank %0d", o_read_bank);

  // Check every row is read before it is rewritten
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_write |-> (write_row < read_row_r))
  else $error("ngb_thin_pass: row %0d written before it was read", write_row);

  // Check store addresses
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_read |-> 32'(o_read_address) < THIN_BANK_DEPTH) and
                   (o_write |-> 32'(o_write_address) < THIN_BANK_DEPTH))
  else $error("ngb_thin_pass: store address out of range");

  // Check writes only in subiteration passes
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_write |-> (state_r == STATE_RUN && write_pass_r))
  else $error("ngb_thin_pass: write outside a subiteration pass");

  // Check the pipeline follows the reads
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r == STATE_RUN && stage_r[1].valid) |->
                   ({stage_r[1].row, stage_r[1].word} < {read_row_r, read_word_r}))
  else $error("ngb_thin_pass: pipeline ahead of the reads");

  // Check the iteration count
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_busy |-> (iterations_r <= i_max_iterations))
  else $error("ngb_thin_pass: iterations past the limit");

  // Check at most one stream is fed
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(feed_bin_r && feed_skel_r))
  else $error("ngb_thin_pass: two streams fed in one pass");
`endif

endmodule
