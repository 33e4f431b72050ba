// Unit testbench helpers
package ngb_unit_pkg;

  // Repeatable random source, seeded by the simulator seed option when given. Give each
  // process that draws its own stream, since processes woken by the same edge run in no set
  // order and would otherwise take each other's numbers.
  class ngb_unit_random;
    localparam int unsigned STREAM_STEP = 32'h9E37_79B9;

    int unsigned state;

    function new(input int unsigned default_seed, input int unsigned stream = 0);
      if (!$value$plusargs("verilator+seed+%d", state) || state == 0) begin
        state = default_seed;
      end
      if (stream == 0) begin
        $display("Seed %0d", state);
      end else begin
        state ^= stream * STREAM_STEP;
        if (state == 0) begin
          state = STREAM_STEP;
        end
      end
    endfunction

    // Draw from low to high with a xorshift step
    function int unsigned range(input int unsigned high, input int unsigned low);
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return low + state % (high - low + 1);
    endfunction
  endclass

  // Choose the canonical kernel and transform of an orientation bin by the specification's
  // table. Keep it apart from the design's package, because it is the reference for it.
  function automatic void bin_kernel(input int bin, output int canonical, output int transform);
    if (bin <= 4) begin
      canonical = bin;
      transform = 0;
    end else if (bin <= 8) begin
      canonical = 8 - bin;
      transform = 1;
    end else if (bin <= 12) begin
      canonical = bin - 8;
      transform = 2;
    end else begin
      canonical = 16 - bin;
      transform = 3;
    end
  endfunction

  // Count the errors of one case and print the first few
  class ngb_unit_errors;
    string label;
    int unsigned limit;
    int unsigned count;

    function new(input string error_label = "error", input int unsigned print_limit = 10);
      label = error_label;
      limit = print_limit;
      count = 0;
    endfunction

    // Count an error with its cycle
    function void add_at(input longint cycle, input string message);
      count++;
      if (count <= limit) begin
        $display("  %s at cycle %0d: %s", label, cycle, message);
      end
    endfunction

    // Count an error whose message says where it happened
    function void add(input string message);
      count++;
      if (count <= limit) begin
        $display("  %s", message);
      end
    endfunction

    function void clear();
      count = 0;
    endfunction
  endclass

  // Count passed and failed cases and end the test with the count line
  class ngb_unit_tally;
    string unit_name;
    int passed;
    int failed;

    function new(input string name);
      unit_name = name;
      passed = 0;
      failed = 0;
    endfunction

    // Pass a case with its detail, or fail it with the failure detail
    function void judge(input string name, input bit ok, input string detail = "",
                        input string failure = "");
      if (ok) begin
        passed++;
        $display("PASS %s%s", name, detail == "" ? "" : {": ", detail});
      end else begin
        failed++;
        $display("FAIL %s%s", name, failure == "" ? "" : {": ", failure});
      end
    endfunction

    // Print the count line and stop, failing when any case failed
    task automatic finish();
      $display("%0d passed, %0d failed", passed, failed);
      if (failed != 0) begin
        $fatal(1, "%s test failed", unit_name);
      end
      $finish;
    endtask

    // Stop a test that hangs, counting it as one more failure
    task automatic abandon(input string reason);
      $display("watchdog: %s", reason);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "%s test hung", unit_name);
    endtask
  endclass

endpackage
