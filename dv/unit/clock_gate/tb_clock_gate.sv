// Clock gate race test

module tb_clock_gate;
  import ngb_unit_pkg::*;

  // Domain 0 is the free clock, domains 1 and 2 are gated from it, domain 3 is gated from domain 1
  localparam int DOMAINS = 4;
  localparam int PARENTS[DOMAINS] = '{0, 0, 0, 1};
  localparam int COUNT_WIDTH = 16;
  localparam int PHASE_CYCLES = 2000;
  localparam int SEED = 1;

  typedef logic [COUNT_WIDTH-1:0] count_t;

  typedef enum int {
    PHASE_ALWAYS_ON,
    PHASE_ALWAYS_OFF,
    PHASE_ALTERNATE,
    PHASE_RANDOM,
    PHASE_TEST_ENABLE,
    PHASE_COUNT
  } phase_e;

  logic clk;
  logic rst_n;
  logic test_enable;
  logic [DOMAINS-1:1] enable_r;
  logic [DOMAINS-1:0] domain_clk;

  // Counters and cross captures per domain
  count_t count[DOMAINS];
  count_t capture[DOMAINS][DOMAINS];

  // Free clock
  ngb_unit_clock u_clock (
      .o_clk  (clk),
      .o_rst_n(rst_n)
  );

  assign domain_clk[0] = clk;

  for (genvar gate = 1; gate < DOMAINS; gate++) begin : g_gate
    ngb_clock_gate u_gate (
        .i_clk        (domain_clk[PARENTS[gate]]),
        .i_enable     (enable_r[gate]),
        .i_test_enable(test_enable),
        .o_clk        (domain_clk[gate])
    );
  end

  // Count edges and capture every other domain on each edge
  for (genvar domain = 0; domain < DOMAINS; domain++) begin : g_domain
    count_t count_r;
    count_t capture_r[DOMAINS];

    always_ff @(posedge domain_clk[domain]) begin
      if (!rst_n) begin
        count_r <= '0;
      end else begin
        count_r <= count_r + 1'b1;
      end
      for (int source = 0; source < DOMAINS; source++) begin
        capture_r[source] <= count[source];
      end
    end

    assign count[domain]   = count_r;
    assign capture[domain] = capture_r;
  end

  // Drive enables from the free clock
  phase_e phase;
  int unsigned cycle;

  always_ff @(posedge clk) begin
    for (int gate = 1; gate < DOMAINS; gate++) begin
      case (phase)
        PHASE_ALWAYS_ON:  enable_r[gate] <= 1'b1;
        PHASE_ALWAYS_OFF: enable_r[gate] <= 1'b0;
        PHASE_ALTERNATE:  enable_r[gate] <= 1'(cycle + gate);
        default:          enable_r[gate] <= 1'($urandom_range(1));
      endcase
    end
  end

  // Check each edge against values sampled before it
  ngb_unit_tally tally = new("clock gate");
  ngb_unit_errors mismatches = new("mismatch");
  int gated_edges;

  task automatic report_mismatch(input string what, input int domain, input int source,
                                 input count_t seen, input count_t expected);
    mismatches.add_at(
        longint'(cycle), $sformatf(
        "%s domain %0d source %0d seen %0d expected %0d", what, domain, source, seen, expected));
  endtask

  task automatic run_phase(input phase_e next_phase);
    count_t count_before[DOMAINS];
    logic ticks[DOMAINS];
    phase = next_phase;
    test_enable = (next_phase == PHASE_TEST_ENABLE);
    mismatches.clear();
    gated_edges = 0;
    for (int step = 0; step < PHASE_CYCLES; step++) begin
      // Sample in the low half before the edge
      for (int domain = 0; domain < DOMAINS; domain++) begin
        count_before[domain] = count[domain];
      end
      ticks[0] = 1'b1;
      for (int gate = 1; gate < DOMAINS; gate++) begin
        ticks[gate] = ticks[PARENTS[gate]] & (enable_r[gate] | test_enable);
      end
      @(negedge clk);
      cycle++;
      for (int domain = 0; domain < DOMAINS; domain++) begin
        if (ticks[domain]) begin
          if (domain != 0) begin
            gated_edges++;
          end
          if (count[domain] != count_before[domain] + 1'b1) begin
            report_mismatch("missing edge", domain, domain, count[domain],
                            count_before[domain] + 1'b1);
          end
          for (int source = 0; source < DOMAINS; source++) begin
            if (capture[domain][source] != count_before[source]) begin
              report_mismatch("capture", domain, source, capture[domain][source],
                              count_before[source]);
            end
          end
        end else if (count[domain] != count_before[domain]) begin
          report_mismatch("extra edge", domain, domain, count[domain], count_before[domain]);
        end
      end
    end
    tally.judge(next_phase.name(), mismatches.count == 0, $sformatf(
                "%0d cycles, %0d gated edges", PHASE_CYCLES, gated_edges), $sformatf(
                "%0d mismatches in %0d cycles", mismatches.count, PHASE_CYCLES));
  endtask

  initial begin
    void'($urandom(SEED));
    cycle = 0;
    phase = PHASE_ALWAYS_ON;
    test_enable = 1'b0;

    // Reset all domains with clocks running
    u_clock.reset(4);

    // Run each enable pattern
    for (int next_phase = 0; next_phase < PHASE_COUNT; next_phase++) begin
      run_phase(phase_e'(next_phase));
    end

    tally.finish();
  end

endmodule
