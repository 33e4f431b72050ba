// Synchronizer test

module tb_sync;
  import ngb_unit_pkg::*;

  localparam int WIDTH = 3;
  localparam logic [WIDTH-1:0] RESET_VALUE = 3'b101;
  localparam int CYCLES = 2000;

  logic clk;
  logic rst_n;
  logic [WIDTH-1:0] data;
  logic [WIDTH-1:0] synced;
  logic [WIDTH-1:0] history[2];
  ngb_unit_tally tally = new("synchronizer");
  ngb_unit_errors mismatches = new("mismatch", 5);

  ngb_sync #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_sync (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_data (data),
      .o_data (synced)
  );

  // Free clock, reset from the start
  ngb_unit_clock u_clock (
      .o_clk  (clk),
      .o_rst_n(rst_n)
  );

  task automatic check(input string what, input logic [WIDTH-1:0] expected);
    if (synced !== expected) begin
      mismatches.add($sformatf("mismatch %s: seen %b expected %b", what, synced, expected));
    end
  endtask

  task automatic finish_step(input string name);
    tally.judge(name, mismatches.count == 0, "", $sformatf("%0d mismatches", mismatches.count));
    mismatches.clear();
  endtask

  initial begin
    data = '0;

    // Reset from random state
    repeat (2) @(negedge clk);
    check("reset", RESET_VALUE);
    data = ~RESET_VALUE;
    repeat (2) @(negedge clk);
    check("input ignored in reset", RESET_VALUE);
    finish_step("reset value");

    // Follow random data two cycles late
    u_clock.release_reset();
    history[0] = RESET_VALUE;
    history[1] = RESET_VALUE;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      history[1] = history[0];
      history[0] = data;
      @(negedge clk);
      check("latency", history[1]);
      data = WIDTH'($urandom());
    end
    finish_step("two-cycle latency");

    // Reset in mid-traffic
    u_clock.assert_reset();
    @(negedge clk);
    check("reset in traffic", RESET_VALUE);
    @(negedge clk);
    check("reset held", RESET_VALUE);
    finish_step("reset in traffic");

    tally.finish();
  end

endmodule
