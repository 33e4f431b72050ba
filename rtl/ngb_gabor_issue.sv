// Pass 3 column-step issue
module ngb_gabor_issue
  import ngb_pkg::*;
  import ngb_gabor_pkg::*;
(
    input  logic                                                      i_clk,
    input  logic                                                      i_rst_n,
    input  logic                                                      i_start,
    input  logic                                                      i_abort,
    input  logic                                                      i_blend,
    input  logic                                                      i_quad,
    input  logic          [      SIZE_WIDTH-1:0]                      i_width,
    // Only the strip count of the height is used
    // verilator lint_off UNUSEDSIGNAL
    input  logic          [      SIZE_WIDTH-1:0]                      i_height,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                                      o_busy,
    // Tile port
    output logic                                                      o_tile_valid,
    output tile_request_t                                             o_tile_request,
    // Record lookups
    output logic          [     STRIP_WIDTH-1:0]                      o_issue_strip,
    input  logic                                                      i_strip_ready,
    output logic          [         LOOKUPS-1:0][BLOCK_COL_WIDTH-1:0] o_lookup_block,
    input  logic          [         LOOKUPS-1:0]                      i_lookup_foreground,
    // Kernel state
    input  logic                                                      i_request_sent,
    input  logic                                                      i_next_loaded,
    // Planned half blocks and coefficient files, blend mode
    input  logic                                                      i_group_valid,
    input  group_plan_t                                               i_group,
    output logic                                                      o_group_take,
    input  logic          [      POOL_FILES-1:0]                      i_file_valid,
    output logic          [POOL_INDEX_WIDTH-1:0]                      o_read_file,
    output logic                                                      o_read_odd,
    output logic          [      POOL_FILES-1:0]                      o_release,
    output logic                                                      o_load_wait,
    // Credits from the write master, even and odd image
    input  logic                                                      i_credit_return,
    input  logic                                                      i_odd_credit_return,
    // Pipeline behind the issue point
    input  logic                                                      i_pipeline_empty,
    output column_slot_t                                              o_slot,
    output logic                                                      o_shift,
    output logic                                                      o_tree_valid,
    output logic                                                      o_tree_foreground,
    output logic          [   SELECT_COPIES-1:0]                      o_tree_second,
    output logic          [   SELECT_COPIES-1:0]                      o_tree_odd,
    output logic                                                      o_tree_last,
    output logic                                                      o_advance,
    output blend_pass_t                                               o_blend_pass
);

  localparam int LEAD_STEPS = KERNEL_RADIUS;
  localparam int FIRST_OUTPUT_STEP = 2 * KERNEL_RADIUS;
  localparam int CREDIT_CHECK_WIDTH = CREDIT_WIDTH + 2;
  // Fields of a pass index. The row bit selects row r + 1 and the kernel sits
  // above it. In quad mode the odd bit comes between them, because the odd
  // passes of a kernel follow its even passes.
  localparam int PASS_ROW_BIT = 0;
  localparam int PASS_ODD_BIT = 1;
  localparam int PLAIN_KERNEL_LOW = 1;
  localparam int QUAD_KERNEL_LOW = 2;
  localparam int ODD_PASSES = QUAD_PASSES - PLAIN_PASSES;
  localparam int PASS_WIDTH = QUAD_KERNEL_LOW + BLEND_INDEX_WIDTH;
  localparam int ISSUE_TO_RELEASE = ISSUE_TO_TREE + 2;

  typedef enum logic [1:0] {
    ISSUE_IDLE,
    ISSUE_RUN,
    ISSUE_DRAIN
  } issue_state_e;

  // Find the last pass of a step that runs each kernel in the given passes
  function automatic logic [PASS_WIDTH-1:0] final_pass_of(
      input logic [BLEND_COUNT_WIDTH-1:0] kernels, input logic [PASS_WIDTH-1:0] passes);
    return PASS_WIDTH'(kernels) * passes - 1'b1;
  endfunction

  // Tree pass of a blended step with its coefficient file
  typedef struct packed {
    blend_pass_t                 pass;
    logic [POOL_INDEX_WIDTH-1:0] file;
  } blend_event_t;

  // Step held for its later passes
  typedef struct packed {
    logic take_column;
    logic output_valid;
    logic foreground;
    logic quad;
    logic strip_last;
  } step_info_t;

  issue_state_e                           state_r;
  logic          [       STRIP_WIDTH-1:0] strip_r;
  logic          [        STEP_WIDTH-1:0] step_r;
  logic          [        PASS_WIDTH-1:0] pass_r;
  logic          [        PASS_WIDTH-1:0] final_pass_r;
  logic                                   holding;
  logic                                   final_pass;
  logic          [      CREDIT_WIDTH-1:0] credits_r;
  logic          [      CREDIT_WIDTH-1:0] odd_credits_r;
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
  logic                                   even_space;
  logic                                   odd_space;
  logic                                   credits_ok;
  logic                                   quad_step;

  // Half blocks and tree passes, blend mode
  group_plan_t                            group_r;
  group_plan_t                            step_group;
  // The foreground of a pass comes with its step
  // verilator lint_off UNUSEDSIGNAL
  group_plan_t                            pass_group;
  // verilator lint_on UNUSEDSIGNAL
  logic                                   group_first;
  logic                                   group_end;
  logic                                   group_files_ready;
  logic                                   group_ok;
  logic                                   blend_step;
  logic          [        PASS_WIDTH-1:0] step_final_pass;
  logic          [        PASS_WIDTH-1:0] pass_index;
  logic                                   pass_quad;
  logic                                   pass_odd;
  logic          [ BLEND_INDEX_WIDTH-1:0] pass_kernel;
  logic          [       BLOCK_SHIFT-1:0] column_in_block_r;
  logic                                   group_end_r;
  logic          [        POOL_FILES-1:0] group_files;
  blend_event_t                           blend_now;
  blend_event_t                           blend_r           [   1:ISSUE_TO_TREE];
  logic          [        POOL_FILES-1:0] release_now;
  logic          [        POOL_FILES-1:0] release_r         [1:ISSUE_TO_RELEASE];
  logic          [        SIZE_WIDTH-1:0] row;
  logic signed   [    TILE_ROW_WIDTH-1:0] first_row;

  // Pipeline registers
  step_event_t                            event_now;
  step_event_t                            event_r           [   1:ISSUE_TO_TREE];
  column_slot_t                           slot_now;
  column_slot_t                           slot_r            [ 1:ISSUE_TO_COLUMN];
  logic                                   tile_valid_r;
  tile_request_t                          tile_request_r;
  logic                                   pipeline_busy;
  logic          [CREDIT_CHECK_WIDTH-1:0] credits_next;
  logic          [CREDIT_CHECK_WIDTH-1:0] odd_credits_next;

  assign strips = i_height[SIZE_WIDTH-1:1];
  assign width_steps = i_width;
  assign last_step = width_steps + STEP_WIDTH'(2 * KERNEL_RADIUS - 1);
  assign step_last = (step_r == last_step);
  assign holding = (pass_r != '0);
  assign final_pass = holding && (pass_r == final_pass_r);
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
  assign block_first = (output_column[BLOCK_SHIFT-1:0] == '0);

  // Look up the blocks this step reaches
  assign o_issue_strip = strip_r;
  assign o_lookup_block[LOOKUP_LOW] = reach_low[COL_WIDTH-1:BLOCK_SHIFT];
  assign o_lookup_block[LOOKUP_HIGH] = reach_high[COL_WIDTH-1:BLOCK_SHIFT];
  assign o_lookup_block[LOOKUP_OUTPUT] = output_column[COL_WIDTH-1:BLOCK_SHIFT];
  assign needed = i_lookup_foreground[LOOKUP_LOW] || i_lookup_foreground[LOOKUP_HIGH];
  assign output_foreground = has_output && i_lookup_foreground[LOOKUP_OUTPUT];
  assign need_kernel = !i_blend && output_foreground && block_first;

  // Find the first window row of the strip
  assign row = {strip_r, 1'b0};
  assign first_row = $signed({1'b0, row}) - TILE_ROW_WIDTH'(KERNEL_RADIUS);

  // Take a planned half block at its first step, once its files are loaded
  assign group_first = i_blend && has_output && (output_column[GROUP_SHIFT-1:0] == '0);
  assign group_end = i_blend && has_output &&
      (output_column[GROUP_SHIFT-1:0] == GROUP_SHIFT'(GROUP_STEPS - 1));
  assign step_group = group_first ? i_group : group_r;

  always_comb begin
    group_files_ready = 1'b1;
    group_files = '0;
    for (int kernel = 0; kernel < BLEND_KERNELS; kernel++) begin
      if (step_group.foreground && (BLEND_COUNT_WIDTH'(kernel) < step_group.kernels)) begin
        group_files_ready &= i_file_valid[step_group.files[kernel]];
        group_files[step_group.files[kernel]] = 1'b1;
      end
    end
  end

  assign group_ok   = !group_first || (i_group_valid && group_files_ready);
  assign blend_step = i_blend && has_output && output_foreground;
  assign quad_step  = i_quad && output_foreground;

  // Hold a foreground step two cycles per kernel, or four in quad mode
  always_comb begin
    if (blend_step && quad_step) begin
      step_final_pass = final_pass_of(step_group.kernels, PASS_WIDTH'(QUAD_PASSES));
    end else if (blend_step) begin
      step_final_pass = final_pass_of(step_group.kernels, PASS_WIDTH'(PLAIN_PASSES));
    end else if (quad_step) begin
      step_final_pass = PASS_WIDTH'(QUAD_PASSES - 1);
    end else begin
      step_final_pass = PASS_WIDTH'(PLAIN_PASSES - 1);
    end
  end

  // Issue a step when records, credits, kernel and files allow. The odd
  // counter counts in quad mode only.
  assign even_space = (credits_r >= CREDIT_WIDTH'(BYTES_PER_STEP));
  assign odd_space = !i_quad || (odd_credits_r >= CREDIT_WIDTH'(BYTES_PER_STEP));
  assign credits_ok = !has_output || (even_space && odd_space);
  assign go = (state_r == ISSUE_RUN) && !holding && i_strip_ready && credits_ok &&
      (!need_kernel || (kernel_pending_r && i_next_loaded)) && group_ok;
  assign o_group_take = go && group_first;

  // Count cycles a foreground half block waits for its plan or its loads alone.
  // A cycle that also waits for records, normalized rows or credits is not a load wait,
  // and neither is the first cycle of an abort drain, which the issue point still spends
  // in its run state.
  assign o_load_wait = (state_r == ISSUE_RUN) && !holding && i_strip_ready && credits_ok &&
      group_first && output_foreground && !(i_group_valid && group_files_ready) && !i_abort;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ISSUE_IDLE;
      strip_r      <= '0;
      step_r       <= '0;
      pass_r       <= '0;
      final_pass_r <= '0;
    end else if (i_start) begin
      state_r <= ISSUE_RUN;
      strip_r <= '0;
      step_r  <= '0;
      pass_r  <= '0;
    end else if (i_abort) begin
      state_r <= ISSUE_IDLE;
      pass_r  <= '0;
    end else begin
      case (state_r)
        ISSUE_RUN: begin
          if (go) begin
            pass_r       <= PASS_WIDTH'(1);
            final_pass_r <= step_final_pass;
          end else if (holding && !final_pass) begin
            pass_r <= pass_r + 1'b1;
          end else if (final_pass) begin
            pass_r <= '0;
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

  assign odd_credits_next = CREDIT_CHECK_WIDTH'(odd_credits_r) +
      (i_odd_credit_return ? CREDIT_CHECK_WIDTH'(CREDIT_RETURN_BYTES) : '0) -
      ((go && has_output && i_quad) ? CREDIT_CHECK_WIDTH'(BYTES_PER_STEP) : '0);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      credits_r     <= '0;
      odd_credits_r <= '0;
    end else if (i_start) begin
      credits_r     <= CREDIT_WIDTH'(IMAGE_BUFFER_BYTES);
      odd_credits_r <= CREDIT_WIDTH'(IMAGE_BUFFER_BYTES);
    end else begin
      credits_r     <= CREDIT_WIDTH'(credits_next);
      odd_credits_r <= CREDIT_WIDTH'(odd_credits_next);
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

  // Hold the half block of the running steps. The reset keeps the file select
  // inside the pool before the first half block is taken.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_r <= '0;
    end else if (o_group_take) begin
      group_r <= i_group;
    end
  end

  // Hold the step for its later passes
  always_ff @(posedge i_clk) begin
    if (go) begin
      column_in_block_r <= output_column[BLOCK_SHIFT-1:0];
      group_end_r       <= group_end && output_foreground;
    end
  end

  always_ff @(posedge i_clk) begin
    if (go) begin
      info_r.take_column  <= column_step && needed;
      info_r.output_valid <= has_output;
      info_r.foreground   <= output_foreground;
      info_r.quad         <= quad_step;
      info_r.strip_last   <= step_last;
    end
  end

  // Describe this cycle for the pipeline. The last strip flag marks the last
  // even pass of the strip and, in quad mode, also its last odd pass.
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
    end else if (holding) begin
      event_now.valid = 1'b1;
      event_now.second = pass_r[PASS_ROW_BIT];
      event_now.odd = info_r.quad && pass_r[PASS_ODD_BIT];
      event_now.output_valid = info_r.output_valid;
      event_now.foreground = info_r.foreground;
      event_now.strip_last   = info_r.strip_last &&
          (final_pass || (info_r.quad && (pass_r == final_pass_r - PASS_WIDTH'(ODD_PASSES))));
      slot_now.valid = info_r.take_column && (pass_r == PASS_WIDTH'(1));
      slot_now.half = 1'b1;
    end
  end

  // Describe the tree pass for the weight stage and the file it reads. A quad
  // step runs each kernel as even row r, even row r + 1, odd row r, odd row r + 1.
  assign pass_index = go ? '0 : pass_r;
  assign pass_quad = go ? quad_step : info_r.quad;
  assign pass_odd = pass_quad && pass_index[PASS_ODD_BIT];
  assign pass_kernel = pass_quad ? pass_index[QUAD_KERNEL_LOW+:BLEND_INDEX_WIDTH] :
      pass_index[PLAIN_KERNEL_LOW+:BLEND_INDEX_WIDTH];
  assign pass_group = go ? step_group : group_r;

  always_comb begin
    blend_now = '0;
    blend_now.file = pass_group.files[pass_kernel];
    blend_now.pass.foreground = event_now.foreground;
    blend_now.pass.odd = pass_odd;
    blend_now.pass.negate = pass_odd && pass_group.negate[pass_kernel];
    blend_now.pass.second = pass_index[PASS_ROW_BIT];
    blend_now.pass.first = (pass_kernel == '0);
    blend_now.pass.final_term = !event_now.foreground ||
        (BLEND_COUNT_WIDTH'(pass_kernel) == pass_group.kernels - 1'b1);
    blend_now.pass.last = event_now.strip_last;
    blend_now.pass.row = {strip_r[BLOCK_SHIFT-2:0], pass_index[PASS_ROW_BIT]};
    blend_now.pass.column = go ? output_column[BLOCK_SHIFT-1:0] : column_in_block_r;
    blend_now.pass.blocks = event_now.foreground ? pass_group.blocks[pass_kernel] : '1;
    blend_now.pass.valid = i_blend && event_now.valid && event_now.output_valid;
  end

  // Release the files of a half block once its last pass leaves the multipliers
  assign release_now = (holding && final_pass && group_end_r) ? group_files : '0;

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

  // Delay blend passes to the tree and releases past the multipliers.
  // The file is reset as well, because the unit clock stops after a short
  // reset and would hold a random file select until pass 3 of a blend job.
  always_ff @(posedge i_clk) begin
    blend_r[1] <= blend_now;
    for (int stage = 2; stage <= ISSUE_TO_TREE; stage++) begin
      blend_r[stage] <= blend_r[stage-1];
    end
    if (!i_rst_n || i_abort) begin
      for (int stage = 1; stage <= ISSUE_TO_TREE; stage++) begin
        blend_r[stage].pass.valid <= 1'b0;
        blend_r[stage].file       <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      for (int stage = 1; stage <= ISSUE_TO_RELEASE; stage++) begin
        release_r[stage] <= '0;
      end
    end else begin
      release_r[1] <= release_now;
      for (int stage = 2; stage <= ISSUE_TO_RELEASE; stage++) begin
        release_r[stage] <= release_r[stage-1];
      end
    end
  end

  assign o_blend_pass = blend_r[ISSUE_TO_TREE].pass;
  assign o_read_file = blend_r[ISSUE_TO_TREE].file;
  assign o_read_odd = event_r[ISSUE_TO_TREE].odd;
  assign o_release = release_r[ISSUE_TO_RELEASE];

  assign o_slot = slot_r[ISSUE_TO_COLUMN];
  assign o_shift = event_r[ISSUE_TO_SHIFT].valid && !event_r[ISSUE_TO_SHIFT].second &&
      event_r[ISSUE_TO_SHIFT].shift;
  assign o_tree_valid = event_r[ISSUE_TO_TREE].valid && event_r[ISSUE_TO_TREE].output_valid;
  assign o_tree_foreground = event_r[ISSUE_TO_TREE].foreground;
  assign o_tree_last = event_r[ISSUE_TO_TREE].strip_last;
  assign o_advance = event_r[ISSUE_TO_TREE].valid && event_r[ISSUE_TO_TREE].advance;

  // Copy the row select and the add or subtract select at the tree stage, one
  // flop each per group of tree terms. A single flop would drive every pre-add
  // mux of the tree. The keep attribute stops synthesis from merging the
  // identical copies back.
  for (genvar copy = 0; copy < SELECT_COPIES; copy++) begin : g_select
    logic second_copy_r;
    logic odd_copy_r;

    (* keep *)
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_abort) begin
        second_copy_r <= 1'b0;
      end else begin
        second_copy_r <= event_r[ISSUE_TO_TREE-1].second;
      end
    end

    (* keep *)
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || i_abort) begin
        odd_copy_r <= 1'b0;
      end else begin
        odd_copy_r <= event_r[ISSUE_TO_TREE-1].odd;
      end
    end

    assign o_tree_second[copy] = second_copy_r;
    assign o_tree_odd[copy] = odd_copy_r;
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
    for (int stage = 1; stage <= ISSUE_TO_RELEASE; stage++) begin
      pipeline_busy |= (release_r[stage] != '0);
    end
  end

`ifndef SYNTHESIS
  // Count output steps of each strip
  logic [STEP_WIDTH-1:0] strip_outputs_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      strip_outputs_r <= '0;
    end else if (final_pass && step_last) begin
      strip_outputs_r <= '0;
    end else if (go && has_output) begin
      strip_outputs_r <= strip_outputs_r + 1'b1;
    end
  end

  // Check W output steps per strip
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
                   final_pass && step_last |-> (strip_outputs_r == width_steps))
  else $error("ngb_gabor_issue: strip ended after %0d output steps", strip_outputs_r);

  // Check credits never negative and never above the buffer
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start || state_r == ISSUE_IDLE)
                   !credits_next[CREDIT_CHECK_WIDTH-1] &&
                   (credits_next <= CREDIT_CHECK_WIDTH'(IMAGE_BUFFER_BYTES)))
  else $error("ngb_gabor_issue: credit count out of range");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start || state_r == ISSUE_IDLE)
                   !odd_credits_next[CREDIT_CHECK_WIDTH-1] &&
                   (odd_credits_next <= CREDIT_CHECK_WIDTH'(IMAGE_BUFFER_BYTES)))
  else $error("ngb_gabor_issue: odd credit count out of range");

  // Check no odd credit spent and no odd pass without quad mode
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start || state_r == ISSUE_IDLE)
                   !i_quad |-> (odd_credits_r == CREDIT_WIDTH'(IMAGE_BUFFER_BYTES)) &&
                   !event_now.odd && !o_read_odd && (o_tree_odd == '0))
  else $error("ngb_gabor_issue: odd credit or odd pass with quad mode clear");

  // Check one kernel request ahead at most
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_request_sent |-> !kernel_pending_r)
  else $error("ngb_gabor_issue: second kernel request before the first block issued");

  // Check advance only with a loaded kernel
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) o_advance |-> i_next_loaded)
  else $error("ngb_gabor_issue: advance without a loaded kernel");

  // Check every row select copy equals the event flag
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_tree_second == {SELECT_COPIES{event_r[ISSUE_TO_TREE].second}})
  else $error("ngb_gabor_issue: row select copies disagree");

  // Check every add or subtract select copy equals the event flag
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_tree_odd == {SELECT_COPIES{event_r[ISSUE_TO_TREE].odd}})
  else $error("ngb_gabor_issue: add or subtract select copies disagree");

  // Check the odd half is read only by the odd passes of a foreground step
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   event_now.odd |->
                   holding && info_r.quad && info_r.foreground && pass_r[PASS_ODD_BIT])
  else $error("ngb_gabor_issue: odd pass outside the odd half of a quad step");

  // Check the state and the pass count in range
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r == ISSUE_IDLE) || (state_r == ISSUE_RUN) || (state_r == ISSUE_DRAIN))
  else $error("ngb_gabor_issue: illegal state %0d", state_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   holding |-> (pass_r <= final_pass_r))
  else $error("ngb_gabor_issue: pass %0d of %0d", pass_r, final_pass_r);

  // Check the later passes always follow
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) go |=> holding)
  else $error("ngb_gabor_issue: step issued without its later passes");

  // Check two passes in plain mode and two per kernel in blend mode, twice that
  // for a foreground step in quad mode
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   go |-> (step_final_pass == PASS_WIDTH'(PLAIN_PASSES - 1)) && !quad_step ||
                   (step_final_pass == PASS_WIDTH'(QUAD_PASSES - 1)) && quad_step && !blend_step ||
                   (blend_step && (step_group.kernels >= BLEND_COUNT_WIDTH'(1)) &&
                    (step_group.kernels <= BLEND_COUNT_WIDTH'(BLEND_KERNELS))))
  else $error("ngb_gabor_issue: step with %0d passes", step_final_pass + 1'b1);

  // Check the half block agrees with the records
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   go && i_blend && has_output |-> (step_group.foreground == output_foreground))
  else $error("ngb_gabor_issue: half block plan and records disagree on the foreground");

  // Check every foreground tree pass reads a loaded file
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   o_blend_pass.valid && o_blend_pass.foreground |-> i_file_valid[o_read_file])
  else $error("ngb_gabor_issue: tree pass reads file %0d before its load", o_read_file);

  // Check a load wait holds the step that would issue otherwise
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   o_load_wait |-> !go && (state_r == ISSUE_RUN) && !holding && !group_ok)
  else
    $error("ngb_gabor_issue: load wait counted while the step issues or waits for another cause");

  // Check nothing blended and nothing taken in plain mode
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !i_blend |-> !o_group_take && (release_now == '0) && !blend_now.pass.valid)
  else $error("ngb_gabor_issue: blend activity in plain mode");
`endif

endmodule
