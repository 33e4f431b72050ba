// Proof start in reset

// Every proof harness instantiates this module under FORMAL. It assumes reset
// in the first cycle, so each proof starts from the reset state, and leaves
// reset free in every later cycle.
module ngb_formal_reset (
    input logic i_clk,
    input logic i_rst_n
);

  // Mark the first cycle. The proof reads the initial value, no reset clears it.
  logic first_cycle_r = 1'b1;

  always_ff @(posedge i_clk) first_cycle_r <= 1'b0;

  // Start in reset
  always_comb begin
    if (first_cycle_r) begin
      assume (!i_rst_n);
    end
  end

endmodule
