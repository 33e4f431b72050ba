// Kernel bank proof harness

// Every input of the kernel bank is a free input of this harness. The proof
// reads it with FORMAL defined, which also enables the one-expression
// assertions inside the kernel bank. Verilator reads it without FORMAL and
// runs the same properties as concurrent assertions.
module ngb_formal_kbank
  import ngb_pkg::*;
(
    input logic                          i_clk,
    input logic                          i_rst_n,
    input logic                          i_start,
    input logic                          i_load_valid,
    input logic [  KSRAM_ADDR_WIDTH-1:0] i_load_address,
    input logic [  KSRAM_DATA_WIDTH-1:0] i_load_data,
    input logic                          i_window_valid,
    input logic                          i_window_write,
    input logic [ WINDOW_WORD_WIDTH-1:0] i_window_address,
    input logic [    APB_DATA_WIDTH-1:0] i_window_write_data,
    input logic [                   3:0] i_window_write_strobe,
    input logic                          i_next_valid,
    input logic [KERNEL_INDEX_WIDTH-1:0] i_next_kernel,
    input logic [   TRANSFORM_WIDTH-1:0] i_next_transform,
    input logic                          i_advance
);

  localparam int COEFFICIENT_BITS = COEF_COUNT * COEF_WIDTH;

  logic                                             window_done;
  logic        [APB_DATA_WIDTH-1:0]                 window_read_data;
  logic                                             next_ready;
  logic                                             next_loaded;
  logic signed [    COEF_COUNT-1:0][COEF_WIDTH-1:0] coefficients;

  ngb_kbank u_kbank (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_start              (i_start),
      .i_load_valid         (i_load_valid),
      .i_load_address       (i_load_address),
      .i_load_data          (i_load_data),
      .i_window_valid       (i_window_valid),
      .i_window_write       (i_window_write),
      .i_window_address     (i_window_address),
      .i_window_write_data  (i_window_write_data),
      .i_window_write_strobe(i_window_write_strobe),
      .o_window_done        (window_done),
      .o_window_read_data   (window_read_data),
      .i_next_valid         (i_next_valid),
      .i_next_kernel        (i_next_kernel),
      .i_next_transform     (i_next_transform),
      .o_next_ready         (next_ready),
      .o_next_loaded        (next_loaded),
      .i_advance            (i_advance),
      .o_coefficients       (coefficients)
  );

  // Remember the previous cycle
  logic                        previous_running_r;
  logic                        previous_advance_r;
  logic [COEFFICIENT_BITS-1:0] previous_coefficients_r;
  logic                        coefficients_changed;
  logic                        loader_reading;

  always_ff @(posedge i_clk) begin
    previous_running_r      <= i_rst_n;
    previous_advance_r      <= i_advance;
    previous_coefficients_r <= coefficients;
  end

  // The active file may change only at the edge that ends an advance cycle
  assign coefficients_changed = previous_running_r && !previous_advance_r &&
      (COEFFICIENT_BITS'(coefficients) != previous_coefficients_r);
  assign loader_reading = !next_ready && !next_loaded;

  // Outputs the properties do not read
  logic unused_outputs;
  assign unused_outputs = ^{window_done, window_read_data};

`ifdef FORMAL
  // Start in reset
  ngb_formal_reset u_reset (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  // Prove the active coefficients hold between advances
  assert property (@(posedge i_clk) !i_rst_n || !coefficients_changed);

  // Strengthen the induction, the word counters stay in step while loading
  assert property (@(posedge i_clk) !i_rst_n || !u_kbank.word_valid_r ||
                   (u_kbank.word_index_r + 1'b1 == u_kbank.read_word_r));
  assert property (@(posedge i_clk) !i_rst_n || !loader_reading ||
                   (u_kbank.read_word_r <= KERNEL_WORDS));
`else
  // The one-expression form serves the proof only
  logic unused_proof_signals;
  assign unused_proof_signals = coefficients_changed;

  // Count property failures and the cycles that exercise each property
  localparam int CHECKS = 4;
  logic [CHECKS-1:0] check_triggered;

  ngb_formal_checks #(
      .CHECKS(CHECKS)
  ) u_checks (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_triggered(check_triggered)
  );

  initial begin
    u_checks.name[0] = "coefficients stable without advance";
    u_checks.name[1] = "active file never written";
    u_checks.name[2] = "load targets the shadow file";
    u_checks.name[3] = "coefficient word only while loading";
  end

  // Mark the cycles in which each antecedent holds
  assign check_triggered[0] = !i_advance;
  assign check_triggered[1] = u_kbank.word_valid_r;
  assign check_triggered[2] = loader_reading;
  assign check_triggered[3] = u_kbank.word_valid_r;

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_advance |=> $stable(coefficients))
  else begin
    u_checks.count_failure(0);
    $display("ngb_formal_kbank: active coefficients changed without advance");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   u_kbank.word_valid_r |-> (u_kbank.load_target_r != u_kbank.active_r))
  else begin
    u_checks.count_failure(1);
    $display("ngb_formal_kbank: loader wrote the active file");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   loader_reading |-> (u_kbank.load_target_r != u_kbank.active_r))
  else begin
    u_checks.count_failure(2);
    $display("ngb_formal_kbank: load targets the active file");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_kbank.word_valid_r |-> loader_reading)
  else begin
    u_checks.count_failure(3);
    $display("ngb_formal_kbank: coefficient word outside a load");
  end
`endif

endmodule
