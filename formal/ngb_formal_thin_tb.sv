// Thinning unit bank harness simulation

// Drives the bank harness with whole jobs on the real store. Each job takes a
// random legal frame size from a short list, a random threshold, polarity and
// iteration limit, and random bytes with random valid gaps. Pass 4 starts a
// few cycles after the last byte, both ready inputs toggle at random, and some
// jobs are aborted in pass 3 or pass 4.
module ngb_formal_thin_tb;
  import ngb_pkg::*;
  import ngb_formal_random_pkg::*;

  localparam int SEED = 5;
  localparam int JOBS = 12;
  localparam int SIZES = 4;
  localparam int JOB_CYCLE_LIMIT = 200000;
  localparam int WIDTHS[SIZES] = '{64, 80, 144, 256};
  localparam int HEIGHTS[SIZES] = '{64, 80, 96, 64};

  logic                                   clk;
  logic                                   rst_n;
  job_config_t                            job_config;
  logic                                   pass3_start;
  logic                                   pixel_valid;
  logic        [         PIXEL_WIDTH-1:0] pixel;
  logic                                   pixel_foreground;
  logic                                   start;
  logic                                   abort;
  logic                                   bin_ready;
  logic                                   skel_ready;
  logic                                   busy;
  logic                                   status_valid;
  logic        [THIN_ITERATION_WIDTH-1:0] iterations;
  logic                                   converged;
  logic                                   bin_valid;
  logic        [     THIN_WORD_WIDTH-1:0] bin_data;
  logic                                   skel_valid;
  logic        [     THIN_WORD_WIDTH-1:0] skel_data;
  int unsigned                            ready_percent;
  int unsigned                            pixel_percent;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ngb_formal_thin u_harness (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_config          (job_config),
      .i_pass3_start     (pass3_start),
      .i_pixel_valid     (pixel_valid),
      .i_pixel           (pixel),
      .i_pixel_foreground(pixel_foreground),
      .i_start           (start),
      .i_abort           (abort),
      .i_bin_ready       (bin_ready),
      .i_skel_ready      (skel_ready),
      .o_busy            (busy),
      .o_status_valid    (status_valid),
      .o_iterations      (iterations),
      .o_converged       (converged),
      .o_bin_valid       (bin_valid),
      .o_bin_data        (bin_data),
      .o_skel_valid      (skel_valid),
      .o_skel_data       (skel_data)
  );

  // Toggle both ready inputs
  always @(posedge clk) begin
    bin_ready  <= random_below(100) < ready_percent;
    skel_ready <= random_below(100) < ready_percent;
  end

  // Step to just after the next edge, where the design outputs have settled
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  // Run one job, abort it in pass 3 or pass 4 when asked
  task automatic run_job(input int job, input int size, input int abort_pass);
    int unsigned pixels;
    int unsigned cycles;
    int unsigned abort_cycle;
    string       ending;
    job_config                     = '0;
    job_config.thin                = 1'b1;
    job_config.width               = SIZE_WIDTH'(WIDTHS[size]);
    job_config.height              = SIZE_WIDTH'(HEIGHTS[size]);
    job_config.thin_threshold      = 8'(64 + random_below(128));
    job_config.thin_polarity       = random_below(2) == 1;
    job_config.thin_max_iterations = THIN_ITERATION_WIDTH'(random_below(THIN_MAX_ITERATIONS + 1));
    ready_percent                  = 30 + random_below(71);
    pixel_percent                  = 50 + random_below(51);
    pixels                         = WIDTHS[size] * HEIGHTS[size];
    abort_cycle                    = 1 + random_below(pixels);
    ending                         = "";
    if (abort_pass == 3) begin
      ending = ", abort in pass 3";
    end else if (abort_pass == 4) begin
      ending = ", abort in pass 4";
    end
    $display("thin harness: job %0d, %0d x %0d, iteration limit %0d%s", job, WIDTHS[size],
             HEIGHTS[size], job_config.thin_max_iterations, ending);

    // Start pass 3 and feed the bytes
    pass3_start = 1'b1;
    step();
    pass3_start = 1'b0;
    cycles = 0;
    while (pixels != 0) begin
      pixel_valid      = random_below(100) < pixel_percent;
      pixel            = 8'(random_below(256));
      pixel_foreground = random_below(8) != 0;
      if (abort_pass == 3 && cycles == abort_cycle) begin
        pixel_valid = 1'b0;
        abort       = 1'b1;
        step();
        abort = 1'b0;
        step();
        return;
      end
      if (pixel_valid) begin
        pixels--;
      end
      step();
      cycles++;
    end
    pixel_valid = 1'b0;
    repeat (random_below(4)) step();

    // Start pass 4 and wait for busy to fall
    start = 1'b1;
    step();
    start = 1'b0;
    abort_cycle = 2 + random_below(2000);
    cycles = 0;
    while (busy) begin
      if (abort_pass == 4 && cycles == abort_cycle) begin
        abort = 1'b1;
        step();
        abort = 1'b0;
      end
      if (cycles >= JOB_CYCLE_LIMIT) begin
        $error("thin harness: job %0d still busy after %0d cycles", job, cycles);
        break;
      end
      step();
      cycles++;
    end
    $display("thin harness: job %0d pass 4 took %0d cycles, ITERATIONS %0d, CONVERGED %0b", job,
             cycles, iterations, converged);
    step();
  endtask

  initial begin
    int passed;
    int failed;
    random_seed(SEED);
    job_config       = '0;
    pass3_start      = 1'b0;
    pixel_valid      = 1'b0;
    pixel            = '0;
    pixel_foreground = 1'b0;
    start            = 1'b0;
    abort            = 1'b0;
    ready_percent    = 100;
    rst_n            = 1'b0;
    repeat (4) step();
    rst_n = 1'b1;
    step();
    for (int job = 0; job < JOBS; job++) begin
      run_job(job, job % SIZES, (job % 6 == 4) ? 3 : ((job % 6 == 5) ? 4 : 0));
    end
    u_harness.u_checks.report(passed, failed);
    $display("thin harness: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
