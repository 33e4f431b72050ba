// Clock gate model

module ngb_clock_gate (
    input  logic i_clk,
    input  logic i_enable,
    input  logic i_test_enable,
    output logic o_clk
);

  logic enable_latched;

  // Hold enable while clock is high
  always_latch begin
    if (!i_clk) begin
      enable_latched = i_enable | i_test_enable;
    end
  end

  assign o_clk = i_clk & enable_latched;

`ifndef SYNTHESIS
  // Check enable at clock edge
  assert property (@(posedge i_clk) !$isunknown(enable_latched))
  else $error("ngb_clock_gate: unknown enable");
`endif

endmodule
