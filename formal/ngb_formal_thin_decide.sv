// Thinning decision proof harness

// The harness leaves the subiteration and the three rows of 66 pixels free
// and decides each of the 64 pixels a second time from the rule as the
// specification writes it. B counts the ridge neighbours and A counts the
// 0-to-1 steps around the ring of neighbours, each by a loop over the ring.
// The proof reads this file with FORMAL defined and shows that both decisions
// agree for every pixel and every input. Verilator reads it without FORMAL
// and runs the same property as a concurrent assertion.
module ngb_formal_thin_decide
  import ngb_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_subiteration,
    input  logic [THIN_WORD_WIDTH+1:0] i_above,
    input  logic [THIN_WORD_WIDTH+1:0] i_center,
    input  logic [THIN_WORD_WIDTH+1:0] i_below,
    // Seen by the Verilator testbench
    output logic [THIN_WORD_WIDTH-1:0] o_remove,
    output logic [THIN_WORD_WIDTH-1:0] o_reference
);

  localparam int PIXELS = THIN_WORD_WIDTH;

  // Neighbour ring P2 to P9: north, north-east, east, south-east, south, south-west, west, north-west
  localparam int NORTH = 2;
  localparam int NORTH_EAST = 3;
  localparam int EAST = 4;
  localparam int SOUTH_EAST = 5;
  localparam int SOUTH = 6;
  localparam int SOUTH_WEST = 7;
  localparam int WEST = 8;
  localparam int NORTH_WEST = 9;

  ngb_thin_decide u_decide (
      .i_subiteration(i_subiteration),
      .i_above       (i_above),
      .i_center      (i_center),
      .i_below       (i_below),
      .o_remove      (o_remove)
  );

  // Decide one pixel by the specification's rule
  function automatic logic rule_removes(input logic subiteration, input logic ridge,
                                        input logic [NORTH_WEST:NORTH] ring);
    int   ridge_neighbours;
    int   rising_steps;
    int   next;
    logic products_clear;

    ridge_neighbours = 0;
    rising_steps = 0;
    for (int p = NORTH; p <= NORTH_WEST; p++) begin
      next = (p == NORTH_WEST) ? NORTH : p + 1;
      ridge_neighbours += int'(ring[p]);
      if (!ring[p] && ring[next]) begin
        rising_steps++;
      end
    end

    if (!subiteration) begin
      products_clear = !(ring[NORTH] && ring[EAST] && ring[SOUTH]) &&
          !(ring[EAST] && ring[SOUTH] && ring[WEST]);
    end else begin
      products_clear = !(ring[NORTH] && ring[EAST] && ring[WEST]) &&
          !(ring[NORTH] && ring[SOUTH] && ring[WEST]);
    end

    return ridge && (ridge_neighbours >= 2) && (ridge_neighbours <= 6) &&
        (rising_steps == 1) && products_clear;
  endfunction

  // Gather each pixel's ring, pixel k sits at bit k + 1 of each row
  logic [PIXELS-1:0][NORTH_WEST:NORTH] ring;

  for (genvar k = 0; k < PIXELS; k++) begin : g_pixel
    assign ring[k][NORTH] = i_above[k+1];
    assign ring[k][NORTH_EAST] = i_above[k+2];
    assign ring[k][EAST] = i_center[k+2];
    assign ring[k][SOUTH_EAST] = i_below[k+2];
    assign ring[k][SOUTH] = i_below[k+1];
    assign ring[k][SOUTH_WEST] = i_below[k];
    assign ring[k][WEST] = i_center[k];
    assign ring[k][NORTH_WEST] = i_above[k];
    assign o_reference[k] = rule_removes(i_subiteration, i_center[k+1], ring[k]);
  end

`ifdef FORMAL
  // Prove every pixel's decision equals the rule
  for (genvar k = 0; k < PIXELS; k++) begin : g_prove
    always_comb begin
      assert (o_remove[k] == o_reference[k]);
    end
  end

  // Clock and reset serve the Verilator build only
  logic unused_clock;
  assign unused_clock = ^{i_clk, i_rst_n};
`else
  // Count property failures and the cycles that exercise the property
  `include "ngb_formal_checks.svh"
  `NGB_FORMAL_CHECK_COUNTER(3)

  initial begin
    u_checks.name[0] = "every pixel decided by the rule";
    u_checks.name[1] = "a removal in the first subiteration";
    u_checks.name[2] = "a removal in the second subiteration";
  end

  assign check_triggered[0] = 1'b1;
  assign check_triggered[1] = !i_subiteration && (o_reference != '0);
  assign check_triggered[2] = i_subiteration && (o_reference != '0);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_remove == o_reference)
  else begin
    u_checks.count_failure(0);
    $error("thin_decide harness: removal %h, rule %h", o_remove, o_reference);
  end
`endif

endmodule
