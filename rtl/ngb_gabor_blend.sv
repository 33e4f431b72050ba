// Pass 3 blend weight stage
module ngb_gabor_blend
  import ngb_pkg::*;
  import ngb_gabor_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_flush,
    input  logic                                 i_quad,
    input  logic        [OUTPUT_SHIFT_WIDTH-1:0] i_output_shift,
    input  logic        [       PIXEL_WIDTH-1:0] i_output_offset,
    input  logic        [       PIXEL_WIDTH-1:0] i_fill_value,
    input  logic        [OUTPUT_SHIFT_WIDTH-1:0] i_odd_shift,
    // Tree pass entering the tree
    input  blend_pass_t                          i_pass,
    // Tree result of that pass, TREE_STAGES cycles later
    input  logic signed [         ACC_WIDTH-1:0] i_acc,
    // Output bytes
    output logic                                 o_pixel_valid,
    output logic        [       PIXEL_WIDTH-1:0] o_pixel,
    output logic                                 o_pixel_last,
    output logic                                 o_odd_valid,
    output logic        [       PIXEL_WIDTH-1:0] o_odd_pixel,
    output logic                                 o_enable,
    output logic                                 o_empty
);

  localparam int WEIGHT_STAGES = 2;
  localparam int SPAN = 2 * BLOCK_SIZE;
  localparam int HALF_WIDTH = DISTANCE_WIDTH + 2;
  localparam int ROWS = 2;

  // Pass descriptors, one per tree stage
  blend_pass_t                       pass_r              [            1:TREE_STAGES];

  // Weight pipeline
  logic        [ DISTANCE_WIDTH-1:0] row_distance;
  logic        [ DISTANCE_WIDTH-1:0] column_distance;
  logic        [     HALF_WIDTH-1:0] row_near;
  logic        [     HALF_WIDTH-1:0] column_near;
  logic        [     HALF_WIDTH-1:0] own_row_sum;
  logic        [     HALF_WIDTH-1:0] neighbour_row_sum;
  logic        [     HALF_WIDTH-1:0] row_near_r;
  logic        [ DISTANCE_WIDTH-1:0] row_distance_r;
  logic        [     HALF_WIDTH-1:0] own_row_sum_r;
  logic        [     HALF_WIDTH-1:0] neighbour_row_sum_r;
  logic        [   WEIGHT_WIDTH-1:0] weight;
  logic        [   WEIGHT_WIDTH-1:0] weight_r            [WEIGHT_STAGES:TREE_STAGES];

  // Product, accumulators and output
  logic                              product_enable;
  logic                              sum_enable;
  logic                              product_clk;
  logic                              sum_clk;
  blend_pass_t                       product_pass_r;
  // Only the row and the output flags are used after the sum
  // verilator lint_off UNUSEDSIGNAL
  blend_pass_t                       sum_pass_r;
  // verilator lint_on UNUSEDSIGNAL
  logic signed [BLEND_SUM_WIDTH-1:0] product;
  logic signed [BLEND_SUM_WIDTH-1:0] product_r;
  logic signed [BLEND_SUM_WIDTH-1:0] sum;
  logic signed [BLEND_SUM_WIDTH-1:0] accumulator_r       [                     ROWS];
  logic signed [BLEND_SUM_WIDTH-1:0] total;
  logic        [    PIXEL_WIDTH-1:0] pixel_filtered;
  logic                              pixel_valid_r;
  logic                              pixel_last_r;
  logic        [    PIXEL_WIDTH-1:0] pixel_r;
  logic                              stages_busy;

  // Move the pass descriptors every cycle
  always_ff @(posedge i_clk) begin
    pass_r[1] <= i_pass;
    for (int stage = 2; stage <= TREE_STAGES; stage++) begin
      pass_r[stage] <= pass_r[stage-1];
    end
    if (!i_rst_n || i_flush) begin
      for (int stage = 1; stage <= TREE_STAGES; stage++) begin
        pass_r[stage].valid <= 1'b0;
      end
    end
  end

  // Find the distances from the block centre, odd 1 to 15
  assign row_distance = {
    i_pass.row[BLOCK_SHIFT-1] ? i_pass.row[BLOCK_SHIFT-2:0] : ~i_pass.row[BLOCK_SHIFT-2:0], 1'b1
  };
  assign column_distance = {
    i_pass.column[BLOCK_SHIFT-1] ? i_pass.column[BLOCK_SHIFT-2:0] : ~i_pass.column[BLOCK_SHIFT-2:0],
    1'b1
  };
  assign row_near = HALF_WIDTH'(SPAN) - HALF_WIDTH'(row_distance);
  assign column_near = HALF_WIDTH'(SPAN) - HALF_WIDTH'(column_distance);

  // Add the column factors of the blocks that share this kernel
  always_comb begin
    own_row_sum = '0;
    neighbour_row_sum = '0;
    if (i_pass.blocks[BLEND_OWN]) own_row_sum += column_near;
    if (i_pass.blocks[BLEND_HORIZONTAL]) own_row_sum += HALF_WIDTH'(column_distance);
    if (i_pass.blocks[BLEND_VERTICAL]) neighbour_row_sum += column_near;
    if (i_pass.blocks[BLEND_DIAGONAL]) neighbour_row_sum += HALF_WIDTH'(column_distance);
  end

  always_ff @(posedge i_clk) begin
    if (i_pass.valid) begin
      row_near_r          <= row_near;
      row_distance_r      <= row_distance;
      own_row_sum_r       <= own_row_sum;
      neighbour_row_sum_r <= neighbour_row_sum;
    end
  end

  // Multiply by the row factors, the merged weight reaches 1,024
  assign weight = WEIGHT_WIDTH'(row_near_r) * WEIGHT_WIDTH'(own_row_sum_r) +
      WEIGHT_WIDTH'(row_distance_r) * WEIGHT_WIDTH'(neighbour_row_sum_r);

  always_ff @(posedge i_clk) begin
    if (pass_r[1].valid) begin
      weight_r[WEIGHT_STAGES] <= weight;
    end
    for (int stage = WEIGHT_STAGES + 1; stage <= TREE_STAGES; stage++) begin
      weight_r[stage] <= weight_r[stage-1];
    end
  end

  // Open the product and sum stages for foreground passes only
  assign product_enable = pass_r[TREE_STAGES].valid && pass_r[TREE_STAGES].foreground;
  assign sum_enable = product_pass_r.valid && product_pass_r.foreground;
  assign o_enable = product_enable || sum_enable;

  ngb_clock_gate u_product_gate (
      .i_clk        (i_clk),
      .i_enable     (product_enable || !i_rst_n),
      .i_test_enable(1'b0),
      .o_clk        (product_clk)
  );

  ngb_clock_gate u_sum_gate (
      .i_clk        (i_clk),
      .i_enable     (sum_enable || !i_rst_n),
      .i_test_enable(1'b0),
      .o_clk        (sum_clk)
  );

  // Weight the tree result
  assign product = BLEND_SUM_WIDTH'(i_acc) * $signed({1'b0, weight_r[TREE_STAGES]});

  always_ff @(posedge product_clk) begin
    product_r <= product;
  end

  // Sum the kernels of each row
  assign sum = product_pass_r.first ? product_r : accumulator_r[product_pass_r.second] + product_r;

  always_ff @(posedge sum_clk) begin
    accumulator_r[product_pass_r.second] <= sum;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      product_pass_r.valid <= 1'b0;
      sum_pass_r.valid     <= 1'b0;
    end else begin
      product_pass_r <= pass_r[TREE_STAGES];
      sum_pass_r     <= product_pass_r;
    end
  end

  // Round, shift by the output shift and the weight scale, add offset, saturate
  assign total = accumulator_r[sum_pass_r.second];
  assign pixel_filtered = output_byte(
      OUTPUT_ROUND_WIDTH'(total),
      OUTPUT_AMOUNT_WIDTH'(i_output_shift) + OUTPUT_AMOUNT_WIDTH'(WEIGHT_SHIFT),
      i_output_offset
  );

  // Emit each row once its last kernel is summed, fill for background
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      pixel_valid_r <= 1'b0;
      pixel_last_r  <= 1'b0;
    end else begin
      pixel_valid_r <= sum_pass_r.valid && sum_pass_r.final_term;
      pixel_last_r  <= sum_pass_r.valid && sum_pass_r.final_term && sum_pass_r.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (sum_pass_r.valid && sum_pass_r.final_term) begin
      pixel_r <= sum_pass_r.foreground ? pixel_filtered : i_fill_value;
    end
  end

  assign o_pixel_valid = pixel_valid_r;
  assign o_pixel = pixel_r;
  assign o_pixel_last = pixel_last_r;

  // Send no odd bytes yet
  logic unused_odd_inputs;
  assign unused_odd_inputs = ^{i_quad, i_odd_shift, i_pass.odd, i_pass.negate};
  assign o_odd_valid = 1'b0;
  assign o_odd_pixel = '0;

  always_comb begin
    stages_busy = product_pass_r.valid || sum_pass_r.valid || pixel_valid_r;
    for (int stage = 1; stage <= TREE_STAGES; stage++) begin
      stages_busy |= pass_r[stage].valid;
    end
  end

  assign o_empty = !stages_busy;

