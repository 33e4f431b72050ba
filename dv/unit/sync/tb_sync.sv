// Synchronizer test

module tb_sync;

  localparam int WIDTH = 3;
  localparam logic [WIDTH-1:0] RESET_VALUE = 3'b101;
  localparam int CYCLES = 2000;

  logic clk;
  logic rst_n;
  logic [WIDTH-1:0] data;
  logic [WIDTH-1:0] synced;
  logic [WIDTH-1:0] history[2];
  int passed;
  int failed;
  int mismatches;

  ngb_sync #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_sync (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_data (data),
      .o_data (synced)
  );

  // Free clock
  initial clk = 1'b0;
  always #5 clk = ~clk;

  task automatic check(input string what, input logic [WIDTH-1:0] expected);
    if (synced !== expected) begin
      mismatches++;
      if (mismatches <= 5) begin
        $display("  mismatch %s: seen %b expected %b", what, synced, expected);
      end
    end
  endtask

  task automatic finish_step(input string name);
    if (mismatches == 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s: %0d mismatches", name, mismatches);
    end
    mismatches = 0;
  endtask

  initial begin
    passed = 0;
    failed = 0;
    mismatches = 0;
    data = '0;

    // Reset from random state
    rst_n = 1'b0;
    repeat (2) @(negedge clk);
    check("reset", RESET_VALUE);
    data = ~RESET_VALUE;
    repeat (2) @(negedge clk);
    check("input ignored in reset", RESET_VALUE);
    finish_step("reset value");

    // Follow random data two cycles late
    rst_n = 1'b1;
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
    rst_n = 1'b0;
    @(negedge clk);
    check("reset in traffic", RESET_VALUE);
    @(negedge clk);
    check("reset held", RESET_VALUE);
    finish_step("reset in traffic");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "synchronizer test failed");
    end
    $finish;
  end

endmodule
