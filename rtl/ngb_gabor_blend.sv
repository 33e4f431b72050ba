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
    output logic                                 o_pixel_foreground,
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
  logic signed [BLEND_SUM_WIDTH-1:0] odd_base;
  logic signed [BLEND_SUM_WIDTH-1:0] odd_sum;
  logic signed [BLEND_SUM_WIDTH-1:0] odd_accumulator_r   [                     ROWS];
  logic signed [BLEND_SUM_WIDTH-1:0] total;
  logic signed [BLEND_SUM_WIDTH-1:0] odd_total;
  logic        [    PIXEL_WIDTH-1:0] pixel_filtered;
  logic        [    PIXEL_WIDTH-1:0] odd_filtered;
  logic                              pixel_valid_r;
  logic                              pixel_last_r;
  logic        [    PIXEL_WIDTH-1:0] pixel_r;
  logic                              pixel_foreground_r;
  logic                              odd_valid_r;
  logic        [    PIXEL_WIDTH-1:0] odd_pixel_r;
  logic                              even_due;
  logic                              odd_due;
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

  // Sum the odd kernels of each row, subtracting a negated term
  assign odd_base = product_pass_r.first ? '0 : odd_accumulator_r[product_pass_r.second];
  assign odd_sum = product_pass_r.negate ? odd_base - product_r : odd_base + product_r;

  always_ff @(posedge sum_clk) begin
    if (!product_pass_r.odd) begin
      accumulator_r[product_pass_r.second] <= sum;
    end
  end

  always_ff @(posedge sum_clk) begin
    if (product_pass_r.odd) begin
      odd_accumulator_r[product_pass_r.second] <= odd_sum;
    end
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

  // Round, shift by the odd shift and the weight scale, clamp
  assign odd_total = odd_accumulator_r[sum_pass_r.second];
  assign odd_filtered = odd_byte(
      OUTPUT_ROUND_WIDTH'(odd_total),
      OUTPUT_AMOUNT_WIDTH'(i_odd_shift) + OUTPUT_AMOUNT_WIDTH'(WEIGHT_SHIFT)
  );

  // Close the even row of an even pass, and the odd row of an odd pass or, in
  // quad mode, of a background pass
  assign even_due = sum_pass_r.valid && sum_pass_r.final_term && !sum_pass_r.odd;
  assign odd_due = sum_pass_r.valid && sum_pass_r.final_term &&
      (sum_pass_r.odd || (i_quad && !sum_pass_r.foreground));

  // Emit each row once its last kernel is summed, fill for background
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      pixel_valid_r <= 1'b0;
      pixel_last_r  <= 1'b0;
    end else begin
      pixel_valid_r <= even_due;
      pixel_last_r  <= even_due && sum_pass_r.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (even_due) begin
      pixel_r <= sum_pass_r.foreground ? pixel_filtered : i_fill_value;
      pixel_foreground_r <= sum_pass_r.foreground;
    end
  end

  assign o_pixel_valid = pixel_valid_r;
  assign o_pixel = pixel_r;
  assign o_pixel_foreground = pixel_foreground_r;
  assign o_pixel_last = pixel_last_r;

  // Emit the odd byte of each row, zero for background
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      odd_valid_r <= 1'b0;
    end else begin
      odd_valid_r <= odd_due;
    end
  end

  always_ff @(posedge i_clk) begin
    if (odd_due) begin
      odd_pixel_r <= sum_pass_r.foreground ? odd_filtered : '0;
    end
  end

  assign o_odd_valid = odd_valid_r;
  assign o_odd_pixel = odd_pixel_r;

  always_comb begin
    stages_busy = product_pass_r.valid || sum_pass_r.valid || pixel_valid_r || odd_valid_r;
    for (int stage = 1; stage <= TREE_STAGES; stage++) begin
      stages_busy |= pass_r[stage].valid;
    end
  end

  assign o_empty = !stages_busy;

