// Harness check counters

// Every proof harness instantiates this module in its Verilator build. The
// harness names each check, raises its trigger bit in the cycles that exercise
// the check and calls count_failure from the action block of its assertion.
// The testbench calls report at the end of the run. A check passes when it
// never failed and was exercised at least once.
module ngb_formal_checks #(
    parameter int CHECKS = 1
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic [CHECKS-1:0] i_triggered
);

  string       name    [CHECKS];
  int unsigned failures[CHECKS];
  int unsigned triggers[CHECKS];

  // Clear the counts
  initial begin
    for (int check = 0; check < CHECKS; check++) begin
      failures[check] = 0;
      triggers[check] = 0;
    end
  end

  // Count the cycles out of reset that exercise each check
  always @(posedge i_clk) begin
    if (i_rst_n) begin
      for (int check = 0; check < CHECKS; check++) begin
        triggers[check] <= triggers[check] + 32'(i_triggered[check]);
      end
    end
  end

  // Count one failure of a check
  function automatic void count_failure(input int check);
    if (check >= 0 && check < CHECKS) begin
      failures[check]++;
    end else begin
      $error("ngb_formal_checks: no check %0d", check);
    end
  endfunction

  // Print one line per check and count the checks that pass and fail
  task automatic report(output int passed, output int failed);
    passed = 0;
    failed = 0;
    for (int check = 0; check < CHECKS; check++) begin
      if (failures[check] == 0 && triggers[check] != 0) begin
        passed++;
        $display("  PASS %s (%0d cycles exercised)", name[check], triggers[check]);
      end else begin
        failed++;
        $display("  FAIL %s (%0d failures, %0d cycles exercised)", name[check], failures[check],
                 triggers[check]);
      end
    end
  endtask

endmodule
