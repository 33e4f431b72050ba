// Pass 3 pixel normalization
module ngb_gabor_norm
  import ngb_pkg::*;
  import ngb_gabor_pkg::*;
(
    input  logic                                              i_clk,
    input  logic                                              i_rst_n,
    input  logic                                              i_flush,
    // Tile from the frame buffer
    input  logic                                              i_tile_valid,
    input  logic        [FBUF_BANKS-1:0][FBUF_DATA_WIDTH-1:0] i_tile_data,
    // Half column to normalize
    input  norm_slot_t                                        i_slot,
    // Normalized column
    output logic signed [FBUF_BANKS-1:0][     NORM_WIDTH-1:0] o_column,
    output logic                                              o_enable
);

  localparam logic signed [NORM_WIDTH-1:0] NORM_MAX = {1'b0, {(NORM_WIDTH - 1) {1'b1}}};
  localparam logic signed [NORM_WIDTH-1:0] NORM_MIN = {1'b1, {(NORM_WIDTH - 1) {1'b0}}};
  localparam int ROUNDED_WIDTH = SCALED_WIDTH - NORM_SHIFT;

  // Tile register
  logic        [  FBUF_BANKS-1:0][FBUF_DATA_WIDTH-1:0] tile_r;

  // Stage enables and gated clocks
  logic                                                difference_enable;
  logic                                                product_enable;
  logic                                                column_enable;
  logic                                                difference_clk;
  logic                                                product_clk;
  logic                                                column_clk;
  logic                                                difference_valid_r;
  logic                                                product_valid_r;

  // Stage registers
  logic signed [  DIFF_WIDTH-1:0]                      difference         [NORM_LANES];
  logic        [  GAIN_WIDTH-1:0]                      gain               [NORM_LANES];
  logic signed [  NORM_WIDTH-1:0]                      normalized         [NORM_LANES];
  logic signed [  DIFF_WIDTH-1:0]                      difference_r       [NORM_LANES];
  logic        [  GAIN_WIDTH-1:0]                      gain_r             [NORM_LANES];
  logic                                                difference_half_r;
  logic signed [SCALED_WIDTH-1:0]                      product_r          [NORM_LANES];
  logic                                                product_half_r;
  logic signed [  FBUF_BANKS-1:0][     NORM_WIDTH-1:0] column_r;

  // Hold the tile until the next one
  always_ff @(posedge i_clk) begin
    if (i_tile_valid) begin
      tile_r <= i_tile_data;
    end
  end

  // Open each stage for the half column entering it
  assign difference_enable = i_slot.valid;
  assign product_enable = difference_valid_r;
  assign column_enable = product_valid_r;
  assign o_enable = difference_enable || product_enable || column_enable;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      difference_valid_r <= 1'b0;
      product_valid_r    <= 1'b0;
    end else begin
      difference_valid_r <= difference_enable;
      product_valid_r    <= product_enable;
    end
  end

  ngb_clock_gate u_difference_gate (
      .i_clk        (i_clk),
      .i_enable     (difference_enable || !i_rst_n),
      .i_test_enable(1'b0),
      .o_clk        (difference_clk)
  );

  ngb_clock_gate u_product_gate (
      .i_clk        (i_clk),
      .i_enable     (product_enable || !i_rst_n),
      .i_test_enable(1'b0),
      .o_clk        (product_clk)
  );

  ngb_clock_gate u_column_gate (
      .i_clk        (i_clk),
      .i_enable     (column_enable || !i_rst_n),
      .i_test_enable(1'b0),
      .o_clk        (column_clk)
  );

  // Subtract each lane's block mean
  always_comb begin
    for (int lane = 0; lane < NORM_LANES; lane++) begin
      logic         [PIXEL_WIDTH-1:0] pixel;
      block_scale_t                   scale;
      pixel = tile_r[NORM_LANES*i_slot.half+lane][PIXEL_WIDTH*i_slot.pixel+:PIXEL_WIDTH];
      scale = i_slot.lane_b[lane] ? i_slot.scale_b : i_slot.scale_a;
      difference[lane] = $signed({1'b0, pixel}) - $signed({1'b0, scale.mean});
      gain[lane] = scale.gain;
    end
  end

  always_ff @(posedge difference_clk) begin
    difference_r      <= difference;
    gain_r            <= gain;
    difference_half_r <= i_slot.half;
  end

  // Multiply by the gain
  always_ff @(posedge product_clk) begin
    for (int lane = 0; lane < NORM_LANES; lane++) begin
      product_r[lane] <= SCALED_WIDTH'(difference_r[lane]) *
          SCALED_WIDTH'($signed({1'b0, gain_r[lane]}));
    end
    product_half_r <= difference_half_r;
  end

  // Round, shift and saturate
  always_comb begin
    for (int lane = 0; lane < NORM_LANES; lane++) begin
      logic signed [ROUNDED_WIDTH-1:0] rounded;
      rounded = ROUNDED_WIDTH'((product_r[lane] + SCALED_WIDTH'(NORM_ROUND)) >>> NORM_SHIFT);
      if (rounded > ROUNDED_WIDTH'(NORM_MAX)) begin
        normalized[lane] = NORM_MAX;
      end else if (rounded < ROUNDED_WIDTH'(NORM_MIN)) begin
        normalized[lane] = NORM_MIN;
      end else begin
        normalized[lane] = NORM_WIDTH'(rounded);
      end
    end
  end

  // Write one half of the column
  always_ff @(posedge column_clk) begin
    for (int lane = 0; lane < NORM_LANES; lane++) begin
      if (product_half_r) begin
        column_r[NORM_LANES+lane] <= normalized[lane];
      end else begin
        column_r[lane] <= normalized[lane];
      end
    end
  end

  assign o_column = column_r;

`ifndef SYNTHESIS
  // Check stages never frozen with a half column inside
  assert property (@(posedge i_clk) disable iff (!i_rst_n) difference_valid_r |-> product_enable)
  else $error("ngb_gabor_norm: product stage closed on a valid half column");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) product_valid_r |-> column_enable)
  else $error("ngb_gabor_norm: column stage closed on a valid half column");

  // Check tile only loaded when requested
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot.valid |-> !$isunknown(tile_r))
  else $error("ngb_gabor_norm: normalizing an unknown tile");
`endif

endmodule