`ifndef SYNTHESIS
  // Name each of the four row sums by lane and row
  localparam int SUMS = 2 * ROWS;
  localparam int SUM_INDEX_WIDTH = $clog2(SUMS);
  localparam int LANE_GAP_WIDTH = 4;

  // Only the flags and the row are checked
  // verilator lint_off UNUSEDSIGNAL
  blend_pass_t                       multiply_pass;
  // verilator lint_on UNUSEDSIGNAL
  logic        [SUM_INDEX_WIDTH-1:0] multiply_sum;

  assign multiply_pass = pass_r[TREE_STAGES];
  assign multiply_sum  = {multiply_pass.odd, multiply_pass.second};

  // Track the weights and open sums of each row
  logic [SUMS-1:0] row_open_r;
  logic [WEIGHT_WIDTH+1:0] weight_total_r[SUMS];
  logic [WEIGHT_WIDTH+1:0] weight_total;

  assign weight_total = (multiply_pass.first ? '0 : weight_total_r[multiply_sum]) +
      (WEIGHT_WIDTH + 2)'(weight_r[TREE_STAGES]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      row_open_r <= '0;
    end else if (multiply_pass.valid) begin
      row_open_r[multiply_sum] <= !multiply_pass.final_term;
      weight_total_r[multiply_sum] <= weight_total;
    end
  end

  // Check each row sum opens with its first kernel and closes with its last
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   multiply_pass.valid |-> (multiply_pass.first == !row_open_r[multiply_sum]))
  else $error("ngb_gabor_blend: kernel term out of order for sum %0d", multiply_sum);

  // Check the weights of a foreground output add up to one
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   multiply_pass.valid && multiply_pass.foreground && multiply_pass.final_term |->
                   (weight_total == (WEIGHT_WIDTH + 2)'(2 ** WEIGHT_SHIFT)))
  else $error("ngb_gabor_blend: weights of one output add up to %0d", weight_total);

  // Check every block counted in exactly one kernel of the output
  logic [BLEND_BLOCKS-1:0] blocks_seen_r[SUMS];

  always_ff @(posedge i_clk) begin
    if (multiply_pass.valid) begin
      blocks_seen_r[multiply_sum] <= (multiply_pass.first ? '0 : blocks_seen_r[multiply_sum]) |
          multiply_pass.blocks;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   multiply_pass.valid && multiply_pass.foreground && !multiply_pass.first |->
                   ((blocks_seen_r[multiply_sum] & multiply_pass.blocks) == '0))
  else $error("ngb_gabor_blend: a block weighted twice in one output");

  // Check foreground results are known
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   product_enable |-> !$isunknown(
      {i_acc, weight_r[TREE_STAGES]}
  ))
  else $error("ngb_gabor_blend: unknown tree result or weight on a foreground pass");

  // Check at most one byte per cycle on each lane, each from a closed row
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   sum_pass_r.valid && sum_pass_r.final_term |->
                   !(product_pass_r.valid && product_pass_r.final_term &&
                     (product_pass_r.odd == sum_pass_r.odd) &&
                     (product_pass_r.second == sum_pass_r.second)))
  else $error("ngb_gabor_blend: one row closed in two cycles in a row");

  // Check odd and negated passes only on foreground steps of a quad job
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   i_pass.valid && i_pass.odd |-> i_quad && i_pass.foreground)
  else $error("ngb_gabor_blend: odd pass outside a quad foreground step");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   i_pass.valid && i_pass.negate |-> i_pass.odd)
  else $error("ngb_gabor_blend: negated even pass");

  // Check no odd byte with QUAD clear
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_quad |-> !o_odd_valid)
  else $error("ngb_gabor_blend: odd byte with QUAD clear");

  // Check the odd sums open in the step that opened the even ones. A quad
  // foreground step opens both sums of each row, the even one first.
  logic [ROWS-1:0] even_opened_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      even_opened_r <= '0;
    end else if (multiply_pass.valid && multiply_pass.foreground && multiply_pass.first) begin
      even_opened_r[multiply_pass.second] <= !multiply_pass.odd && i_quad;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   multiply_pass.valid && multiply_pass.foreground && multiply_pass.first |->
                   (multiply_pass.odd == even_opened_r[multiply_pass.second]))
  else
    $error(
        "ngb_gabor_blend: odd sum of row %0d not opened with its even sum", multiply_pass.second
    );

  // Check each lane gives its bytes in row order, row r before row r + 1
  logic even_row_r;
  logic odd_row_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      even_row_r <= 1'b0;
      odd_row_r  <= 1'b0;
    end else begin
      if (even_due) begin
        even_row_r <= !sum_pass_r.second;
      end
      if (odd_due) begin
        odd_row_r <= !sum_pass_r.second;
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   even_due |-> (sum_pass_r.second == even_row_r))
  else $error("ngb_gabor_blend: even byte of row %0d out of order", sum_pass_r.second);

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   odd_due |-> (sum_pass_r.second == odd_row_r))
  else $error("ngb_gabor_blend: odd byte of row %0d out of order", sum_pass_r.second);

  // Check the odd lane trails the even lane by at most the two bytes of one step
  logic signed [LANE_GAP_WIDTH-1:0] lane_gap_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      lane_gap_r <= '0;
    end else if (i_quad) begin
      lane_gap_r <= lane_gap_r + LANE_GAP_WIDTH'(even_due) - LANE_GAP_WIDTH'(odd_due);
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   i_quad |-> (lane_gap_r >= 0) && (lane_gap_r <= LANE_GAP_WIDTH'(BYTES_PER_STEP)))
  else $error("ngb_gabor_blend: even lane %0d bytes ahead of the odd lane", lane_gap_r);
`endif

endmodule
