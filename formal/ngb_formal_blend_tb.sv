// Blend weight stage harness simulation

// Drives the blend harness with random column steps of one to four kernels
// and background steps, random signs, random stalls between passes, random
// tree results, and a new fill value, output and odd shifts, offset and quad
// mode bit after every flush or reset. Some runs end with a flush or a reset
// in mid-step.
module ngb_formal_blend_tb;
  import ngb_pkg::*;
  import ngb_gabor_pkg::*;
  import ngb_formal_random_pkg::*;

  localparam int SEED = 11;
  localparam int RUNS = 40;
  localparam int RUN_CYCLES_MAX = 600;

  logic                                                       clk;
  logic                                                       rst_n;
  logic                                                       flush;
  logic        [                  4:0]                        output_shift;
  logic        [      PIXEL_WIDTH-1:0]                        output_offset;
  logic        [      PIXEL_WIDTH-1:0]                        fill_value;
  logic                                                       quad;
  logic        [                  4:0]                        odd_shift;
  logic        [    BLEND_KERNELS-1:0]                        step_negate;
  logic                                                       odd_valid;
  logic        [      PIXEL_WIDTH-1:0]                        odd_pixel;
  logic                                                       quad_mode;
  logic signed [        ACC_WIDTH-1:0]                        acc;
  logic                                                       step_request;
  logic                                                       step_foreground;
  logic        [BLEND_COUNT_WIDTH-1:0]                        step_kernels;
  logic        [     BLEND_BLOCKS-1:0][BLEND_INDEX_WIDTH-1:0] step_owners;
  logic        [      BLOCK_SHIFT-2:0]                        step_row_pair;
  logic        [      BLOCK_SHIFT-1:0]                        step_column;
  logic                                                       step_last;
  logic                                                       stall;
  blend_pass_t                                                idle_pass;
  logic                                                       step_active;
  logic                                                       pixel_valid;
  logic        [      PIXEL_WIDTH-1:0]                        pixel;
  logic                                                       pixel_last;
  logic                                                       empty;

  // Run state
  int unsigned                                                outputs;
  int unsigned                                                odd_outputs;
  int unsigned                                                unsaturated;
  int unsigned                                                request_percent;
  int unsigned                                                stall_percent;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ngb_formal_blend u_harness (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_flush          (flush),
      .i_output_shift   (output_shift),
      .i_output_offset  (output_offset),
      .i_fill_value     (fill_value),
      .i_quad           (quad),
      .i_odd_shift      (odd_shift),
      .i_acc            (acc),
      .i_step_request   (step_request),
      .i_step_foreground(step_foreground),
      .i_step_kernels   (step_kernels),
      .i_step_owners    (step_owners),
      .i_step_negate    (step_negate),
      .i_step_row_pair  (step_row_pair),
      .i_step_column    (step_column),
      .i_step_last      (step_last),
      .i_stall          (stall),
      .i_idle_pass      (idle_pass),
      .o_step_active    (step_active),
      .o_pixel_valid    (pixel_valid),
      .o_pixel          (pixel),
      .o_pixel_last     (pixel_last),
      .o_odd_valid      (odd_valid),
      .o_odd_pixel      (odd_pixel),
      .o_quad           (quad_mode),
      .o_empty          (empty)
  );

  // Count the outputs and the foreground bytes that do not saturate
  always @(posedge clk) begin
    if (rst_n && pixel_valid) begin
      outputs <= outputs + 1;
      if (u_harness.output_entry.pass.foreground && pixel != '0 && pixel != '1) begin
        unsaturated <= unsaturated + 1;
      end
    end
    if (rst_n && odd_valid) begin
      odd_outputs <= odd_outputs + 1;
    end
  end

  // Draw a tree result of 6 to 26 bits, so that not every byte saturates
  function automatic logic signed [ACC_WIDTH-1:0] random_acc();
    int unsigned bits;
    bits = 6 + random_below(ACC_WIDTH - 5);
    return ACC_WIDTH'($signed(random_below(32'hFFFF_FFFF)) >>> (32 - bits));
  endfunction

  // Choose the next step and the inputs of this cycle
  task automatic drive_cycle();
    int unsigned kernels;
    kernels = 1 + random_below(BLEND_KERNELS);
    step_request    <= random_below(100) < request_percent;
    step_foreground <= random_below(4) != 0;
    step_kernels    <= BLEND_COUNT_WIDTH'(kernels);
    for (int block = 0; block < BLEND_BLOCKS; block++) begin
      step_owners[block] <= BLEND_INDEX_WIDTH'(random_below(kernels));
    end
    step_negate   <= BLEND_KERNELS'(random_below(2 ** BLEND_KERNELS));
    step_row_pair <= (BLOCK_SHIFT - 1)'(random_below(2 ** (BLOCK_SHIFT - 1)));
    step_column   <= BLOCK_SHIFT'(random_below(BLOCK_SIZE));
    step_last     <= random_below(8) == 0;
    stall         <= random_below(100) < stall_percent;
    idle_pass     <= blend_pass_t'(random_below(32'hFFFF_FFFF));
    acc           <= random_acc();
  endtask

  // Set the configuration of a run
  task automatic configure_run();
    output_shift  <= 5'(random_below(32));
    output_offset <= PIXEL_WIDTH'(random_below(256));
    fill_value    <= PIXEL_WIDTH'(random_below(256));
    odd_shift     <= 5'(random_below(32));
    quad          <= random_below(2) == 1;
    request_percent = 30 + random_below(71);
    stall_percent   = random_below(3) == 0 ? 0 : random_below(40);
  endtask

  initial begin
    int passed;
    int failed;
    int cycles;
    random_seed(SEED);
    outputs = 0;
    odd_outputs = 0;
    unsaturated = 0;
    rst_n = 1'b0;
    flush = 1'b0;
    configure_run();
    drive_cycle();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    $display("blend harness: %0d runs of random column steps", RUNS);
    for (int run = 0; run < RUNS; run++) begin
      cycles = 100 + int'(random_below(RUN_CYCLES_MAX));
      for (int cycle = 0; cycle < cycles; cycle++) begin
        @(posedge clk);
        flush <= 1'b0;
        rst_n <= 1'b1;
        drive_cycle();
      end
      // End the run with a flush or a reset, mostly in mid-step
      while (!step_active && random_below(
          4
      ) != 0) begin
        @(posedge clk);
        drive_cycle();
      end
      @(posedge clk);
      if (run % 5 == 4) begin
        rst_n <= 1'b0;
      end else begin
        flush <= 1'b1;
      end
      configure_run();
      drive_cycle();
      if (run % 8 == 7) begin
        $display("blend harness: run %0d done, %0d outputs so far", run + 1, outputs);
      end
    end
    @(posedge clk);
    flush <= 1'b0;
    rst_n <= 1'b1;
    step_request <= 1'b0;
    stall <= 1'b0;
    repeat (20) @(posedge clk);
    $display(
        "blend harness: %0d outputs and %0d odd bytes in all, %0d foreground bytes between 1 and 254",
        outputs, odd_outputs, unsaturated);
    u_harness.u_checks.report(passed, failed);
    $display("blend harness: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
