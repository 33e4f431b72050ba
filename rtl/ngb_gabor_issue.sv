// Pass 3 column-step issue
module ngb_gabor_issue
  import ngb_pkg::*;
  import ngb_gabor_pkg::*;
(
    input  logic                                                   i_clk,
    input  logic                                                   i_rst_n,
    input  logic                                                   i_start,
    input  logic                                                   i_abort,
    input  logic          [   SIZE_WIDTH-1:0]                      i_width,
    // Only the strip count of the height is used
    // verilator lint_off UNUSEDSIGNAL
    input  logic          [   SIZE_WIDTH-1:0]                      i_height,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                                   o_busy,
    // Tile port
    output logic                                                   o_tile_valid,
    output tile_request_t                                          o_tile_request,
    // Record lookups
    output logic          [  STRIP_WIDTH-1:0]                      o_issue_strip,
    input  logic                                                   i_strip_ready,
    output logic          [      LOOKUPS-1:0][BLOCK_COL_WIDTH-1:0] o_lookup_block,
    input  logic          [      LOOKUPS-1:0]                      i_lookup_foreground,
    // Kernel state
    input  logic                                                   i_request_sent,
    input  logic                                                   i_next_loaded,
    // Credits from the write master
    input  logic                                                   i_credit_return,
    // Pipeline behind the issue point
    input  logic                                                   i_pipeline_empty,
    output column_slot_t                                           o_slot,
    output logic                                                   o_shift,
    output logic                                                   o_tree_valid,
    output logic                                                   o_tree_foreground,
    output logic          [SECOND_COPIES-1:0]                      o_tree_second,
    output logic                                                   o_tree_last,
    output logic                                                   o_advance
);

  localparam int LEAD_STEPS = KERNEL_RADIUS;
  localparam int FIRST_OUTPUT_STEP = 2 * KERNEL_RADIUS;
  localparam int CREDIT_CHECK_WIDTH = CREDIT_WIDTH + 2;

  typedef enum logic [1:0] {
    ISSUE_IDLE,
    ISSUE_RUN,
    ISSUE_DRAIN
  } issue_state_e;

  // Step held for the second cycle
  typedef struct packed {
    logic take_column;
    logic output_valid;
    logic foreground;
    logic strip_last;
  } step_info_t;

  issue_state_e                           state_r;
  logic          [       STRIP_WIDTH-1:0] strip_r;
  logic          [        STEP_WIDTH-1:0] step_r;
  logic                                   second_r;
  logic          [      CREDIT_WIDTH-1:0] credits_r;
  logic                                   kernel_pending_r;
  step_info_t                             info_r;
  logic                                   go;

  // Step geometry
  logic          [       STRIP_WIDTH-1:0] strips;
  logic          [        STEP_WIDTH-1:0] last_step;
  logic          [        STEP_WIDTH-1:0] width_steps;
  logic          [         COL_WIDTH-1:0] column;
  // Only the block part of the reach is looked up
  // verilator lint_off UNUSEDSIGNAL
  logic          [         COL_WIDTH-1:0] reach_low;
  logic          [         COL_WIDTH-1:0] reach_high;
  // verilator lint_on UNUSEDSIGNAL
  logic          [         COL_WIDTH-1:0] output_column;
  logic                                   column_step;
  logic                                   tile_step;
  logic                                   has_output;
  logic                                   block_first;
  logic                                   needed;
  logic                                   output_foreground;
  logic                                   need_kernel;
  logic                                   step_last;
  logic                                   strip_last;
  logic                                   credits_ok;
  logic          [        SIZE_WIDTH-1:0] row;
  logic signed   [    TILE_ROW_WIDTH-1:0] first_row;

  // Pipeline registers
  step_event_t                            event_now;
  step_event_t                            event_r           [  1:ISSUE_TO_TREE];
  column_slot_t                           slot_now;
  column_slot_t                           slot_r            [1:ISSUE_TO_COLUMN];
  logic                                   tile_valid_r;
  tile_request_t                          tile_request_r;
  logic                                   pipeline_busy;
  logic          [CREDIT_CHECK_WIDTH-1:0] credits_next;

  assign strips = i_height[SIZE_WIDTH-1:1];
  assign width_steps = i_width;
  assign last_step = width_steps + STEP_WIDTH'(2 * KERNEL_RADIUS - 1);
  assign step_last = (step_r == last_step);
  assign strip_last = (strip_r == strips - 1'b1);

  // Clamp the step to a frame column
  always_comb begin
    if (step_r < STEP_WIDTH'(LEAD_STEPS)) begin
      column = '0;
    end else if (step_r - STEP_WIDTH'(LEAD_STEPS) >= width_steps) begin
      column = COL_WIDTH'(i_width - 1'b1);
    end else begin
      column = COL_WIDTH'(step_r - STEP_WIDTH'(LEAD_STEPS));
    end
    if (step_r >= STEP_WIDTH'(FIRST_OUTPUT_STEP)) begin
      reach_low     = COL_WIDTH'(step_r - STEP_WIDTH'(FIRST_OUTPUT_STEP));
      output_column = COL_WIDTH'(step_r - STEP_WIDTH'(FIRST_OUTPUT_STEP));
    end else begin
      reach_low     = '0;
      output_column = '0;
    end
    if (step_r < width_steps) begin
      reach_high = COL_WIDTH'(step_r);
    end else begin
      reach_high = COL_WIDTH'(i_width - 1'b1);
    end
  end

  // Take column 0 once and columns 1 to W - 1, reuse the edge columns
  assign column_step = (step_r == '0) ||
      ((step_r >= STEP_WIDTH'(LEAD_STEPS + 1)) && (step_r < width_steps + STEP_WIDTH'(LEAD_STEPS)));
  assign tile_step = (step_r == '0) ||
      ((step_r >= STEP_WIDTH'(LEAD_STEPS + PIXELS_PER_WORD)) &&
       (step_r < width_steps + STEP_WIDTH'(LEAD_STEPS)) &&
       (step_r[PIXEL_INDEX_WIDTH-1:0] == PIXEL_INDEX_WIDTH'(LEAD_STEPS)));
  assign has_output = (step_r >= STEP_WIDTH'(FIRST_OUTPUT_STEP));
  assign block_first = (output_column[BLOCK_COL_WIDTH-1:0] == '0);

  // Look up the blocks this step reaches
  assign o_issue_strip = strip_r;
  assign o_lookup_block[LOOKUP_LOW] = reach_low[COL_WIDTH-1:BLOCK_COL_WIDTH];
  assign o_lookup_block[LOOKUP_HIGH] = reach_high[COL_WIDTH-1:BLOCK_COL_WIDTH];
  assign o_lookup_block[LOOKUP_OUTPUT] = output_column[COL_WIDTH-1:BLOCK_COL_WIDTH];
  assign needed = i_lookup_foreground[LOOKUP_LOW] || i_lookup_foreground[LOOKUP_HIGH];
  assign output_foreground = has_output && i_lookup_foreground[LOOKUP_OUTPUT];
  assign need_kernel = output_foreground && block_first;

  // Find the first window row of the strip
  assign row = {strip_r, 1'b0};
  assign first_row = $signed({1'b0, row}) - TILE_ROW_WIDTH'(KERNEL_RADIUS);

  // Issue a step when records, credits and kernel allow
  assign credits_ok = !has_output || (credits_r >= CREDIT_WIDTH'(BYTES_PER_STEP));
  assign go = (state_r == ISSUE_RUN) && !second_r && i_strip_ready && credits_ok &&
      (!need_kernel || (kernel_pending_r && i_next_loaded));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r  <= ISSUE_IDLE;
      strip_r  <= '0;
      step_r   <= '0;
      second_r <= 1'b0;
    end else if (i_start) begin
      state_r  <= ISSUE_RUN;
      strip_r  <= '0;
      step_r   <= '0;
      second_r <= 1'b0;
    end else if (i_abort) begin
      state_r  <= ISSUE_IDLE;
      second_r <= 1'b0;
    end else begin
      case (state_r)
        ISSUE_RUN: begin
          if (go) begin
            second_r <= 1'b1;
          end else if (second_r) begin
            second_r <= 1'b0;
            if (step_last) begin
              step_r <= '0;
              if (strip_last) begin
                state_r <= ISSUE_DRAIN;
              end else begin
                strip_r <= strip_r + 1'b1;
              end
            end else begin
              step_r <= step_r + 1'b1;
            end
          end
        end
        ISSUE_DRAIN: begin
          if (!pipeline_busy && i_pipeline_empty) begin
            state_r <= ISSUE_IDLE;
          end
        end
        default: state_r <= ISSUE_IDLE;
      endcase
    end
  end

  assign o_busy = (state_r != ISSUE_IDLE);

  // Count credits, 2 bytes per output step
  assign credits_next = CREDIT_CHECK_WIDTH'(credits_r) +
      (i_credit_return ? CREDIT_CHECK_WIDTH'(CREDIT_RETURN_BYTES) : '0) -
      ((go && has_output) ? CREDIT_CHECK_WIDTH'(BYTES_PER_STEP) : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credits_r <= '0;
    end else if (i_start) begin
      credits_r <= CREDIT_WIDTH'(IMAGE_BUFFER_BYTES);
    end else begin
      credits_r <= CREDIT_WIDTH'(credits_next);
    end
  end

  // Track the kernel request of the next foreground block
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      kernel_pending_r <= 1'b0;
    end else if (i_start || i_abort) begin
      kernel_pending_r <= 1'b0;
    end else if (i_request_sent) begin
      kernel_pending_r <= 1'b1;
    end else if (go && need_kernel) begin
      kernel_pending_r <= 1'b0;
    end
  end

  // Hold the step for its second cycle
  always_ff @(posedge i_clk) begin
    if (go) begin
      info_r.take_column  <= column_step && needed;
      info_r.output_valid <= has_output;
      info_r.foreground   <= output_foreground;
      info_r.strip_last   <= step_last;
    end
  end

  // Describe this cycle for the pipeline
  always_comb begin
    event_now = '0;
    slot_now = '0;
    slot_now.pixel = column[PIXEL_INDEX_WIDTH-1:0];
    if (go) begin
      event_now.valid        = 1'b1;
      event_now.shift        = needed;
      event_now.output_valid = has_output;
      event_now.foreground   = output_foreground;
      event_now.advance      = need_kernel;
      slot_now.valid         = column_step && needed;
    end else if (second_r) begin
      event_now.valid        = 1'b1;
      event_now.second       = 1'b1;
      event_now.output_valid = info_r.output_valid;
      event_now.foreground   = info_r.foreground;
      event_now.strip_last   = info_r.strip_last;
      slot_now.valid         = info_r.take_column;
      slot_now.half          = 1'b1;
    end
  end

  // Delay events to each stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      for (int stage = 1; stage <= ISSUE_TO_TREE; stage++) begin
        event_r[stage] <= '0;
      end
    end else begin
      event_r[1] <= event_now;
      for (int stage = 2; stage <= ISSUE_TO_TREE; stage++) begin
        event_r[stage] <= event_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    slot_r[1] <= slot_now;
    for (int stage = 2; stage <= ISSUE_TO_COLUMN; stage++) begin
      slot_r[stage] <= slot_r[stage-1];
    end
    if (!i_rst_n || i_abort) begin
      for (int stage = 1; stage <= ISSUE_TO_COLUMN; stage++) begin
        slot_r[stage].valid <= 1'b0;
      end
    end
  end

  assign o_slot = slot_r[ISSUE_TO_COLUMN];
  assign o_shift = event_r[ISSUE_TO_SHIFT].valid && !event_r[ISSUE_TO_SHIFT].second &&
      event_r[ISSUE_TO_SHIFT].shift;
  assign o_tree_valid = event_r[ISSUE_TO_TREE].valid && event_r[ISSUE_TO_TREE].output_valid;
  assign o_tree_foreground = event_r[ISSUE_TO_TREE].foreground;
  assign o_tree_last = event_r[ISSUE_TO_TREE].strip_last;
  assign o_advance = event_r[ISSUE_TO_TREE].valid && event_r[ISSUE_TO_TREE].advance;

  // Copy the row select at the tree stage, one flop per group of tree terms.
  // A single flop would drive every pre-add mux of the tree. The keep
  // attribute stops synthesis from merging the identical copies back.
  for (genvar copy = 0; copy < SECOND_COPIES; copy++) begin : g_second
    logic second_copy_r;

    (* keep *)
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_abort) begin
        second_copy_r <= 1'b0;
      end else begin
        second_copy_r <= event_r[ISSUE_TO_TREE-1].second;
      end
    end

    assign o_tree_second[copy] = second_copy_r;
  end

  // Request the tile of the step
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      tile_valid_r <= 1'b0;
    end else begin
      tile_valid_r <= go && tile_step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (go && tile_step) begin
      tile_request_r.first_row <= first_row;
      tile_request_r.col_word  <= column[COL_WIDTH-1:PIXEL_INDEX_WIDTH];
    end
  end

  assign o_tile_valid   = tile_valid_r;
  assign o_tile_request = tile_request_r;

  always_comb begin
    pipeline_busy = tile_valid_r;
    for (int stage = 1; stage <= ISSUE_TO_TREE; stage++) begin
      pipeline_busy |= event_r[stage].valid;
    end
    for (int stage = 1; stage <= ISSUE_TO_COLUMN; stage++) begin
      pipeline_busy |= slot_r[stage].valid;
    end
  end

`ifndef SYNTHESIS
  // Count output steps of each strip
  logic [STEP_WIDTH-1:0] strip_outputs_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      strip_outputs_r <= '0;
    end else if (second_r && step_last) begin
      strip_outputs_r <= '0;
    end else if (go && has_output) begin
      strip_outputs_r <= strip_outputs_r + 1'b1;
    end
  end

  // Check W output steps per strip
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
                   second_r && step_last |-> (strip_outputs_r == width_steps))
  else $error("ngb_gabor_issue: strip ended after %0d output steps", strip_outputs_r);

  // Check credits never negative and never above the buffer
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start || state_r == ISSUE_IDLE)
                   !credits_next[CREDIT_CHECK_WIDTH-1] &&
                   (credits_next <= CREDIT_CHECK_WIDTH'(IMAGE_BUFFER_BYTES)))
  else $error("ngb_gabor_issue: credit count out of range");

  // Check one kernel request ahead at most
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_request_sent |-> !kernel_pending_r)
  else $error("ngb_gabor_issue: second kernel request before the first block issued");

  // Check advance only with a loaded kernel
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) o_advance |-> i_next_loaded)
  else $error("ngb_gabor_issue: advance without a loaded kernel");

  // Check every row select copy equals the event flag
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_tree_second == {SECOND_COPIES{event_r[ISSUE_TO_TREE].second}})
  else $error("ngb_gabor_issue: row select copies disagree");

  // Check the second cycle always follows
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) go |=> second_r)
  else $error("ngb_gabor_issue: step issued without its second cycle");
`endif

endmodule
