// Segmentation and gain unit test

module tb_segm;
  import ngb_pkg::*;

  localparam int SEED = 11;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam int BLOCK_PIXELS = 256;
  localparam int PIXEL_REPEAT = 8;

  typedef enum int {
    MASK_RANDOM,
    MASK_SPARSE,
    MASK_DENSE,
    MASK_FULL,
    MASK_EMPTY
  } mask_e;

  // Expected values from the project's C model
  import ngb_model_dpi_pkg::*;
  import ngb_unit_pkg::*;

  logic clk;
  logic rst_n;
  logic start;
  logic abort;
  job_config_t job_config;
  logic busy;
  logic sums_valid;
  block_sums_t sums;
  logic sums_ready;
  logic coherence_valid;
  logic [COHERENCE_WIDTH-1:0] coherence;
  logic coherence_ready;
  logic bmap_valid;
  bmap_request_t bmap_request;
  logic bmap_grant;

  ngb_unit_clock u_clock (
      .o_clk  (clk),
      .o_rst_n(rst_n)
  );

  ngb_segm u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_start          (start),
      .i_abort          (abort),
      .i_config         (job_config),
      .o_busy           (busy),
      .i_sums_valid     (sums_valid),
      .i_sums           (sums),
      .o_sums_ready     (sums_ready),
      .i_coherence_valid(coherence_valid),
      .i_coherence      (coherence),
      .o_coherence_ready(coherence_ready),
      .o_bmap_valid     (bmap_valid),
      .o_bmap_request   (bmap_request),
      .i_bmap_grant     (bmap_grant)
  );

  // Job inputs and expected values
  longint block_pixel_sum[MAX_BLOCKS];
  longint block_square_sum[MAX_BLOCKS];
  int block_coherence[MAX_BLOCKS];
  int expected_mean[MAX_BLOCKS];
  int expected_gain[MAX_BLOCKS];
  byte unsigned raw_mask[MAX_BLOCKS];
  byte unsigned final_mask[MAX_BLOCKS];
  int block_cols;
  int block_rows;
  int block_count;
  bit random_grant;
  bit paced_sums;

  // Observations
  int cycle;
  ngb_unit_errors errors = new();
  int value_writes[MAX_BLOCKS];
  int mask_writes[MAX_BLOCKS];
  int value_write_total;
  int last_sums_cycle;
  ngb_unit_tally tally = new("segm");
  int gain_ranges[8];

  always @(posedge clk) cycle <= cycle + 1;

  always_ff @(negedge clk) begin
    bmap_grant <= random_grant ? 1'(bmap_valid && $urandom_range(2) == 0) : bmap_valid;
  end

  // Check block-map writes
  always @(posedge clk) begin
    if (rst_n && bmap_valid && bmap_grant) begin
      int b;
      b = int'(bmap_request.address);
      if (b >= block_count || !bmap_request.write) begin
        errors.add_at(longint'(cycle), $sformatf(
                      "write to block %0d of %0d, flag %0d", b, block_count, bmap_request.write));
      end else if (bmap_request.write_mask == 32'hFFFF_0000) begin
        value_writes[b]++;
        value_write_total++;
        if (int'(bmap_request.write_data[23:16]) != expected_mean[b] ||
            int'(bmap_request.write_data[31:24]) != expected_gain[b]) begin
          errors.add_at(longint'(cycle), $sformatf(
                        "block %0d mean %0d gain %0d expected %0d and %0d",
                        b,
                        bmap_request.write_data[23:16],
                        bmap_request.write_data[31:24],
                        expected_mean[b],
                        expected_gain[b]
                        ));
        end
      end else if (bmap_request.write_mask == 32'h0000_0080) begin
        mask_writes[b]++;
        if (value_write_total != block_count) begin
          errors.add_at(longint'(cycle), $sformatf(
                        "block %0d mask written before every mean and gain", b));
        end
        if (bmap_request.write_data[7] != final_mask[b][0]) begin
          errors.add_at(
              longint'(cycle), $sformatf(
              "block %0d foreground %0d expected %0d", b, bmap_request.write_data[7], final_mask[b]
              ));
        end
      end else begin
        errors.add_at(longint'(cycle), $sformatf("block %0d mask %08h", b, bmap_request.write_mask
                      ));
      end
    end
  end

  // Pixels of one block with a chosen spread, summed, each drawn value used 8 times to save time
  task automatic make_block(input int b);
    int low;
    int high;
    int kind;
    longint pixel_sum;
    longint square_sum;
    kind = $urandom_range(9);
    low  = $urandom_range(255);
    case (kind)
      0: high = low;
      1: high = (low + 1 > 255) ? 255 : low + 1;
      2: high = (low + 4 > 255) ? 255 : low + 4;
      3: high = (low + 12 > 255) ? 255 : low + 12;
      4: high = (low + 40 > 255) ? 255 : low + 40;
      5: begin
        low  = 0;
        high = 255;
      end
      default: high = low + $urandom_range(255 - low);
    endcase
    pixel_sum  = 0;
    square_sum = 0;
    for (int i = 0; i < BLOCK_PIXELS / PIXEL_REPEAT; i++) begin
      int pixel;
      if (kind == 5) begin
        pixel = $urandom_range(1) * 255;
      end else begin
        pixel = low + $urandom_range(high - low);
      end
      pixel_sum += longint'(PIXEL_REPEAT * pixel);
      square_sum += longint'(PIXEL_REPEAT * pixel * pixel);
    end
    block_pixel_sum[b]  = pixel_sum;
    block_square_sum[b] = square_sum;
  endtask

  // Coherence from orient after each accepted block
  task automatic send_coherence(input int b);
    repeat ($urandom_range(40)) @(negedge clk);
    coherence_valid = 1'b1;
    coherence = COHERENCE_WIDTH'(block_coherence[b]);
    do begin
      @(posedge clk);
    end while (!coherence_ready);
    @(negedge clk);
    coherence_valid = 1'b0;
    coherence = COHERENCE_WIDTH'($urandom);
  endtask

  // Feed sums and coherences in raster order
  task automatic feed_blocks(input int stop_after);
    for (int b = 0; b < block_count && b < stop_after; b++) begin
      if (paced_sums) begin
        repeat (63) @(negedge clk);
      end else begin
        repeat ($urandom_range(3)) @(negedge clk);
      end
      sums_valid = 1'b1;
      sums = block_sums_t'({$urandom, $urandom, $urandom, $urandom, $urandom});
      sums.pixel_sum = PIXEL_SUM_WIDTH'(block_pixel_sum[b]);
      sums.square_sum = SQUARE_SUM_WIDTH'(block_square_sum[b]);
      do begin
        @(posedge clk);
      end while (!sums_ready);
      last_sums_cycle = cycle;
      @(negedge clk);
      sums_valid = 1'b0;
      send_coherence(b);
    end
  endtask

  // Run one job and compare every write
  task automatic run_job(input string name, input int cols, input int rows, input mask_e pattern,
                         input bit grant_random, input bit paced);
    int start_cycle;
    int variance;
    int target;
    block_cols   = cols;
    block_rows   = rows;
    block_count  = cols * rows;
    random_grant = grant_random;
    paced_sums   = paced;
    errors.clear();
    value_write_total = 0;
    for (int b = 0; b < MAX_BLOCKS; b++) begin
      value_writes[b] = 0;
      mask_writes[b]  = 0;
    end
    job_config = '0;
    job_config.width = SIZE_WIDTH'(16 * cols);
    job_config.height = SIZE_WIDTH'(16 * rows);
    job_config.target_deviation = 8'($urandom_range(255));
    job_config.variance_threshold = 16'($urandom_range(400));
    job_config.coherence_threshold = 8'($urandom_range(1, 200));
    if ($urandom_range(3) == 0) begin
      job_config.target_deviation = 8'd255;
    end
    target = int'(job_config.target_deviation);

    // Expected values
    for (int b = 0; b < block_count; b++) begin
      bit raw;
      make_block(b);
      variance = int'(ngb_dpi_variance(32'(block_pixel_sum[b]), 32'(block_square_sum[b])));
      expected_mean[b] = int'(ngb_dpi_mean(32'(block_pixel_sum[b])));
      expected_gain[b] = int'(ngb_dpi_gain(32'(variance), 32'(target)));
      for (int e = 0; e < 8; e++) begin
        if (variance == 0 && e == 7 || variance >= (1 << (2 * e)) && variance < (1 << (2 * e + 2))
            && e < 7) begin
          gain_ranges[e]++;
        end
      end
      case (pattern)
        MASK_SPARSE: block_coherence[b] = ($urandom_range(9) == 0) ? 255 : 0;
        MASK_DENSE: block_coherence[b] = ($urandom_range(9) != 0) ? 255 : 0;
        MASK_FULL: block_coherence[b] = 255;
        MASK_EMPTY: block_coherence[b] = 0;
        default: block_coherence[b] = $urandom_range(255);
      endcase
      if (pattern != MASK_RANDOM) begin
        job_config.variance_threshold = '0;
      end
      raw = (variance >= int'(job_config.variance_threshold)) &&
          (block_coherence[b] >= int'(job_config.coherence_threshold));
      raw_mask[b] = 8'(raw);
    end
    ngb_dpi_morphology(raw_mask, block_cols, block_rows, final_mask);

    @(negedge clk);
    start = 1'b1;
    start_cycle = cycle;
    @(negedge clk);
    start = 1'b0;
    fork
      feed_blocks(block_count);
      begin
        repeat (WATCHDOG_CYCLES) @(negedge clk);
        errors.add_at(longint'(cycle), "watchdog expired");
      end
    join_any
    disable fork;
    while (busy && cycle - start_cycle < WATCHDOG_CYCLES) @(negedge clk);
    if (busy) begin
      errors.add_at(longint'(cycle), "busy never fell");
    end
    for (int b = 0; b < block_count; b++) begin
      if (value_writes[b] != 1 || mask_writes[b] != 1) begin
        errors.add_at(
            longint'(cycle), $sformatf(
            "block %0d has %0d mean writes and %0d mask writes", b, value_writes[b], mask_writes[b]
            ));
      end
    end
    tally.judge(
        name, errors.count == 0, $sformatf(
        "%0dx%0d blocks, %0d cycles after the last sums", cols, rows, cycle - last_sums_cycle),
        $sformatf("%0d errors", errors.count));
  endtask

  // Abort in mid-job and check that the unit goes idle
  task automatic run_abort();
    int abort_errors;
    abort_errors = 0;
    block_cols   = 6;
    block_rows   = 5;
    block_count  = 30;
    paced_sums   = 1'b0;
    for (int b = 0; b < block_count; b++) begin
      make_block(b);
      block_coherence[b] = 0;
      expected_mean[b] = int'(ngb_dpi_mean(32'(block_pixel_sum[b])));
      expected_gain[b] = int'(ngb_dpi_gain(
          ngb_dpi_variance(
              32'(block_pixel_sum[b]), 32'(block_square_sum[b])
          ),
          32'(job_config.target_deviation)
      ));
    end
    job_config.width  = SIZE_WIDTH'(96);
    job_config.height = SIZE_WIDTH'(80);
    errors.clear();
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    feed_blocks(12);
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    @(negedge clk);
    for (int i = 0; i < 20; i++) begin
      if (busy || bmap_valid || sums_ready || coherence_ready) begin
        abort_errors++;
      end
      @(negedge clk);
    end
    tally.judge("abort", abort_errors == 0 && errors.count == 0, "idle within 2 cycles", $sformatf(
                "%0d cycles not idle, %0d errors", abort_errors, errors.count));
  endtask

  initial begin
    void'($urandom(SEED));
    cycle = 0;
    start = 1'b0;
    abort = 1'b0;
    sums_valid = 1'b0;
    sums = '0;
    coherence_valid = 1'b0;
    coherence = '0;
    job_config = '0;
    block_count = 0;
    random_grant = 1'b0;
    for (int e = 0; e < 8; e++) begin
      gain_ranges[e] = 0;
    end

    u_clock.reset(4);

    $display("segm: masks and gains");
    run_job("random 4x4", 4, 4, MASK_RANDOM, 1'b1, 1'b0);
    run_job("sparse 7x9", 7, 9, MASK_SPARSE, 1'b1, 1'b0);
    run_job("dense 9x7", 9, 7, MASK_DENSE, 1'b1, 1'b0);
    run_job("full 5x4", 5, 4, MASK_FULL, 1'b1, 1'b0);
    run_job("empty 4x6", 4, 6, MASK_EMPTY, 1'b1, 1'b0);
    run_job("random 16x25", 16, 25, MASK_RANDOM, 1'b1, 1'b0);
    for (int i = 0; i < 4; i++) begin
      run_job($sformatf("dense %0d 16x25", i), 16, 25, MASK_DENSE, 1'b1, 1'b0);
      run_job($sformatf("sparse %0d 13x11", i), 13, 11, MASK_SPARSE, 1'b1, 1'b0);
    end

    $display("segm: abort and restart");
    run_abort();
    run_job("random after abort 5x5", 5, 5, MASK_RANDOM, 1'b1, 1'b0);

    $display("segm: timing at 256x400 with sums every 64 cycles");
    run_job("dense 16x25 paced", 16, 25, MASK_DENSE, 1'b0, 1'b1);

    // Every variance scale of the gain must have been met
    for (int e = 0; e < 8; e++) begin
      if (gain_ranges[e] == 0) begin
        tally.judge($sformatf("gain range %0d", e), 1'b0, "", "never met");
      end
    end
    $display("  variance ranges met: %p", gain_ranges);

    tally.finish();
  end

endmodule
