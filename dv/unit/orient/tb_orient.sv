// Orientation field unit test

module tb_orient;
  import ngb_pkg::*;

  localparam int SEED = 7;
  localparam int WATCHDOG_CYCLES = 200000;
  localparam longint GRAD_SUM_MAX = 64'd266342400;
  localparam int BLOCK_CYCLES = 64;

  typedef enum int {
    FIELD_RANDOM,
    FIELD_TINY,
    FIELD_ZERO,
    FIELD_SPOT,
    FIELD_LOOP,
    FIELD_WRAP,
    FIELD_EDGE
  } field_e;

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

  ngb_orient u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_start          (start),
      .i_abort          (abort),
      .i_config         (job_config),
      .o_busy           (busy),
      .i_sums_valid     (sums_valid),
      .i_sums           (sums),
      .o_sums_ready     (sums_ready),
      .o_coherence_valid(coherence_valid),
      .o_coherence      (coherence),
      .i_coherence_ready(coherence_ready),
      .o_bmap_valid     (bmap_valid),
      .o_bmap_request   (bmap_request),
      .i_bmap_grant     (bmap_grant)
  );

  // Standalone CORDIC for directed vectors
  localparam int CORDIC_WIDTH = 29;
  logic cordic_start;
  logic signed [CORDIC_WIDTH-1:0] cordic_x;
  logic signed [CORDIC_WIDTH-1:0] cordic_y;
  logic cordic_busy;
  logic cordic_done;
  logic signed [CORDIC_WIDTH-1:0] cordic_magnitude;
  logic [15:0] cordic_angle;

  ngb_cordic #(
      .WIDTH(CORDIC_WIDTH)
  ) u_cordic (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_abort    (1'b0),
      .i_start    (cordic_start),
      .i_x        (cordic_x),
      .i_y        (cordic_y),
      .o_busy     (cordic_busy),
      .o_done     (cordic_done),
      .o_magnitude(cordic_magnitude),
      .o_angle    (cordic_angle)
  );

  // Expected values of the current job
  int expected_coherence[MAX_BLOCKS];
  int expected_bin[MAX_BLOCKS];
  int expected_angle[MAX_BLOCKS];
  int vector_x[MAX_BLOCKS];
  int vector_y[MAX_BLOCKS];
  longint found_x;
  longint found_y;

  // Job inputs
  longint block_gxx[MAX_BLOCKS];
  longint block_gyy[MAX_BLOCKS];
  longint block_gxy[MAX_BLOCKS];
  int block_cols;
  int block_rows;
  int block_count;

  // Stimulus modes
  bit random_ready;
  bit random_grant;
  bit paced_sums;

  // Job observations
  int cycle;
  ngb_unit_errors errors = new();
  int coherence_seen;
  int writes_seen;
  int write_count[MAX_BLOCKS];
  int last_accept_cycle;
  int last_write_cycle;
  int field_write_gap_max;
  ngb_unit_tally tally = new("orient");

  always @(posedge clk) cycle <= cycle + 1;

  // Randomize ready and grant
  always_ff @(negedge clk) begin
    coherence_ready <= random_ready ? 1'($urandom_range(3) != 0) : 1'b1;
    bmap_grant      <= random_grant ? 1'(bmap_valid && $urandom_range(2) == 0) : bmap_valid;
  end

  // Check coherences in raster order
  always @(posedge clk) begin
    if (rst_n && coherence_valid && coherence_ready) begin
      int expected;
      if (coherence_seen >= block_count) begin
        errors.add_at(longint'(cycle), "coherence beyond the last block");
      end else begin
        expected = expected_coherence[coherence_seen];
        if (int'(coherence) != expected) begin
          errors.add_at(longint'(cycle), $sformatf(
                        "block %0d coherence %0d expected %0d", coherence_seen, coherence, expected
                        ));
        end
      end
      coherence_seen++;
    end
  end

  // Check block-map writes
  always @(posedge clk) begin
    if (rst_n && bmap_valid && bmap_grant) begin
      int b;
      int bin_expected;
      int coherence_expected;
      b = int'(bmap_request.address);
      if (b >= block_count) begin
        errors.add_at(longint'(cycle), $sformatf("write to block %0d of %0d", b, block_count));
      end else begin
        bin_expected = expected_bin[b];
        coherence_expected = expected_coherence[b];
        write_count[b]++;
        if (!bmap_request.write || bmap_request.write_mask != 32'h0000_FF0F) begin
          errors.add_at(
              longint'(cycle), $sformatf(
              "block %0d write flag %0d mask %08h", b, bmap_request.write, bmap_request.write_mask
              ));
        end
        if (int'(bmap_request.write_data[3:0]) != bin_expected ||
            int'(bmap_request.write_data[15:8]) != coherence_expected) begin
          errors.add_at(longint'(cycle), $sformatf(
                        "block %0d bin %0d coherence %0d expected %0d and %0d",
                        b,
                        bmap_request.write_data[3:0],
                        bmap_request.write_data[15:8],
                        bin_expected,
                        coherence_expected
                        ));
        end
      end
      if (cycle > last_accept_cycle && last_accept_cycle >= 0 && last_write_cycle >= 0 &&
          last_write_cycle > last_accept_cycle) begin
        if (cycle - last_write_cycle > field_write_gap_max) begin
          field_write_gap_max = cycle - last_write_cycle;
        end
      end
      last_write_cycle = cycle;
      writes_seen++;
    end
  end

  // Find a vector whose CORDIC angle, scaled by 81, is exactly the target angle
  function automatic bit find_vector(input int target_angle, input longint radius);
    real theta;
    theta = real'(target_angle) * 6.283185307179586 / 65536.0;
    for (int step = 0; step < 4000; step++) begin
      for (int sign = -1; sign <= 1; sign += 2) begin
        real phi;
        longint x;
        longint y;
        longint magnitude;
        int unsigned angle;
        phi = theta + real'(sign * step) * 1.0e-5;
        x   = longint'(real'(radius) * $cos(phi));
        y   = longint'(real'(radius) * $sin(phi));
        ngb_dpi_cordic(81 * x, 81 * y, magnitude, angle);
        if (int'(angle) == target_angle) begin
          found_x = x;
          found_y = y;
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // Expected coherence, bin and smoothed angle of every block
  task automatic compute_expected();
    for (int b = 0; b < block_count; b++) begin
      int unsigned t;
      vector_x[b] = 0;
      vector_y[b] = 0;
      ngb_dpi_block_vector(32'(block_gxx[b]), 32'(block_gyy[b]), 32'(block_gxy[b]), vector_x[b],
                           vector_y[b], t);
      expected_coherence[b] =
          int'(ngb_dpi_coherence(32'(block_gxx[b]), 32'(block_gyy[b]), 32'(block_gxy[b])));
    end
    for (int b = 0; b < block_count; b++) begin
      longint sx;
      longint sy;
      longint magnitude;
      int unsigned angle;
      ngb_dpi_smooth(vector_x, vector_y, block_cols, block_rows, b / block_cols, b % block_cols, sx,
                     sy);
      expected_bin[b] = ngb_dpi_orientation_bin(sx, sy);
      if (sx == 0 && sy == 0) begin
        expected_angle[b] = -1;
      end else begin
        ngb_dpi_cordic(sx, sy, magnitude, angle);
        expected_angle[b] = int'(angle);
      end
    end
  endtask

  // Corner cases met by a frame: 0 zero vector, 1 one unit below a bin edge, 2 bin 0 below the
  // wrap, 3 bin 0 above the wrap, 5 one unit above a bin edge. The CORDIC angle is always odd,
  // so it never lands on a bin edge itself.
  function automatic int case_count(input int which);
    int count;
    count = 0;
    for (int b = 0; b < block_count; b++) begin
      int angle;
      angle = expected_angle[b];
      case (which)
        0: count += int'(angle < 0);
        1: count += int'(angle >= 0 && angle % 4096 == 2047);
        2: count += int'(angle >= 30720 && angle < 32768);
        3: count += int'(angle >= 32768 && angle < 34816);
        default: count += int'(angle >= 0 && angle % 4096 == 2049);
      endcase
    end
    return count;
  endfunction

  // Sums with a chosen block vector
  task automatic set_vector(input int b, input longint vx, input longint vy, input longint base);
    longint difference;
    difference = vx * 1024 + longint'($urandom_range(1023));
    if (difference >= 0) begin
      block_gyy[b] = base;
      block_gxx[b] = base + difference;
    end else begin
      block_gxx[b] = base;
      block_gyy[b] = base - difference;
    end
    block_gxy[b] = vy * 512 + longint'($urandom_range(511));
  endtask

  // Build the sums of one field
  task automatic make_field(input field_e field, input int edge_side);
    longint edge_x;
    longint edge_y;
    int edge_angle;
    edge_x = 0;
    edge_y = 0;
    if (field == FIELD_EDGE) begin
      // Land interior blocks one unit beside a random bin edge, not every odd angle is reachable
      edge_angle = 0;
      for (int attempt = 0; attempt < 16 && edge_angle == 0; attempt++) begin
        edge_angle = 2048 + 4096 * $urandom_range(15) + edge_side;
        if (!find_vector(edge_angle, 100000)) begin
          edge_angle = 0;
        end
      end
      if (edge_angle == 0) begin
        errors.add_at(longint'(cycle), "no vector found beside a bin edge");
      end
      edge_x = found_x;
      edge_y = found_y;
      $display("  edge angle %0d from vector (%0d, %0d)", edge_angle, edge_x, edge_y);
    end
    for (int b = 0; b < block_count; b++) begin
      int r;
      int c;
      real angle;
      longint gxx;
      longint gyy;
      r = b / block_cols;
      c = b % block_cols;
      case (field)
        FIELD_RANDOM: begin
          gxx = longint'($urandom_range(32'(GRAD_SUM_MAX)));
          gyy = longint'($urandom_range(32'(GRAD_SUM_MAX)));
          block_gxx[b] = gxx;
          block_gyy[b] = gyy;
          block_gxy[b] =
              longint'($sqrt(real'(gxx) * real'(gyy)) * ($urandom_range(2000) / 1000.0 - 1.0));
        end
        FIELD_TINY: begin
          block_gxx[b] = longint'($urandom_range(4000));
          block_gyy[b] = longint'($urandom_range(4000));
          block_gxy[b] = longint'($urandom_range(2000)) - 1000;
        end
        FIELD_ZERO: begin
          block_gxx[b] = 0;
          block_gyy[b] = 0;
          block_gxy[b] = 0;
        end
        FIELD_SPOT: begin
          // One strong block in a flat field, so most sums reach the frame edge
          if (r == block_rows - 1 && c == 0) begin
            set_vector(b, 120000, -90000, 1000000);
          end else begin
            block_gxx[b] = 0;
            block_gyy[b] = 0;
            block_gxy[b] = 0;
          end
        end
        FIELD_LOOP: begin
          // Doubled angle of a loop around the frame centre
          angle = 2.0 *
              $atan2(real'(r) - block_rows / 2.0 + 0.3, real'(c) - block_cols / 2.0 + 0.1);
          set_vector(b, longint'(150000.0 * $cos(angle)), longint'(150000.0 * $sin(angle)),
                     longint'($urandom_range(50000000)));
        end
        FIELD_WRAP: begin
          set_vector(b, -50000, longint'($urandom_range(600)) - 300, longint'($urandom_range(
                     50000000)));
        end
        default: begin
          set_vector(b, edge_x, edge_y, 20000000);
        end
      endcase
    end
    compute_expected();
  endtask

  // Feed the sums of every block in raster order
  task automatic feed_sums(input int stop_after);
    for (int b = 0; b < block_count && b < stop_after; b++) begin
      if (paced_sums) begin
        repeat (BLOCK_CYCLES - 1) @(negedge clk);
      end else begin
        repeat ($urandom_range(3)) @(negedge clk);
      end
      sums_valid = 1'b1;
      sums.gxx = GRAD_SUM_WIDTH'(block_gxx[b]);
      sums.gyy = GRAD_SUM_WIDTH'(block_gyy[b]);
      sums.gxy = GRAD_SUM_WIDTH'(block_gxy[b]);
      sums.pixel_sum = PIXEL_SUM_WIDTH'($urandom);
      sums.square_sum = SQUARE_SUM_WIDTH'($urandom);
      do begin
        @(posedge clk);
      end while (!sums_ready);
      last_accept_cycle = cycle;
      @(negedge clk);
      sums_valid = 1'b0;
      sums = block_sums_t'({$urandom, $urandom, $urandom, $urandom});
    end
  endtask

  // Run one job and compare every coherence and record
  task automatic run_job(input string name, input int cols, input int rows, input field_e field,
                         input bit ready_random, input bit grant_random, input bit paced,
                         input int edge_side = 1);
    int start_cycle;
    int pass1_end;
    block_cols   = cols;
    block_rows   = rows;
    block_count  = cols * rows;
    random_ready = ready_random;
    random_grant = grant_random;
    paced_sums   = paced;
    errors.clear();
    coherence_seen = 0;
    writes_seen = 0;
    last_accept_cycle = -1;
    last_write_cycle = -1;
    field_write_gap_max = 0;
    for (int b = 0; b < MAX_BLOCKS; b++) begin
      write_count[b] = 0;
    end
    make_field(field, edge_side);
    job_config = '0;
    job_config.width = SIZE_WIDTH'(16 * cols);
    job_config.height = SIZE_WIDTH'(16 * rows);

    @(negedge clk);
    start = 1'b1;
    start_cycle = cycle;
    @(negedge clk);
    start = 1'b0;
    fork
      feed_sums(block_count);
      begin
        repeat (WATCHDOG_CYCLES) @(negedge clk);
        errors.add_at(longint'(cycle), "watchdog expired");
      end
      begin
        while (busy) @(negedge clk);
      end
    join_any
    disable fork;
    pass1_end = last_accept_cycle;
    while (busy && cycle - start_cycle < WATCHDOG_CYCLES) @(negedge clk);
    if (busy) begin
      errors.add_at(longint'(cycle), "busy never fell");
    end

    // Check counts
    if (coherence_seen != block_count) begin
      errors.add_at(longint'(cycle), $sformatf(
                    "%0d coherences for %0d blocks", coherence_seen, block_count));
    end
    for (int b = 0; b < block_count; b++) begin
      if (write_count[b] != 1) begin
        errors.add_at(longint'(cycle), $sformatf("block %0d written %0d times", b, write_count[b]));
      end
    end
    tally.judge(name, errors.count == 0, $sformatf(
                "%0dx%0d blocks, field phase %0d cycles, field write gap up to %0d cycles",
                cols,
                rows,
                cycle - pass1_end,
                field_write_gap_max
                ), $sformatf("%0d errors", errors.count));
  endtask

  // Check corner cases met by the last job
  task automatic expect_case(input string name, input int which);
    int count;
    count = case_count(which);
    tally.judge({"case ", name}, count > 0, $sformatf("%0d blocks", count), "no block");
  endtask

  // Compare the standalone CORDIC on directed and random vectors
  task automatic run_cordic(input int vectors);
    int cordic_errors;
    longint x;
    longint y;
    longint expected_magnitude;
    int unsigned expected_angle_value;
    cordic_errors = 0;
    for (int i = 0; i < vectors; i++) begin
      case (i)
        0: begin
          x = 0;
          y = 0;
        end
        1: begin
          x = -1000;
          y = 0;
        end
        2: begin
          x = 0;
          y = -1000;
        end
        3: begin
          x = 0;
          y = 1000;
        end
        4: begin
          x = 1000;
          y = 0;
        end
        5: begin
          x = -21000000;
          y = -42000000;
        end
        6: begin
          x = -21000000;
          y = 42000000;
        end
        7: begin
          x = 21000000;
          y = -1;
        end
        8: begin
          x = -21000000;
          y = -1;
        end
        default: begin
          x = longint'($urandom_range(42000000)) - 21000000;
          y = longint'($urandom_range(84000000)) - 42000000;
          if (i % 3 == 0) begin
            x = x >>> $urandom_range(20);
            y = y >>> $urandom_range(20);
          end
        end
      endcase
      @(negedge clk);
      cordic_start = 1'b1;
      cordic_x = CORDIC_WIDTH'(x);
      cordic_y = CORDIC_WIDTH'(y);
      @(negedge clk);
      cordic_start = 1'b0;
      while (!cordic_done) @(negedge clk);
      ngb_dpi_cordic(x, y, expected_magnitude, expected_angle_value);
      if (32'(cordic_angle) != expected_angle_value ||
          longint'(cordic_magnitude) != expected_magnitude) begin
        cordic_errors++;
        if (cordic_errors <= 5) begin
          $display("  cordic (%0d, %0d): magnitude %0d angle %0d expected %0d and %0d", x, y,
                   cordic_magnitude, cordic_angle, expected_magnitude, expected_angle_value);
        end
      end
    end
    tally.judge("cordic", cordic_errors == 0, $sformatf("%0d vectors", vectors), $sformatf(
                "%0d of %0d vectors", cordic_errors, vectors));
  endtask

  // Abort in mid-job and check that the unit goes idle
  task automatic run_abort();
    int abort_errors;
    abort_errors = 0;
    errors.clear();
    coherence_seen = 0;
    for (int b = 0; b < MAX_BLOCKS; b++) begin
      write_count[b] = 0;
    end
    block_cols  = 8;
    block_rows  = 6;
    block_count = 48;
    paced_sums  = 1'b0;
    make_field(FIELD_RANDOM, 1);
    job_config = '0;
    job_config.width = SIZE_WIDTH'(128);
    job_config.height = SIZE_WIDTH'(96);
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    feed_sums(30);
    repeat ($urandom_range(20)) @(negedge clk);
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    @(negedge clk);
    for (int i = 0; i < 20; i++) begin
      if (busy || coherence_valid || bmap_valid) begin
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
    cordic_start = 1'b0;
    cordic_x = '0;
    cordic_y = '0;
    job_config = '0;
    block_count = 0;
    block_cols = 1;
    random_ready = 1'b0;
    random_grant = 1'b0;

    u_clock.reset(4);

    $display("orient: CORDIC");
    run_cordic(2000);

    $display("orient: fields");
    run_job("random 4x4", 4, 4, FIELD_RANDOM, 1'b1, 1'b1, 1'b0);
    run_job("tiny sums 5x4", 5, 4, FIELD_TINY, 1'b1, 1'b1, 1'b0);
    run_job("zero field 6x5", 6, 5, FIELD_ZERO, 1'b0, 1'b1, 1'b0);
    expect_case("zero vector", 0);
    run_job("spot at a corner 7x6", 7, 6, FIELD_SPOT, 1'b1, 1'b0, 1'b0);
    expect_case("zero vector beside a spot", 0);
    run_job("loop 12x14", 12, 14, FIELD_LOOP, 1'b1, 1'b1, 1'b0);
    run_job("wrap 8x8", 8, 8, FIELD_WRAP, 1'b1, 1'b1, 1'b0);
    expect_case("bin 0 below the wrap", 2);
    expect_case("bin 0 above the wrap", 3);
    for (int i = 0; i < 3; i++) begin
      run_job($sformatf("below a bin edge %0d 6x6", i), 6, 6, FIELD_EDGE, 1'b1, 1'b1, 1'b0, -1);
      expect_case("one unit below a bin edge", 1);
      run_job($sformatf("above a bin edge %0d 6x6", i), 6, 6, FIELD_EDGE, 1'b1, 1'b1, 1'b0, 1);
      expect_case("one unit above a bin edge", 4);
    end
    run_job("random 16x25", 16, 25, FIELD_RANDOM, 1'b1, 1'b1, 1'b0);

    $display("orient: abort and restart");
    run_abort();
    run_job("random after abort 4x5", 4, 5, FIELD_RANDOM, 1'b1, 1'b1, 1'b0);

    $display("orient: timing at 256x400 with sums every 64 cycles");
    run_job("loop 16x25 paced", 16, 25, FIELD_LOOP, 1'b0, 1'b0, 1'b1);

    tally.finish();
  end

endmodule
