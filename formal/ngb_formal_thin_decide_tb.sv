// Thinning decision harness simulation

// Drives the decision harness with random rows. Each row takes a random
// ridge density, so that thin lines, blobs and empty rows all occur, and the
// subiteration changes at random.
module ngb_formal_thin_decide_tb;
  import ngb_pkg::*;
  import ngb_formal_random_pkg::*;

  localparam int SEED = 7;
  localparam int CYCLES = 20000;
  localparam int ROW_BITS = THIN_WORD_WIDTH + 2;
  localparam int DENSITY_STEPS = 8;

  logic                       clk;
  logic                       rst_n;
  logic                       subiteration;
  logic [       ROW_BITS-1:0] above;
  logic [       ROW_BITS-1:0] center;
  logic [       ROW_BITS-1:0] below;
  logic [THIN_WORD_WIDTH-1:0] remove;
  logic [THIN_WORD_WIDTH-1:0] reference;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ngb_formal_thin_decide u_harness (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_subiteration(subiteration),
      .i_above       (above),
      .i_center      (center),
      .i_below       (below),
      .o_remove      (remove),
      .o_reference   (reference)
  );

  // Draw a row whose bits are ridge with a random density
  function automatic logic [ROW_BITS-1:0] random_row();
    logic [ROW_BITS-1:0] row;
    int unsigned density;
    density = random_below(DENSITY_STEPS + 1);
    for (int bit_index = 0; bit_index < ROW_BITS; bit_index++) begin
      row[bit_index] = random_below(DENSITY_STEPS) < density;
    end
    return row;
  endfunction

  // Draw new rows on every edge
  always @(posedge clk) begin
    subiteration <= random_below(2) == 1;
    above        <= random_row();
    center       <= random_row();
    below        <= random_row();
  end

  initial begin
    int passed;
    int failed;
    random_seed(SEED);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    $display("thin_decide harness: %0d cycles of random rows", CYCLES);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      if (cycle % 5000 == 4999) begin
        $display("thin_decide harness: %0d cycles", cycle + 1);
      end
    end
    u_harness.u_checks.report(passed, failed);
    $display("thin_decide harness: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
