// Clock gate on IHP cell

module ngb_clock_gate (
    input  logic i_clk,
    input  logic i_enable,
    input  logic i_test_enable,
    output logic o_clk
);

  logic gate_enable;

  // Merge test enable
  assign gate_enable = i_enable | i_test_enable;

  sg13g2_lgcp_1 u_cell (
      .CLK (i_clk),
      .GATE(gate_enable),
      .GCLK(o_clk)
  );

endmodule
