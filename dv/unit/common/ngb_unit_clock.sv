// Unit testbench clock and reset

module ngb_unit_clock #(
    parameter int HALF_PERIOD = 5
) (
    output logic o_clk,
    output logic o_rst_n
);

  // Start with the clock low and reset applied
  initial begin
    o_clk   = 1'b0;
    o_rst_n = 1'b0;
  end

  always #HALF_PERIOD o_clk = ~o_clk;

  // Hold reset over a number of rising edges and release it at the next falling edge
  task automatic reset(input int cycles);
    o_rst_n = 1'b0;
    repeat (cycles) @(posedge o_clk);
    @(negedge o_clk);
    o_rst_n = 1'b1;
  endtask

  // Change reset after this edge's sampling, so either edge is safe
  task automatic assert_reset();
    o_rst_n <= 1'b0;
  endtask

  task automatic release_reset();
    o_rst_n <= 1'b1;
  endtask

endmodule