`ifndef SYNTHESIS
  // Track the weights and open sums of each row
  logic [ROWS-1:0] row_open_r;
  logic [WEIGHT_WIDTH+1:0] weight_total_r[ROWS];
  logic [WEIGHT_WIDTH+1:0] weight_total;

  assign weight_total = (pass_r[TREE_STAGES].first ? '0 :
                         weight_total_r[pass_r[TREE_STAGES].second]) +
      (WEIGHT_WIDTH + 2)'(weight_r[TREE_STAGES]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      row_open_r <= '0;
    end else if (pass_r[TREE_STAGES].valid) begin
      row_open_r[pass_r[TREE_STAGES].second] <= !pass_r[TREE_STAGES].final_term;
      weight_total_r[pass_r[TREE_STAGES].second] <= weight_total;
    end
  end

  // Check each row sum opens with its first kernel and closes with its last
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   pass_r[TREE_STAGES].valid |->
                   (pass_r[TREE_STAGES].first == !row_open_r[pass_r[TREE_STAGES].second]))
  else $error("ngb_gabor_blend: kernel term out of order for row %0d", pass_r[TREE_STAGES].second);

  // Check the weights of a foreground output add up to one
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   pass_r[TREE_STAGES].valid && pass_r[TREE_STAGES].foreground &&
                   pass_r[TREE_STAGES].final_term |->
                   (weight_total == (WEIGHT_WIDTH + 2)'(2 ** WEIGHT_SHIFT)))
  else $error("ngb_gabor_blend: weights of one output add up to %0d", weight_total);

  // Check every block counted in exactly one kernel of the output
  logic [BLEND_BLOCKS-1:0] blocks_seen_r[ROWS];

  always_ff @(posedge i_clk) begin
    if (pass_r[TREE_STAGES].valid) begin
      blocks_seen_r[pass_r[TREE_STAGES].second] <=
          (pass_r[TREE_STAGES].first ? '0 : blocks_seen_r[pass_r[TREE_STAGES].second]) |
          pass_r[TREE_STAGES].blocks;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   pass_r[TREE_STAGES].valid && pass_r[TREE_STAGES].foreground &&
                   !pass_r[TREE_STAGES].first |->
                   ((blocks_seen_r[pass_r[TREE_STAGES].second] &
                     pass_r[TREE_STAGES].blocks) == '0))
  else $error("ngb_gabor_blend: a block weighted twice in one output");

  // Check foreground results are known
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   product_enable |-> !$isunknown(
      {i_acc, weight_r[TREE_STAGES]}
  ))
  else $error("ngb_gabor_blend: unknown tree result or weight on a foreground pass");

  // Check at most one byte per cycle, each from a closed row
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   sum_pass_r.valid && sum_pass_r.final_term |->
                   !(product_pass_r.valid && product_pass_r.final_term &&
                     (product_pass_r.second == sum_pass_r.second)))
  else $error("ngb_gabor_blend: one row closed in two cycles in a row");
`endif

endmodule
