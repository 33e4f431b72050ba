// Pass 3 multiply and add tree
module ngb_gabor_tree
  import ngb_pkg::*;
  import ngb_gabor_pkg::*;
#(
    // Symmetric pairs built, from pair 0, for a reduced layout trial
    parameter int PAIRS = FULL_PAIRS
) (
    input  logic                                                                  i_clk,
    input  logic                                                                  i_rst_n,
    input  logic                                                                  i_flush,
    input  logic                                                                  i_quad,
    input  logic        [OUTPUT_SHIFT_WIDTH-1:0]                                  i_output_shift,
    input  logic        [       PIXEL_WIDTH-1:0]                                  i_output_offset,
    input  logic        [       PIXEL_WIDTH-1:0]                                  i_fill_value,
    input  logic        [OUTPUT_SHIFT_WIDTH-1:0]                                  i_odd_shift,
    // Output entering the tree
    input  logic                                                                  i_valid,
    input  logic                                                                  i_foreground,
    // Row select, one copy per group of terms, and a reduced tree leaves
    // the copies of the missing pairs unused
    // verilator lint_off UNUSEDSIGNAL
    input  logic        [     SELECT_COPIES-1:0]                                  i_second,
    // Add or subtract select of the pairs, one copy per group of terms
    input  logic        [     SELECT_COPIES-1:0]                                  i_odd,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                                                  i_last,
    input  logic signed [       WINDOW_ROWS-1:0][WINDOW_COLS-1:0][NORM_WIDTH-1:0] i_window,
    // A reduced tree leaves the coefficients of the missing pairs unused
    // verilator lint_off UNUSEDSIGNAL
    input  logic signed [        COEF_COUNT-1:0][ COEF_WIDTH-1:0]                 i_coefficients,
    // verilator lint_on UNUSEDSIGNAL
    // Output bytes
    output logic                                                                  o_pixel_valid,
    output logic        [       PIXEL_WIDTH-1:0]                                  o_pixel,
    output logic                                                                  o_pixel_last,
    output logic                                                                  o_odd_valid,
    output logic        [       PIXEL_WIDTH-1:0]                                  o_odd_pixel,
    output logic signed [         ACC_WIDTH-1:0]                                  o_acc,
    output logic                                                                  o_enable,
    output logic                                                                  o_empty
);

  localparam int CENTER = COEF_COUNT - 1;
  localparam int MIRROR_SUM = 2 * CENTER;
  localparam int TERMS = PAIRS + 1;
  localparam int SUMS_1 = (TERMS + 1) / 2;
  localparam int SUMS_2A = (SUMS_1 + 1) / 2;
  localparam int SUMS_2 = (SUMS_2A + 1) / 2;
  localparam int SUMS_3A = (SUMS_2 + 1) / 2;
  localparam int SUMS_3 = (SUMS_3A + 1) / 2;
  localparam int SUMS_4A = (SUMS_3 + 1) / 2;
  localparam int WIDTH_1 = PRODUCT_WIDTH + 1;
  localparam int WIDTH_2 = WIDTH_1 + 2;
  localparam int WIDTH_3 = WIDTH_2 + 2;
  localparam int WIDTH_4 = WIDTH_3 + 2;

  // Stage enables, gated clocks and travelling bits
  logic        [TREE_STAGES-1:0]                    stage_enable;
  logic        [TREE_STAGES-1:0]                    stage_clk;
  logic        [TREE_STAGES-1:0]                    stage_valid_r;
  logic        [TREE_STAGES-1:0]                    stage_foreground_r;
  logic        [TREE_STAGES-1:0]                    stage_odd_r;
  logic        [TREE_STAGES-1:0]                    stage_last_r;

  // Stage registers
  logic signed [      TERMS-1:0][   PAIR_WIDTH-1:0] pair;
  logic signed [      TERMS-1:0][   PAIR_WIDTH-1:0] pair_r;
  logic signed [      TERMS-1:0][PRODUCT_WIDTH-1:0] product;
  logic signed [     SUMS_1-1:0][      WIDTH_1-1:0] sum_1;
  logic signed [     SUMS_1-1:0][      WIDTH_1-1:0] sum_1_r;
  logic signed [    SUMS_2A-1:0][        WIDTH_1:0] sum_2a;
  logic signed [     SUMS_2-1:0][      WIDTH_2-1:0] sum_2;
  logic signed [     SUMS_2-1:0][      WIDTH_2-1:0] sum_2_r;
  logic signed [    SUMS_3A-1:0][        WIDTH_2:0] sum_3a;
  logic signed [     SUMS_3-1:0][      WIDTH_3-1:0] sum_3;
  logic signed [     SUMS_3-1:0][      WIDTH_3-1:0] sum_3_r;
  logic signed [    SUMS_4A-1:0][        WIDTH_3:0] sum_4a;
  logic signed [            0:0][      WIDTH_4-1:0] sum_4;
  logic signed [  ACC_WIDTH-1:0]                    acc_r;

  // Output stage
  logic                                             pixel_valid_r;
  logic        [PIXEL_WIDTH-1:0]                    pixel_r;
  logic                                             pixel_last_r;
  logic        [PIXEL_WIDTH-1:0]                    pixel_filtered;
  logic                                             even_out;
  logic                                             odd_out;
  logic                                             odd_valid_r;
  logic        [PIXEL_WIDTH-1:0]                    odd_pixel_r;
  logic        [PIXEL_WIDTH-1:0]                    odd_filtered;

  // Open each stage for the foreground output entering it
  assign stage_enable[0] = i_valid && i_foreground;
  for (genvar stage = 1; stage < TREE_STAGES; stage++) begin : g_enable
    assign stage_enable[stage] = stage_valid_r[stage-1] && stage_foreground_r[stage-1];
  end
  assign o_enable = |stage_enable;

  for (genvar stage = 0; stage < TREE_STAGES; stage++) begin : g_gate
    ngb_clock_gate u_stage_gate (
        .i_clk        (i_clk),
        .i_enable     (stage_enable[stage] || !i_rst_n),
        .i_test_enable(1'b0),
        .o_clk        (stage_clk[stage])
    );
  end

  // Move the output bits every cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      stage_valid_r      <= '0;
      stage_foreground_r <= '0;
      stage_odd_r        <= '0;
      stage_last_r       <= '0;
    end else begin
      stage_valid_r      <= {stage_valid_r[TREE_STAGES-2:0], i_valid};
      stage_foreground_r <= {stage_foreground_r[TREE_STAGES-2:0], i_foreground};
      stage_odd_r        <= {stage_odd_r[TREE_STAGES-2:0], i_odd[0]};
      stage_last_r       <= {stage_last_r[TREE_STAGES-2:0], i_last};
    end
  end

  // Check the pair count, since the tree has seven adder levels
  if (PAIRS < 1 || PAIRS > FULL_PAIRS) begin : g_pairs_check
    $fatal(1, "ngb_gabor_tree: PAIRS must be 1 to %0d", FULL_PAIRS);
  end

  // Pre-add symmetric pairs, or pre-subtract them for an odd kernel, rows 0 to
  // 14 or 1 to 15
  for (genvar index = 0; index < PAIRS; index++) begin : g_pair
    localparam int ROW = index / KERNEL_TAPS;
    localparam int COL = index % KERNEL_TAPS;
    localparam int MIRROR_ROW = (MIRROR_SUM - index) / KERNEL_TAPS;
    localparam int MIRROR_COL = (MIRROR_SUM - index) % KERNEL_TAPS;
    localparam int COPY = index / SELECT_GROUP_TERMS;
    logic signed [NORM_WIDTH-1:0] tap;
    logic signed [NORM_WIDTH-1:0] mirror;
    assign tap = i_second[COPY] ? i_window[ROW+1][COL] : i_window[ROW][COL];
    assign mirror = i_second[COPY] ? i_window[MIRROR_ROW+1][MIRROR_COL] :
        i_window[MIRROR_ROW][MIRROR_COL];
    assign pair[index] = i_odd[COPY] ? PAIR_WIDTH'(tap) - PAIR_WIDTH'(mirror) :
        PAIR_WIDTH'(tap) + PAIR_WIDTH'(mirror);
  end

  // Take the centre term, zero for an odd kernel
  assign pair[PAIRS] = i_odd[PAIRS/SELECT_GROUP_TERMS] ? '0 : PAIR_WIDTH'($signed(
      i_second[PAIRS/SELECT_GROUP_TERMS] ?
          i_window[KERNEL_RADIUS+1][KERNEL_RADIUS] : i_window[KERNEL_RADIUS][KERNEL_RADIUS]
  ));

  always_ff @(posedge stage_clk[0]) begin
    pair_r <= pair;
  end

  // Multiply with the active coefficients and add one level
  for (genvar index = 0; index < PAIRS; index++) begin : g_product
    assign product[index] = PRODUCT_WIDTH'($signed(
        pair_r[index]
    )) * PRODUCT_WIDTH'($signed(
        i_coefficients[index]
    ));
  end

  assign product[PAIRS] = PRODUCT_WIDTH'($signed(
      pair_r[PAIRS]
  )) * PRODUCT_WIDTH'($signed(
      i_coefficients[CENTER]
  ));

  ngb_gabor_add_level #(
      .COUNT(TERMS),
      .WIDTH(PRODUCT_WIDTH)
  ) u_level_1 (
      .i_terms(product),
      .o_sums (sum_1)
  );

  always_ff @(posedge stage_clk[1]) begin
    sum_1_r <= sum_1;
  end

  // Add two levels per stage
  ngb_gabor_add_level #(
      .COUNT(SUMS_1),
      .WIDTH(WIDTH_1)
  ) u_level_2a (
      .i_terms(sum_1_r),
      .o_sums (sum_2a)
  );

  ngb_gabor_add_level #(
      .COUNT(SUMS_2A),
      .WIDTH(WIDTH_1 + 1)
  ) u_level_2b (
      .i_terms(sum_2a),
      .o_sums (sum_2)
  );

  always_ff @(posedge stage_clk[2]) begin
    sum_2_r <= sum_2;
  end

  ngb_gabor_add_level #(
      .COUNT(SUMS_2),
      .WIDTH(WIDTH_2)
  ) u_level_3a (
      .i_terms(sum_2_r),
      .o_sums (sum_3a)
  );

  ngb_gabor_add_level #(
      .COUNT(SUMS_3A),
      .WIDTH(WIDTH_2 + 1)
  ) u_level_3b (
      .i_terms(sum_3a),
      .o_sums (sum_3)
  );

  always_ff @(posedge stage_clk[3]) begin
    sum_3_r <= sum_3;
  end

  ngb_gabor_add_level #(
      .COUNT(SUMS_3),
      .WIDTH(WIDTH_3)
  ) u_level_4a (
      .i_terms(sum_3_r),
      .o_sums (sum_4a)
  );

  ngb_gabor_add_level #(
      .COUNT(SUMS_4A),
      .WIDTH(WIDTH_3 + 1)
  ) u_level_4b (
      .i_terms(sum_4a),
      .o_sums (sum_4)
  );

  // The sum of at most 113 products fits the accumulator
  always_ff @(posedge stage_clk[4]) begin
    acc_r <= $signed(sum_4[0]);
  end

  // Round, shift, add offset and saturate
  assign pixel_filtered = output_byte(
      OUTPUT_ROUND_WIDTH'(acc_r), OUTPUT_AMOUNT_WIDTH'(i_output_shift), i_output_offset
  );

  assign odd_filtered = odd_byte(OUTPUT_ROUND_WIDTH'(acc_r), OUTPUT_AMOUNT_WIDTH'(i_odd_shift));

  // Send even passes to the even lane and odd passes to the odd lane. A
  // background pass of a quad job gives both lanes a byte.
  assign even_out = stage_valid_r[TREE_STAGES-1] && !stage_odd_r[TREE_STAGES-1];
  assign odd_out = stage_valid_r[TREE_STAGES-1] &&
      (stage_odd_r[TREE_STAGES-1] || (i_quad && !stage_foreground_r[TREE_STAGES-1]));

  // Take the fill value for background outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      pixel_valid_r <= 1'b0;
      pixel_last_r  <= 1'b0;
    end else begin
      pixel_valid_r <= even_out;
      pixel_last_r  <= even_out && stage_last_r[TREE_STAGES-1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (even_out) begin
      pixel_r <= stage_foreground_r[TREE_STAGES-1] ? pixel_filtered : i_fill_value;
    end
  end

  // Take zero for background odd outputs
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      odd_valid_r <= 1'b0;
    end else begin
      odd_valid_r <= odd_out;
    end
  end

  always_ff @(posedge i_clk) begin
    if (odd_out) begin
      odd_pixel_r <= stage_foreground_r[TREE_STAGES-1] ? odd_filtered : '0;
    end
  end

  assign o_pixel_valid = pixel_valid_r;
  assign o_pixel = pixel_r;
  assign o_pixel_last = pixel_last_r;
  assign o_odd_valid = odd_valid_r;
  assign o_odd_pixel = odd_pixel_r;
  assign o_acc = acc_r;
  assign o_empty = !(|stage_valid_r) && !pixel_valid_r && !odd_valid_r;

`ifndef SYNTHESIS
  // Check results in flight are never frozen
  for (genvar stage = 0; stage < TREE_STAGES - 1; stage++) begin : g_flight_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                     stage_valid_r[stage] && stage_foreground_r[stage] |-> stage_enable[stage+1])
    else $error("ngb_gabor_tree: stage %0d closed on a foreground output", stage + 1);
  end

  // Check tree inputs hold while gated with a foreground output inside
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   stage_valid_r[0] && stage_foreground_r[0] && !stage_enable[0] |=>
                   $stable(
      pair_r
  ))
  else $error("ngb_gabor_tree: pre-add stage changed while gated");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   stage_valid_r[1] && stage_foreground_r[1] && !stage_enable[1] |=>
                   $stable(
      sum_1_r
  ))
  else $error("ngb_gabor_tree: product stage changed while gated");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   stage_valid_r[2] && stage_foreground_r[2] && !stage_enable[2] |=>
                   $stable(
      sum_2_r
  ))
  else $error("ngb_gabor_tree: second adder stage changed while gated");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   stage_valid_r[3] && stage_foreground_r[3] && !stage_enable[3] |=>
                   $stable(
      sum_3_r
  ))
  else $error("ngb_gabor_tree: third adder stage changed while gated");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   stage_valid_r[4] && stage_foreground_r[4] && !stage_enable[4] |=>
                   $stable(
      acc_r
  ))
  else $error("ngb_gabor_tree: accumulator changed while gated");

  // Check all copies of the row select agree
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (&i_second) || !(|i_second))
  else $error("ngb_gabor_tree: row select copies disagree");

  // Check all copies of the add or subtract select agree
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (&i_odd) || !(|i_odd))
  else $error("ngb_gabor_tree: add or subtract select copies disagree");

  // Check no odd pass and no odd byte without quad mode
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   !i_quad |-> !(i_valid && i_odd[0]) && !odd_out && !odd_valid_r)
  else $error("ngb_gabor_tree: odd pass or odd byte with quad mode clear");

  // Check an odd pass is a foreground pass
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   i_valid && i_odd[0] |-> i_foreground)
  else $error("ngb_gabor_tree: odd pass of a background output");

  // Check foreground results are known
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_flush)
                   stage_valid_r[TREE_STAGES-1] && stage_foreground_r[TREE_STAGES-1] |->
                   !$isunknown(
      acc_r
  ))
  else $error("ngb_gabor_tree: unknown accumulator on a foreground output");
`endif

endmodule
