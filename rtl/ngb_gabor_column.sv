// Pass 3 column pipeline
module ngb_gabor_column
  import ngb_pkg::*;
  import ngb_gabor_pkg::*;
(
    input  logic                                               i_clk,
    input  logic                                               i_rst_n,
    input  logic                                               i_flush,
    // Tile of normalized pixels from the frame buffer
    input  logic                                               i_tile_valid,
    input  logic         [FBUF_BANKS-1:0][FBUF_DATA_WIDTH-1:0] i_tile_data,
    // Half column to take
    input  column_slot_t                                       i_slot,
    // Column for the window
    output logic signed  [FBUF_BANKS-1:0][     NORM_WIDTH-1:0] o_column
);

  // Tile register
  logic        [FBUF_BANKS-1:0][FBUF_DATA_WIDTH-1:0] tile_r;

  // Stage enables and gated clocks
  logic                                              select_enable;
  logic                                              column_enable;
  logic                                              select_clk;
  logic                                              column_clk;
  logic                                              select_valid_r;

  // Stage registers
  logic signed [NORM_LANES-1:0][     NORM_WIDTH-1:0] selected;
  logic signed [NORM_LANES-1:0][     NORM_WIDTH-1:0] selected_r;
  logic                                              selected_half_r;
  logic signed [FBUF_BANKS-1:0][     NORM_WIDTH-1:0] column_r;

  // Hold the tile until the next one
  always_ff @(posedge i_clk) begin
    if (i_tile_valid) begin
      tile_r <= i_tile_data;
    end
  end

  // Open each stage for the half column entering it
  assign select_enable = i_slot.valid;
  assign column_enable = select_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_flush) begin
      select_valid_r <= 1'b0;
    end else begin
      select_valid_r <= select_enable;
    end
  end

  ngb_clock_gate u_select_gate (
      .i_clk        (i_clk),
      .i_enable     (select_enable || !i_rst_n),
      .i_test_enable(1'b0),
      .o_clk        (select_clk)
  );

  ngb_clock_gate u_column_gate (
      .i_clk        (i_clk),
      .i_enable     (column_enable || !i_rst_n),
      .i_test_enable(1'b0),
      .o_clk        (column_clk)
  );

  // Select the pixel of each lane
  always_comb begin
    for (int lane = 0; lane < NORM_LANES; lane++) begin
      selected[lane] = tile_r[NORM_LANES*i_slot.half+lane][PIXEL_WIDTH*i_slot.pixel+:PIXEL_WIDTH];
    end
  end

  always_ff @(posedge select_clk) begin
    selected_r      <= selected;
    selected_half_r <= i_slot.half;
  end

  // Write one half of the column
  always_ff @(posedge column_clk) begin
    for (int lane = 0; lane < NORM_LANES; lane++) begin
      if (selected_half_r) begin
        column_r[NORM_LANES+lane] <= selected_r[lane];
      end else begin
        column_r[lane] <= selected_r[lane];
      end
    end
  end

  assign o_column = column_r;

`ifndef SYNTHESIS
  // Check stages never frozen with a half column inside
  assert property (@(posedge i_clk) disable iff (!i_rst_n) select_valid_r |-> column_enable)
  else $error("ngb_gabor_column: column stage closed on a valid half column");

  // Check tile only taken when requested
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_slot.valid |-> !$isunknown(tile_r))
  else $error("ngb_gabor_column: taking a column from an unknown tile");
`endif

endmodule
