// Pass 3 window of normalized pixels
module ngb_gabor_window
  import ngb_pkg::*;
  import ngb_gabor_pkg::*;
(
    input  logic                                                           i_clk,
    input  logic                                                           i_rst_n,
    input  logic                                                           i_shift,
    input  logic signed [ FBUF_BANKS-1:0][ NORM_WIDTH-1:0]                 i_column,
    output logic signed [WINDOW_ROWS-1:0][WINDOW_COLS-1:0][NORM_WIDTH-1:0] o_window
);

  logic                                                           window_clk;
  logic signed [WINDOW_ROWS-1:0][WINDOW_COLS-1:0][NORM_WIDTH-1:0] window_r;

  // Open the window only for a shift
  ngb_clock_gate u_window_gate (
      .i_clk        (i_clk),
      .i_enable     (i_shift || !i_rst_n),
      .i_test_enable(1'b0),
      .o_clk        (window_clk)
  );

  // Shift toward column 0, new column at the right
  always_ff @(posedge window_clk) begin
    for (int row = 0; row < WINDOW_ROWS; row++) begin
      for (int col = 0; col < WINDOW_COLS - 1; col++) begin
        window_r[row][col] <= window_r[row][col+1];
      end
      window_r[row][WINDOW_COLS-1] <= i_column[row];
    end
  end

  assign o_window = window_r;

endmodule
