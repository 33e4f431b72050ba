// Two-flop synchronizer

module ngb_sync #(
    parameter int WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_data,
    output logic [WIDTH-1:0] o_data
);

  logic [WIDTH-1:0] stage1_r;
  logic [WIDTH-1:0] stage2_r;

  // Shift through two stages
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stage1_r <= RESET_VALUE;
      stage2_r <= RESET_VALUE;
    end else begin
      stage1_r <= i_data;
      stage2_r <= stage1_r;
    end
  end

  assign o_data = stage2_r;

`ifndef SYNTHESIS
  // Check reset
  assert property (@(posedge i_clk) !$isunknown(i_rst_n))
  else $error("ngb_sync: unknown reset");
`endif

endmodule
