// Blend weight stage proof harness

// The harness plays the issue point in front of the blend weight stage. A
// free request starts a column step with a free foreground bit, a free kernel
// count, a free owner kernel for each of the four blocks, a free sign for each
// kernel, a free row pair, a free column and a free strip-end bit. The step
// then sends its tree passes kernel by kernel with free stall cycles between
// them, as the issue point does without the stalls: row r before row r + 1,
// and in quad mode the even rows then the odd rows of each kernel, the odd
// ones with the kernel's sign. Idle cycles carry free pass fields with the
// valid bit clear. The tree result, the fill value, the output and odd shifts,
// the offset, the flush and the reset are free in every cycle. The quad mode
// bit is free in reset and in a flush and holds in between.
//
// A reference pipeline beside the stage carries each pass with its weight
// from the specification's table, the product and the sum of its row and
// half, and the even and odd bytes that are due TREE_STAGES + 3 cycles after
// the pass entered. The proof reads
// this file with FORMAL defined. Verilator reads it without FORMAL and runs the
// same properties as concurrent assertions.
module ngb_formal_blend
  import ngb_pkg::*;
  import ngb_gabor_pkg::*;
(
    input  logic                                                       i_clk,
    input  logic                                                       i_rst_n,
    input  logic                                                       i_flush,
    input  logic        [                  4:0]                        i_output_shift,
    input  logic        [      PIXEL_WIDTH-1:0]                        i_output_offset,
    input  logic        [      PIXEL_WIDTH-1:0]                        i_fill_value,
    input  logic                                                       i_quad,
    input  logic        [                  4:0]                        i_odd_shift,
    input  logic signed [        ACC_WIDTH-1:0]                        i_acc,
    // Choices of the issue point the harness plays
    input  logic                                                       i_step_request,
    input  logic                                                       i_step_foreground,
    input  logic        [BLEND_COUNT_WIDTH-1:0]                        i_step_kernels,
    input  logic        [     BLEND_BLOCKS-1:0][BLEND_INDEX_WIDTH-1:0] i_step_owners,
    input  logic        [    BLEND_KERNELS-1:0]                        i_step_negate,
    input  logic        [      BLOCK_SHIFT-2:0]                        i_step_row_pair,
    input  logic        [      BLOCK_SHIFT-1:0]                        i_step_column,
    input  logic                                                       i_step_last,
    input  logic                                                       i_stall,
    input  blend_pass_t                                                i_idle_pass,
    // Seen by the Verilator testbench
    output logic                                                       o_step_active,
    output logic                                                       o_pixel_valid,
    output logic        [      PIXEL_WIDTH-1:0]                        o_pixel,
    output logic                                                       o_pixel_last,
    output logic                                                       o_odd_valid,
    output logic        [      PIXEL_WIDTH-1:0]                        o_odd_pixel,
    output logic                                                       o_quad,
    output logic                                                       o_empty
);

  localparam int PASS_WIDTH = BLEND_INDEX_WIDTH + 2;
  localparam int PRODUCT_STAGE = TREE_STAGES + 1;
  localparam int SUM_STAGE = TREE_STAGES + 2;
  localparam int OUTPUT_STAGE = TREE_STAGES + 3;
  localparam int SPAN = 2 * BLOCK_SIZE;
  localparam int FACTOR_WIDTH = BLOCK_SHIFT + 2;
  localparam int ROUND_WIDTH = 64;
  localparam int PIXEL_MAX = 2 ** PIXEL_WIDTH - 1;
  localparam int ROWS = 2;
  localparam int SUMS = 2 * ROWS;
  localparam int SUM_INDEX_WIDTH = $clog2(SUMS);
  localparam int SIGNED_BYTE_MAX = 2 ** (PIXEL_WIDTH - 1) - 1;
  localparam int SIGNED_BYTE_MIN = -(2 ** (PIXEL_WIDTH - 1));

  // Pass in the reference pipeline
  typedef struct packed {
    blend_pass_t                       pass;
    logic [BLEND_INDEX_WIDTH-1:0]      kernel;
    logic [WEIGHT_WIDTH-1:0]           weight;
    logic signed [BLEND_SUM_WIDTH-1:0] term;
    logic signed [BLEND_SUM_WIDTH-1:0] total;
    logic [PIXEL_WIDTH-1:0]            pixel;
    logic [PIXEL_WIDTH-1:0]            odd_pixel;
  } entry_t;

  // Weight of a set of blocks from the specification's table, in 1,024ths
  function automatic logic [WEIGHT_WIDTH-1:0] table_weight(input logic [BLEND_BLOCKS-1:0] blocks,
                                                           input logic [BLOCK_SHIFT-1:0] row,
                                                           input logic [BLOCK_SHIFT-1:0] column);
    logic signed [FACTOR_WIDTH-1:0] row_offset;
    logic signed [FACTOR_WIDTH-1:0] column_offset;
    logic        [WEIGHT_WIDTH-1:0] row_far;
    logic        [WEIGHT_WIDTH-1:0] column_far;
    logic        [WEIGHT_WIDTH-1:0] total;
    // Find the distances |2u - 15| and |2v - 15| in 32nds of a block
    row_offset = $signed({1'b0, row, 1'b0}) - $signed(FACTOR_WIDTH'(BLOCK_SIZE - 1));
    column_offset = $signed({1'b0, column, 1'b0}) - $signed(FACTOR_WIDTH'(BLOCK_SIZE - 1));
    if (row_offset < 0) row_offset = -row_offset;
    if (column_offset < 0) column_offset = -column_offset;
    row_far = WEIGHT_WIDTH'(unsigned'(row_offset));
    column_far = WEIGHT_WIDTH'(unsigned'(column_offset));
    total = '0;
    if (blocks[BLEND_OWN])
      total += (WEIGHT_WIDTH'(SPAN) - row_far) * (WEIGHT_WIDTH'(SPAN) - column_far);
    if (blocks[BLEND_HORIZONTAL]) total += (WEIGHT_WIDTH'(SPAN) - row_far) * column_far;
    if (blocks[BLEND_VERTICAL]) total += row_far * (WEIGHT_WIDTH'(SPAN) - column_far);
    if (blocks[BLEND_DIAGONAL]) total += row_far * column_far;
    return total;
  endfunction

  // Byte of a row sum, sat8u(round(S >> (shift + 10)) + offset), half rounded up
  function automatic logic [PIXEL_WIDTH-1:0] filtered_byte(
      input logic signed [BLEND_SUM_WIDTH-1:0] sum, input logic [4:0] shift,
      input logic [PIXEL_WIDTH-1:0] offset);
    logic signed [ROUND_WIDTH-1:0] value;
    logic signed [ROUND_WIDTH-1:0] half;
    logic        [            5:0] amount;
    logic        [PIXEL_WIDTH-1:0] result;
    amount = 6'(shift) + 6'(WEIGHT_SHIFT);
    half   = $signed(ROUND_WIDTH'(1) << (amount - 6'd1));
    value  = $signed({{(ROUND_WIDTH - BLEND_SUM_WIDTH) {sum[BLEND_SUM_WIDTH-1]}}, sum});
    value  = (value + half) >>> amount;
    value  = value + $signed({{(ROUND_WIDTH - PIXEL_WIDTH) {1'b0}}, offset});
    if (value < 0) begin
      result = '0;
    end else if (value > $signed(ROUND_WIDTH'(PIXEL_MAX))) begin
      result = PIXEL_WIDTH'(PIXEL_MAX);
    end else begin
      result = PIXEL_WIDTH'(value);
    end
    return result;
  endfunction

  // Odd byte of a sum, clamp(round(S_o >> (shift + 10)), -128, 127), half rounded up
  function automatic logic [PIXEL_WIDTH-1:0] odd_reference(
      input logic signed [BLEND_SUM_WIDTH-1:0] sum, input logic [4:0] shift);
    logic signed [ROUND_WIDTH-1:0] value;
    logic signed [ROUND_WIDTH-1:0] half;
    logic        [            5:0] amount;
    logic        [PIXEL_WIDTH-1:0] result;
    amount = 6'(shift) + 6'(WEIGHT_SHIFT);
    half   = $signed(ROUND_WIDTH'(1) << (amount - 6'd1));
    value  = $signed({{(ROUND_WIDTH - BLEND_SUM_WIDTH) {sum[BLEND_SUM_WIDTH-1]}}, sum});
    value  = (value + half) >>> amount;
    if (value < $signed(ROUND_WIDTH'(SIGNED_BYTE_MIN))) begin
      result = PIXEL_WIDTH'(SIGNED_BYTE_MIN);
    end else if (value > $signed(ROUND_WIDTH'(SIGNED_BYTE_MAX))) begin
      result = PIXEL_WIDTH'(SIGNED_BYTE_MAX);
    end else begin
      result = PIXEL_WIDTH'(value);
    end
    return result;
  endfunction

  // Index of a row sum by half and row
  function automatic logic [SUM_INDEX_WIDTH-1:0] sum_of(input blend_pass_t sum_pass);
    return {sum_pass.odd, sum_pass.second};
  endfunction

  // Hold the quad mode bit between resets and flushes
  logic quad_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      quad_r <= i_quad;
    end
  end

  assign o_quad = quad_r;

  // Tree result at the stage. The bounded task of the output timing ties it
  // to 0, which leaves the products out of the search.
  logic signed [ACC_WIDTH-1:0] acc;

`ifdef NGB_FORMAL_ZERO_ACC
  assign acc = '0;
`else
  assign acc = i_acc;
`endif

  // Blend weight stage
  blend_pass_t                   pass;
  logic                          pixel_valid;
  logic        [PIXEL_WIDTH-1:0] pixel;
  logic                          pixel_foreground;
  logic                          pixel_last;
  logic                          odd_valid;
  logic        [PIXEL_WIDTH-1:0] odd_pixel;
  logic                          enable;
  logic                          empty;

  ngb_gabor_blend u_blend (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flush           (i_flush),
      .i_output_shift    (i_output_shift),
      .i_output_offset   (i_output_offset),
      .i_fill_value      (i_fill_value),
      .i_quad            (quad_r),
      .i_odd_shift       (i_odd_shift),
      .i_pass            (pass),
      .i_acc             (acc),
      .o_pixel_valid     (pixel_valid),
      .o_pixel           (pixel),
      .o_pixel_foreground(pixel_foreground),
      .o_pixel_last      (pixel_last),
      .o_odd_valid       (odd_valid),
      .o_odd_pixel       (odd_pixel),
      .o_enable          (enable),
      .o_empty           (empty)
  );

  assign o_pixel_valid = pixel_valid;
  assign o_pixel = pixel;
  assign o_pixel_last = pixel_last;
  assign o_odd_valid = odd_valid;
  assign o_odd_pixel = odd_pixel;
  assign o_empty = empty;

  // Column step being sent
  logic                                                step_active_r;
  logic [       PASS_WIDTH-1:0]                        step_index_r;
  logic                                                step_foreground_r;
  logic [BLEND_COUNT_WIDTH-1:0]                        step_kernels_r;
  logic [     BLEND_BLOCKS-1:0][BLEND_INDEX_WIDTH-1:0] step_owners_r;
  logic [    BLEND_KERNELS-1:0]                        step_negate_r;
  logic [      BLOCK_SHIFT-2:0]                        step_row_pair_r;
  logic [      BLOCK_SHIFT-1:0]                        step_column_r;
  logic                                                step_last_r;
  logic                                                step_go;
  logic                                                pass_now;
  logic                                                current_foreground;
  logic [BLEND_COUNT_WIDTH-1:0]                        current_kernels;
  logic [     BLEND_BLOCKS-1:0][BLEND_INDEX_WIDTH-1:0] current_owners;
  logic [    BLEND_KERNELS-1:0]                        current_negate;
  logic                                                current_quad;
  logic                                                current_odd;
  logic [       PASS_WIDTH-1:0]                        current_final_index;
  logic [       PASS_WIDTH-1:0]                        current_last_index;
  logic [      BLOCK_SHIFT-2:0]                        current_row_pair;
  logic [      BLOCK_SHIFT-1:0]                        current_column;
  logic                                                current_last;
  logic [       PASS_WIDTH-1:0]                        current_index;
  logic [BLEND_INDEX_WIDTH-1:0]                        current_kernel;
  logic                                                current_final;
  logic [     BLEND_BLOCKS-1:0]                        current_blocks;

  assign o_step_active = step_active_r;

  // Start a step on request, or send the next pass of the running step
  assign step_go = !step_active_r && i_step_request;
  assign pass_now = step_go || (step_active_r && !i_stall);
  assign current_foreground = step_go ? i_step_foreground : step_foreground_r;
  assign current_kernels = step_go ?
      (i_step_foreground ? i_step_kernels : BLEND_COUNT_WIDTH'(1)) : step_kernels_r;
  assign current_owners = step_go ? (i_step_foreground ? i_step_owners : '0) : step_owners_r;
  assign current_negate = step_go ? (i_step_foreground ? i_step_negate : '0) : step_negate_r;
  assign current_quad = quad_r && current_foreground;
  assign current_row_pair = step_go ? i_step_row_pair : step_row_pair_r;
  assign current_column = step_go ? i_step_column : step_column_r;
  assign current_last = step_go ? i_step_last : step_last_r;
  assign current_index = step_go ? '0 : step_index_r;
  assign current_kernel = current_quad ? BLEND_INDEX_WIDTH'(current_index >> 2) :
      BLEND_INDEX_WIDTH'(current_index >> 1);
  assign current_odd = current_quad && current_index[1];
  assign current_final_index = current_quad ? PASS_WIDTH'({current_kernels, 2'b00} - 1'b1) :
      PASS_WIDTH'({current_kernels, 1'b0} - 1'b1);
  // The strip-end flag goes with the last even pass, row r + 1 of the last kernel
  assign current_last_index = current_quad ? current_final_index - PASS_WIDTH'(2) :
      current_final_index;
  assign current_final = (current_index == current_final_index);

  always_comb begin
    for (int block = 0; block < BLEND_BLOCKS; block++) begin
      current_blocks[block] = !current_foreground || (current_owners[block] == current_kernel);
    end
  end

  // Describe the pass as the issue point does
  always_comb begin
    pass = i_idle_pass;
    pass.valid = 1'b0;
    if (pass_now) begin
      pass.valid = 1'b1;
      pass.foreground = current_foreground;
      pass.odd = current_odd;
      pass.negate = current_odd && current_negate[current_kernel];
      pass.second = current_index[0];
      pass.first = (current_kernel == '0);
      pass.final_term = !current_foreground ||
          (BLEND_COUNT_WIDTH'(current_kernel) == current_kernels - 1'b1);
      pass.last = current_last && (current_index == current_last_index);
      pass.row = {current_row_pair, current_index[0]};
      pass.column = current_column;
      pass.blocks = current_blocks;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      step_active_r <= 1'b0;
      step_index_r  <= '0;
    end else if (pass_now) begin
      step_active_r <= !current_final;
      step_index_r  <= current_final ? '0 : current_index + 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (step_go) begin
      step_foreground_r <= current_foreground;
      step_kernels_r    <= current_kernels;
      step_owners_r     <= current_owners;
      step_negate_r     <= current_negate;
      step_row_pair_r   <= current_row_pair;
      step_column_r     <= current_column;
      step_last_r       <= current_last;
    end
  end

  // Carry each pass through the reference pipeline
  entry_t                            entry_r        [1:OUTPUT_STAGE];
  logic signed [BLEND_SUM_WIDTH-1:0] row_sum;
  logic signed [BLEND_SUM_WIDTH-1:0] shadow_sum_r   [          SUMS];
  logic        [           SUMS-1:0] shadow_known_r;
  logic signed [BLEND_SUM_WIDTH-1:0] signed_term;
  logic        [    PIXEL_WIDTH-1:0] due_pixel;
  logic        [    PIXEL_WIDTH-1:0] due_odd_pixel;
  entry_t                            product_entry;
  entry_t                            sum_entry;
  logic        [SUM_INDEX_WIDTH-1:0] product_row;
  logic        [SUM_INDEX_WIDTH-1:0] sum_row;

  assign product_entry = entry_r[PRODUCT_STAGE];
  assign sum_entry = entry_r[SUM_STAGE];
  assign product_row = sum_of(product_entry.pass);
  assign sum_row = sum_of(sum_entry.pass);
  assign signed_term = product_entry.pass.negate ? -product_entry.term : product_entry.term;
  assign row_sum = product_entry.pass.first ? signed_term : shadow_sum_r[product_row] + signed_term;
  assign due_pixel = sum_entry.pass.foreground ? filtered_byte(
      sum_entry.total, i_output_shift, i_output_offset
  ) : i_fill_value;
  assign due_odd_pixel = sum_entry.pass.foreground ? odd_reference(
      sum_entry.total, i_odd_shift
  ) : '0;

  always_ff @(posedge i_clk) begin
    entry_r[1].pass <= pass;
    entry_r[1].kernel <= current_kernel;
    entry_r[1].weight <= table_weight(pass.blocks, pass.row, pass.column);
    entry_r[1].term <= '0;
    entry_r[1].total <= '0;
    entry_r[1].pixel <= '0;
    entry_r[1].odd_pixel <= '0;
    for (int stage = 2; stage <= OUTPUT_STAGE; stage++) begin
      entry_r[stage] <= entry_r[stage-1];
    end
    entry_r[PRODUCT_STAGE].term <= u_blend.product;
    entry_r[SUM_STAGE].total    <= row_sum;
    entry_r[OUTPUT_STAGE].pixel <= due_pixel;
    entry_r[OUTPUT_STAGE].odd_pixel <= due_odd_pixel;
    if (!i_rst_n || i_flush) begin
      for (int stage = 1; stage <= OUTPUT_STAGE; stage++) begin
        entry_r[stage].pass.valid <= 1'b0;
      end
    end
  end

  // Mirror the row sums from each first term on. The stage writes one in reset as well.
  always_ff @(posedge i_clk) begin
    if (product_entry.pass.valid && product_entry.pass.foreground) begin
      shadow_sum_r[product_row] <= row_sum;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      shadow_known_r <= '0;
    end else if (product_entry.pass.valid && product_entry.pass.foreground &&
                 product_entry.pass.first) begin
      shadow_known_r[product_row] <= 1'b1;
    end
  end

  // Add up the weights of each output as they leave the weight stage
  entry_t                       weight_entry;
  logic   [   WEIGHT_WIDTH+1:0] weight_sum_r [SUMS];
  logic   [   WEIGHT_WIDTH+1:0] weight_sum;
  logic   [   WEIGHT_WIDTH+1:0] weight_view  [SUMS];
  logic   [SUM_INDEX_WIDTH-1:0] weight_row;

  assign weight_entry = entry_r[1];
  assign weight_row = sum_of(weight_entry.pass);
  assign weight_sum = (weight_entry.pass.first ? '0 : weight_sum_r[weight_row]) +
      (WEIGHT_WIDTH + 2)'(u_blend.weight);

  always_ff @(posedge i_clk) begin
    if (weight_entry.pass.valid && weight_entry.pass.foreground) begin
      weight_sum_r[weight_row] <= weight_sum;
    end
  end

  // Include the pass in the first stage, for the step invariant
  always_comb begin
    for (int row = 0; row < SUMS; row++) begin
      weight_view[row] = weight_sum_r[row];
      if (weight_entry.pass.valid && weight_entry.pass.foreground &&
          (weight_row == SUM_INDEX_WIDTH'(row))) begin
        weight_view[row] = weight_sum;
      end
    end
  end

  // Note a cycle of reset or flush
  logic cleared_r;

  always_ff @(posedge i_clk) begin
    cleared_r <= !i_rst_n || i_flush;
  end

  // Read the stage's state by stage
  blend_pass_t                       design_pass  [1:OUTPUT_STAGE-1];
  logic        [   WEIGHT_WIDTH-1:0] design_weight[   1:TREE_STAGES];
  logic signed [BLEND_SUM_WIDTH-1:0] design_sum   [            SUMS];

  always_comb begin
    for (int stage = 1; stage <= TREE_STAGES; stage++) begin
      design_pass[stage] = u_blend.pass_r[stage];
    end
    design_pass[PRODUCT_STAGE] = u_blend.product_pass_r;
    design_pass[SUM_STAGE] = u_blend.sum_pass_r;
    design_weight[1] = u_blend.weight;
    for (int stage = 2; stage <= TREE_STAGES; stage++) begin
      design_weight[stage] = u_blend.weight_r[stage];
    end
    design_sum[0] = u_blend.accumulator_r[0];
    design_sum[1] = u_blend.accumulator_r[1];
    design_sum[2] = u_blend.odd_accumulator_r[0];
    design_sum[3] = u_blend.odd_accumulator_r[1];
  end

  // Property terms, true when a property fails
  localparam int PROPERTIES = 15;
  localparam int OUTPUT_DUE = 0;
  localparam int LAST_DUE = 1;
  localparam int FILL_BYTE = 2;
  localparam int FILTERED_BYTE = 3;
  localparam int TABLE_WEIGHT = 4;
  localparam int WEIGHTS_ADD_UP = 5;
  localparam int SUM_CLEARED = 6;
  localparam int SUM_HOLDS_STEP = 7;
  localparam int EMPTY_FLAG = 8;
  localparam int ENABLE_FLAG = 9;
  localparam int RESET_CLEARS = 10;
  localparam int ODD_DUE = 11;
  localparam int ODD_ZERO_BYTE = 12;
  localparam int ODD_FILTERED_BYTE = 13;
  localparam int SUM_WRITTEN = 14;

  entry_t                  output_entry;
  entry_t                  multiply_entry;
  logic                    output_due;
  logic                    odd_output_due;
  logic                    in_flight;
  logic   [PROPERTIES-1:0] failures;

  assign output_entry = entry_r[OUTPUT_STAGE];
  assign multiply_entry = entry_r[TREE_STAGES];
  assign output_due = output_entry.pass.valid && output_entry.pass.final_term &&
      !output_entry.pass.odd;
  assign odd_output_due = output_entry.pass.valid && output_entry.pass.final_term &&
      (output_entry.pass.odd || (quad_r && !output_entry.pass.foreground));

  always_comb begin
    in_flight = output_due || odd_output_due;
    for (int stage = 1; stage < OUTPUT_STAGE; stage++) begin
      in_flight |= entry_r[stage].pass.valid;
    end
  end

  always_comb begin
    failures = '0;
    failures[OUTPUT_DUE] = pixel_valid != output_due;
    failures[LAST_DUE] = pixel_last != (output_due && output_entry.pass.last);
    failures[FILL_BYTE] = output_due && !output_entry.pass.foreground &&
        (pixel != output_entry.pixel);
    failures[FILTERED_BYTE] = output_due && output_entry.pass.foreground &&
        (pixel != output_entry.pixel);
    failures[TABLE_WEIGHT] = multiply_entry.pass.valid && multiply_entry.pass.foreground &&
        (u_blend.weight_r[TREE_STAGES] != multiply_entry.weight);
    failures[WEIGHTS_ADD_UP] = weight_entry.pass.valid && weight_entry.pass.foreground &&
        weight_entry.pass.final_term && (weight_sum != (WEIGHT_WIDTH + 2)'(2 ** WEIGHT_SHIFT));
    failures[SUM_CLEARED] = sum_entry.pass.valid && sum_entry.pass.foreground &&
        sum_entry.pass.first && (design_sum[sum_row] != (sum_entry.pass.negate ?
                                                          -sum_entry.term : sum_entry.term));
    failures[SUM_HOLDS_STEP] = sum_entry.pass.valid && sum_entry.pass.foreground &&
        (design_sum[sum_row] != sum_entry.total);
    failures[EMPTY_FLAG] = empty == in_flight;
    failures[ENABLE_FLAG] = enable != ((multiply_entry.pass.valid &&
                                        multiply_entry.pass.foreground) ||
                                       (product_entry.pass.valid &&
                                        product_entry.pass.foreground));
    failures[RESET_CLEARS] = cleared_r && (!empty || pixel_valid || pixel_last || odd_valid);
    failures[ODD_DUE] = odd_valid != odd_output_due;
    failures[ODD_ZERO_BYTE] = odd_output_due && !output_entry.pass.foreground && (odd_pixel != '0);
    failures[ODD_FILTERED_BYTE] = odd_output_due && output_entry.pass.foreground &&
        (odd_pixel != output_entry.odd_pixel);
    failures[SUM_WRITTEN] = product_entry.pass.valid && product_entry.pass.foreground &&
        (product_entry.pass.first || shadow_known_r[product_row]) &&
        ((product_entry.pass.odd ? u_blend.odd_sum : u_blend.sum) != row_sum);
  end

  // Helper invariants, one bit each, true when one fails. The stage's
  // pipeline holds the passes of the reference pipeline, with their table
  // weights and products, and the row sums equal the mirrored ones.
  localparam int HELPERS = 11;
  localparam int STEP_WEIGHT_HELPER = 9;
  localparam int SUM_CHAIN_HELPER = 10;

  logic [HELPERS-1:0] helper_failures;
  logic [   SUMS-1:0] step_weight_wrong;
  logic               step_quad;

  assign step_quad = quad_r && step_foreground_r;

  // Index of the pass of a kernel, half and row in the running step
  function automatic logic [PASS_WIDTH:0] pass_index_of(
      input logic quad_step, input logic [BLEND_INDEX_WIDTH-1:0] kernel, input int sum);
    if (quad_step) begin
      return (PASS_WIDTH + 1)'({kernel, 2'b00}) + (PASS_WIDTH + 1)'(sum);
    end
    return (PASS_WIDTH + 1)'({kernel, 1'b0}) + (PASS_WIDTH + 1)'(sum % ROWS);
  endfunction

  // Tell whether the running step uses a sum and has sent its first pass
  function automatic logic sum_started(input logic quad_step, input int sum,
                                       input logic [PASS_WIDTH-1:0] index);
    if (sum >= ROWS && !quad_step) begin
      return 1'b0;
    end
    return (PASS_WIDTH + 1)'(index) > pass_index_of(quad_step, '0, sum);
  endfunction

  // A running step has sent, for each sum, the passes of its kernels below a bound
  logic [BLEND_BLOCKS-1:0] sent_blocks[SUMS];

  always_comb begin
    for (int row = 0; row < SUMS; row++) begin
      for (int block = 0; block < BLEND_BLOCKS; block++) begin
        sent_blocks[row][block] = pass_index_of(step_quad, step_owners_r[block], row) <
            (PASS_WIDTH + 1)'(step_index_r);
      end
      step_weight_wrong[row] = step_active_r && step_foreground_r &&
          sum_started(step_quad, row, step_index_r) &&
          (weight_view[row] != (WEIGHT_WIDTH + 2)
           '(table_weight(sent_blocks[row], {step_row_pair_r, 1'(row % ROWS)}, step_column_r)));
    end
  end

  // A later term of a sum finds its sum mirrored, or an earlier term ahead of it
  logic [SUMS-1:0] term_ahead      [0:PRODUCT_STAGE];
  logic            sum_chain_wrong;

  always_comb begin
    sum_chain_wrong = 1'b0;
    for (int row = 0; row < SUMS; row++) begin
      term_ahead[PRODUCT_STAGE][row] = 1'b0;
      for (int stage = PRODUCT_STAGE - 1; stage >= 0; stage--) begin
        term_ahead[stage][row] = term_ahead[stage+1][row] ||
            (entry_r[stage+1].pass.valid && entry_r[stage+1].pass.foreground &&
             (sum_of(entry_r[stage+1].pass) == SUM_INDEX_WIDTH'(row)));
      end
      for (int stage = 1; stage <= PRODUCT_STAGE; stage++) begin
        sum_chain_wrong |= entry_r[stage].pass.valid && entry_r[stage].pass.foreground &&
            !entry_r[stage].pass.first && (sum_of(entry_r[stage].pass) == SUM_INDEX_WIDTH'(row)) &&
            !shadow_known_r[row] && !term_ahead[stage][row];
      end
      sum_chain_wrong |= step_active_r && step_foreground_r && sum_started(
          step_quad, row, step_index_r
      ) && !shadow_known_r[row] && !term_ahead[0][row];
    end
  end

  always_comb begin
    logic pipeline_wrong;
    logic weight_wrong;
    logic step_wrong;
    logic quad_wrong;
    pipeline_wrong = 1'b0;
    weight_wrong   = 1'b0;
    quad_wrong     = 1'b0;
    for (int stage = 1; stage < OUTPUT_STAGE; stage++) begin
      pipeline_wrong |= (design_pass[stage].valid != entry_r[stage].pass.valid) ||
          (entry_r[stage].pass.valid && (design_pass[stage] != entry_r[stage].pass));
    end
    for (int stage = 1; stage <= TREE_STAGES; stage++) begin
      weight_wrong |= entry_r[stage].pass.valid && (design_weight[stage] != entry_r[stage].weight);
    end
    // Odd and negated passes only in a quad foreground step
    for (int stage = 1; stage <= OUTPUT_STAGE; stage++) begin
      quad_wrong |= entry_r[stage].pass.valid &&
          ((entry_r[stage].pass.odd && (!quad_r || !entry_r[stage].pass.foreground)) ||
           (entry_r[stage].pass.negate && !entry_r[stage].pass.odd));
    end
    step_wrong = 1'b0;
    if (step_active_r) begin
      step_wrong = (step_index_r == '0) ||
          ((PASS_WIDTH + 1)'(step_index_r) >
           pass_index_of(step_quad, BLEND_INDEX_WIDTH'(step_kernels_r - 1'b1), SUMS - 1)) ||
          (step_kernels_r == '0) || (step_kernels_r > BLEND_COUNT_WIDTH'(BLEND_KERNELS)) ||
          (!step_foreground_r && (step_kernels_r != BLEND_COUNT_WIDTH'(1)));
      for (int block = 0; block < BLEND_BLOCKS; block++) begin
        step_wrong |= step_foreground_r &&
            (BLEND_COUNT_WIDTH'(step_owners_r[block]) >= step_kernels_r);
      end
    end
    helper_failures = '0;
    helper_failures[0] = pipeline_wrong;
    helper_failures[1] = weight_wrong;
    helper_failures[2] = product_entry.pass.valid && product_entry.pass.foreground &&
        (u_blend.product_r != product_entry.term);
    for (int row = 0; row < SUMS; row++) begin
      helper_failures[3] |= shadow_known_r[row] && (design_sum[row] != shadow_sum_r[row]);
    end
    helper_failures[4] = !quad_r && (shadow_known_r[SUMS-1:ROWS] != '0);
    helper_failures[5] = sum_entry.pass.valid && sum_entry.pass.foreground &&
        (!shadow_known_r[sum_row] || (shadow_sum_r[sum_row] != sum_entry.total));
    helper_failures[6] = step_wrong;
    helper_failures[7] = quad_wrong;
    helper_failures[8] = !step_active_r && (step_index_r != '0);
    helper_failures[STEP_WEIGHT_HELPER] = step_weight_wrong != '0;
    helper_failures[SUM_CHAIN_HELPER] = sum_chain_wrong;
  end

  // Input rules of the issue point: one to four kernels, each block owned by one of them
  logic step_choice_legal;

  always_comb begin
    step_choice_legal = !i_step_foreground ||
        ((i_step_kernels != '0) && (i_step_kernels <= BLEND_COUNT_WIDTH'(BLEND_KERNELS)));
    for (int block = 0; block < BLEND_BLOCKS; block++) begin
      step_choice_legal &= !i_step_foreground ||
          (BLEND_COUNT_WIDTH'(i_step_owners[block]) < i_step_kernels);
    end
  end

  // Note the last output and a flush that cut a step, for the cover points
  logic previous_output_kernels_r;
  logic flush_cut_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      previous_output_kernels_r <= 1'b0;
    end else if (pixel_valid) begin
      previous_output_kernels_r <= output_entry.pass.foreground &&
          (output_entry.kernel == BLEND_INDEX_WIDTH'(BLEND_KERNELS - 1));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      flush_cut_r <= 1'b0;
    end else if (i_flush && step_active_r) begin
      flush_cut_r <= 1'b1;
    end
  end

`ifdef FORMAL
  // Start in reset
  ngb_formal_reset u_reset (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  // Keep every step within the input rules
  always_comb begin
    if (step_go) begin
      assume (step_choice_legal);
    end
  end

  // Prove the properties. The bounded task of the deliberate test bugs leaves
  // out the two filtered-byte properties, whose rounding makes each step long,
  // and the bounded task of the output timing keeps only the timing properties.
  for (genvar term = 0; term < PROPERTIES; term++) begin : g_property
`ifdef NGB_FORMAL_TIMING_ONLY
    if (term == OUTPUT_DUE || term == LAST_DUE || term == EMPTY_FLAG || term == ENABLE_FLAG ||
        term == RESET_CLEARS || term == ODD_DUE) begin : g_searched
      assert property (@(posedge i_clk) !i_rst_n || !failures[term]);
    end
`elsif NGB_FORMAL_NO_BYTES
    if (term != FILTERED_BYTE && term != ODD_FILTERED_BYTE) begin : g_searched
      assert property (@(posedge i_clk) !i_rst_n || !failures[term]);
    end
`else
    assert property (@(posedge i_clk) !i_rst_n || !failures[term]);
`endif
  end

  // Prove the helper invariants, which close the induction. The bounded task
  // of the deliberate test bugs leaves them out to keep its steps short.
`ifndef NGB_FORMAL_NO_HELPERS
  for (genvar helper = 0; helper < HELPERS; helper++) begin : g_helper
    assert property (@(posedge i_clk) !i_rst_n || !helper_failures[helper]);
  end
`endif

  // Show a four-kernel output, a fill byte, a strip end, a fill byte right after four kernels,
  // and a foreground output after a flush that cut a step
  cover property (@(posedge i_clk) i_rst_n && pixel_valid && output_entry.pass.foreground &&
                 (output_entry.kernel == BLEND_INDEX_WIDTH'(BLEND_KERNELS - 1)) &&
                 output_entry.pass.second);
  cover property (@(posedge i_clk) i_rst_n && pixel_valid && !output_entry.pass.foreground);
  cover property (@(posedge i_clk) i_rst_n && pixel_last && output_entry.pass.foreground);
  cover property (@(posedge i_clk) i_rst_n && pixel_valid && !output_entry.pass.foreground &&
                 previous_output_kernels_r);
  cover property (@(posedge i_clk) i_rst_n && pixel_valid && output_entry.pass.foreground &&
                 flush_cut_r);

  // Show an odd byte of four kernels with a negated term, and an odd zero right after it
  cover property (@(posedge i_clk) i_rst_n && odd_valid && output_entry.pass.foreground &&
                 (output_entry.kernel == BLEND_INDEX_WIDTH'(BLEND_KERNELS - 1)) &&
                 output_entry.pass.second && (odd_pixel != '0) && (step_negate_r != '0));
  cover property (@(posedge i_clk) i_rst_n && odd_valid && !output_entry.pass.foreground &&
                 previous_output_kernels_r);
`else
  // Count property failures and the cycles that exercise each property
  `include "ngb_formal_checks.svh"
  `NGB_FORMAL_CHECK_COUNTER(PROPERTIES + 2)

  localparam int HELPER_CHECK = PROPERTIES;
  localparam int RULE_CHECK = PROPERTIES + 1;
  logic [CHECKS-1:0] check_holds;

  initial begin
    u_checks.name[OUTPUT_DUE] = "one output when due, nothing lost or doubled";
    u_checks.name[LAST_DUE] = "strip end flag with its output";
    u_checks.name[FILL_BYTE] = "fill byte for a background output";
    u_checks.name[FILTERED_BYTE] = "filtered byte for a foreground output";
    u_checks.name[TABLE_WEIGHT] = "weight at the multiplier matches the table";
    u_checks.name[WEIGHTS_ADD_UP] = "weights of an output add up to 1,024";
    u_checks.name[SUM_CLEARED] = "row sum cleared at a step's first term";
    u_checks.name[SUM_HOLDS_STEP] = "row sum holds the step's terms";
    u_checks.name[EMPTY_FLAG] = "empty flag";
    u_checks.name[ENABLE_FLAG] = "clock enable";
    u_checks.name[RESET_CLEARS] = "reset and flush clear the control state";
    u_checks.name[ODD_DUE] = "one odd byte when due, nothing lost or doubled";
    u_checks.name[ODD_ZERO_BYTE] = "odd byte 0 for a background output";
    u_checks.name[ODD_FILTERED_BYTE] = "odd byte of a foreground output";
    u_checks.name[SUM_WRITTEN] = "row sum written with the step's terms";
    u_checks.name[HELPER_CHECK] = "helper invariants";
    u_checks.name[RULE_CHECK] = "input rules of the testbench";
  end

  // Mark the cycles in which each property is exercised
  assign check_triggered[OUTPUT_DUE] = output_due;
  assign check_triggered[LAST_DUE] = output_due && output_entry.pass.last;
  assign check_triggered[FILL_BYTE] = output_due && !output_entry.pass.foreground;
  assign check_triggered[FILTERED_BYTE] = output_due && output_entry.pass.foreground;
  assign check_triggered[TABLE_WEIGHT] = multiply_entry.pass.valid &&
      multiply_entry.pass.foreground;
  assign check_triggered[WEIGHTS_ADD_UP] = weight_entry.pass.valid &&
      weight_entry.pass.foreground && weight_entry.pass.final_term;
  assign check_triggered[SUM_CLEARED] = sum_entry.pass.valid && sum_entry.pass.foreground &&
      sum_entry.pass.first;
  assign check_triggered[SUM_HOLDS_STEP] = sum_entry.pass.valid && sum_entry.pass.foreground &&
      !sum_entry.pass.first;
  assign check_triggered[EMPTY_FLAG] = in_flight;
  assign check_triggered[ENABLE_FLAG] = enable;
  assign check_triggered[RESET_CLEARS] = cleared_r;
  assign check_triggered[ODD_DUE] = odd_output_due;
  assign check_triggered[ODD_ZERO_BYTE] = odd_output_due && !output_entry.pass.foreground;
  assign check_triggered[ODD_FILTERED_BYTE] = odd_output_due && output_entry.pass.foreground;
  assign check_triggered[SUM_WRITTEN] = product_entry.pass.valid && product_entry.pass.foreground;
  assign check_triggered[HELPER_CHECK] = step_active_r;
  assign check_triggered[RULE_CHECK] = step_go && i_step_foreground;

  assign check_holds = {!step_go || step_choice_legal, helper_failures == '0, ~failures};

  for (genvar check = 0; check < CHECKS; check++) begin : g_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) check_holds[check])
    else begin
      u_checks.count_failure(check);
      $display("ngb_formal_blend: %0s fails", u_checks.name[check]);
    end
  end
`endif

endmodule
