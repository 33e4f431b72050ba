// Thinning unit test

module tb_thin;
  import ngb_pkg::*;
  import ngb_unit_pkg::*;

  localparam int SEED = 11;
  localparam int WATCHDOG_CYCLES = 400000;
  localparam int BOUND_SLACK = 32;

  // Image patterns
  typedef enum int {
    PATTERN_NOISE,
    PATTERN_STRIPES,
    PATTERN_ZERO,
    PATTERN_ONE,
    PATTERN_BLOB,
    PATTERN_EDGES
  } pattern_e;

  // Abort points
  typedef enum int {
    ABORT_NONE,
    ABORT_PASS3,
    ABORT_BINARY_PASS,
    ABORT_SKELETON_ONLY_PASS,
    ABORT_FIRST_PASS,
    ABORT_SECOND_SUBITERATION,
    ABORT_LATER_ITERATION,
    ABORT_SKELETON_PASS
  } abort_e;

  logic                                      clk;
  logic                                      rst_n;
  job_config_t                               job_config;
  logic                                      pass3_start;
  logic                                      pixel_valid;
  logic           [         PIXEL_WIDTH-1:0] pixel;
  logic                                      pixel_foreground;
  logic                                      start;
  logic                                      abort;
  logic                                      busy;
  logic                                      status_valid;
  logic           [THIN_ITERATION_WIDTH-1:0] iterations;
  logic                                      converged;
  logic                                      bin_valid;
  logic           [     THIN_WORD_WIDTH-1:0] bin_data;
  logic                                      bin_ready;
  logic                                      skel_valid;
  logic           [     THIN_WORD_WIDTH-1:0] skel_data;
  logic                                      skel_ready;

  ngb_unit_random                            image_random;
  ngb_unit_random                            ready_random;
  ngb_unit_tally                             tally = new("thin");
  ngb_unit_errors                            errors = new("error", 12);

  ngb_unit_clock u_clock (
      .o_clk  (clk),
      .o_rst_n(rst_n)
  );

  ngb_thin u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_config          (job_config),
      .i_pass3_start     (pass3_start),
      .i_pixel_valid     (pixel_valid),
      .i_pixel           (pixel),
      .i_pixel_foreground(pixel_foreground),
      .i_start           (start),
      .i_abort           (abort),
      .o_busy            (busy),
      .o_status_valid    (status_valid),
      .o_iterations      (iterations),
      .o_converged       (converged),
      .o_bin_valid       (bin_valid),
      .o_bin_data        (bin_data),
      .i_bin_ready       (bin_ready),
      .o_skel_valid      (skel_valid),
      .o_skel_data       (skel_data),
      .i_skel_ready      (skel_ready)
  );

  // Job of the running case
  int width;
  int height;
  int row_words;
  int threshold;
  int polarity;
  int max_iterations;
  int ready_percent;
  int gap_percent;
  byte unsigned frame_byte[MAX_FRAME_HEIGHT][MAX_FRAME_WIDTH];
  bit foreground[MAX_FRAME_HEIGHT / BLOCK_SIZE][MAX_FRAME_WIDTH / BLOCK_SIZE];
  bit binary[MAX_FRAME_HEIGHT][MAX_FRAME_WIDTH];
  bit skeleton[MAX_FRAME_HEIGHT][MAX_FRAME_WIDTH];
  bit previous[MAX_FRAME_HEIGHT][MAX_FRAME_WIDTH];
  int expected_iterations;
  int expected_converged;
  int expected_passes;
  int removed_at_bit_0;
  int removed_at_bit_63;
  int removed_at_frame_edge;

  // Observed streams, status and passes
  longint unsigned cycle;
  logic [THIN_WORD_WIDTH-1:0] bin_words[$];
  logic [THIN_WORD_WIDTH-1:0] skel_words[$];
  int status_count;
  int seen_iterations;
  int seen_converged;
  longint unsigned pass_begin_cycle[$];
  longint unsigned start_cycle;
  longint unsigned end_cycle;
  int conflict_cycles;
  int writes_after_abort;
  logic abort_seen;

  // Binarize one byte by the specification's rule
  function automatic bit ridge_of(input int value, input bit block_foreground);
    if (!block_foreground) return 1'b0;
    return (polarity != 0) ? (value > threshold) : (value < threshold);
  endfunction

  // Pick a byte that binarizes to the wanted bit where the threshold allows it
  function automatic byte unsigned byte_for(input bit wanted);
    int low;
    int high;
    if (polarity == 0) begin
      low  = wanted ? 0 : threshold;
      high = wanted ? threshold - 1 : 255;
    end else begin
      low  = wanted ? threshold + 1 : 0;
      high = wanted ? 255 : threshold;
    end
    if (low > high) begin
      return byte_for_any();
    end
    return byte'(image_random.range(high, low));
  endfunction

  function automatic byte unsigned byte_for_any();
    return byte'(image_random.range(255, 0));
  endfunction

  // Choose the wanted bit of a pattern
  function automatic bit pattern_bit(input pattern_e pattern, input int x, input int y,
                                     input int density, input int period);
    case (pattern)
      PATTERN_NOISE: return image_random.range(99, 0) < density;
      PATTERN_STRIPES: return ((x + (y * density) / 8) % period) < period / 2;
      PATTERN_ZERO: return 1'b0;
      PATTERN_ONE: return 1'b1;
      PATTERN_BLOB: begin
        int dx = x - width / 2;
        int dy = y - height / 2;
        return (dx * dx) / 4 + (dy * dy) / 9 < (width * width) / 20;
      end
      default: begin
        // Bars three wide across word edges and at the frame edges
        int cols[7] = '{0, 1, 62, 63, 126, width - 3, width - 1};
        foreach (cols[index]) begin
          if (x >= cols[index] - 1 && x <= cols[index] + 1 && y > 4 && y < height - 5) return 1'b1;
        end
        if ((y <= 2 || y >= height - 3) && x > 6 && x < width - 7) return 1'b1;
        return (x + y) % 37 == 0;
      end
    endcase
  endfunction

  // Build the frame and its binary image
  task automatic make_frame(input pattern_e pattern, input int foreground_percent,
                            input int density, input int period);
    for (int block_y = 0; block_y < height / BLOCK_SIZE; block_y++) begin
      for (int block_x = 0; block_x < width / BLOCK_SIZE; block_x++) begin
        foreground[block_y][block_x] = image_random.range(99, 0) < foreground_percent;
      end
    end
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        frame_byte[y][x] = byte_for(pattern_bit(pattern, x, y, density, period));
        binary[y][x] = ridge_of(int'(frame_byte[y][x]), foreground[y/BLOCK_SIZE][x/BLOCK_SIZE]);
        skeleton[y][x] = binary[y][x];
      end
    end
  endtask

  // Remove the pixels of one subiteration, deciding on the image at its start
  function automatic int reference_subiteration(input int subiteration);
    int removed = 0;
    previous = skeleton;
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        bit p[10];
        int ridges;
        int steps;
        bit keep;
        if (!previous[y][x]) continue;
        p[2]   = (y > 0) ? previous[y-1][x] : 1'b0;
        p[3]   = (y > 0 && x < width - 1) ? previous[y-1][x+1] : 1'b0;
        p[4]   = (x < width - 1) ? previous[y][x+1] : 1'b0;
        p[5]   = (y < height - 1 && x < width - 1) ? previous[y+1][x+1] : 1'b0;
        p[6]   = (y < height - 1) ? previous[y+1][x] : 1'b0;
        p[7]   = (y < height - 1 && x > 0) ? previous[y+1][x-1] : 1'b0;
        p[8]   = (x > 0) ? previous[y][x-1] : 1'b0;
        p[9]   = (y > 0 && x > 0) ? previous[y-1][x-1] : 1'b0;
        ridges = 0;
        steps  = 0;
        for (int index = 2; index <= 9; index++) begin
          ridges += int'(p[index]);
          if (!p[index] && p[(index==9)?2 : index+1]) steps++;
        end
        if (subiteration == 0) keep = (p[2] && p[4] && p[6]) || (p[4] && p[6] && p[8]);
        else keep = (p[2] && p[4] && p[8]) || (p[2] && p[6] && p[8]);
        if (ridges >= 2 && ridges <= 6 && steps == 1 && !keep) begin
          skeleton[y][x] = 1'b0;
          removed++;
          // Count removals at word and frame edges
          if (x % THIN_WORD_WIDTH == 0) removed_at_bit_0++;
          if (x % THIN_WORD_WIDTH == THIN_WORD_WIDTH - 1) removed_at_bit_63++;
          if (x == 0 || x == width - 1 || y == 0 || y == height - 1) removed_at_frame_edge++;
        end
      end
    end
    return removed;
  endfunction

  task automatic reference_thin();
    expected_iterations   = 0;
    expected_converged    = 0;
    expected_passes       = 2;
    removed_at_bit_0      = 0;
    removed_at_bit_63     = 0;
    removed_at_frame_edge = 0;
    if (max_iterations == 0) return;
    for (int iteration = 0; iteration < max_iterations; iteration++) begin
      int removed;
      removed = reference_subiteration(0);
      removed += reference_subiteration(1);
      if (removed == 0) begin
        expected_converged = 1;
        break;
      end
      expected_iterations++;
    end
    expected_passes = 2 * (expected_iterations + expected_converged) + 1;
  endtask

  // Pack one store word of an image
  function automatic logic [THIN_WORD_WIDTH-1:0] image_word(input bit from_skeleton, input int y,
                                                            input int word);
    logic [THIN_WORD_WIDTH-1:0] value = '0;
    for (int bit_index = 0; bit_index < THIN_WORD_WIDTH; bit_index++) begin
      int x = THIN_WORD_WIDTH * word + bit_index;
      if (x < width) value[bit_index] = from_skeleton ? skeleton[y][x] : binary[y][x];
    end
    return value;
  endfunction

  // Take stream words, status and passes, and check the bank-conflict signal every cycle
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst_n) begin
      if (bin_valid && bin_ready) bin_words.push_back(bin_data);
      if (skel_valid && skel_ready) skel_words.push_back(skel_data);
      if (status_valid) begin
        status_count++;
        seen_iterations = int'(iterations);
        seen_converged  = int'(converged);
      end
      if (u_dut.u_pass.pass_begin) pass_begin_cycle.push_back(cycle);
      if (u_dut.bank_conflict) begin
        conflict_cycles++;
        errors.add_at(cycle, "bank conflict");
      end
      if (abort_seen && (u_dut.g_bank[0].u_sram.i_enable || u_dut.g_bank[1].u_sram.i_enable)) begin
        writes_after_abort++;
      end
    end
  end

  // Draw stream backpressure
  always @(negedge clk) begin
    bin_ready  <= ready_random.range(99, 0) < ready_percent;
    skel_ready <= ready_random.range(99, 0) < ready_percent;
  end

  // Hand the frame over on the even byte lane, row 2s then row 2s + 1 of each column
  task automatic drive_pass3(input int abort_after);
    int sent = 0;
    @(negedge clk);
    pass3_start = 1'b1;
    @(negedge clk);
    pass3_start = 1'b0;
    for (int strip = 0; strip < height / 2; strip++) begin
      for (int col = 0; col < width; col++) begin
        for (int row = 2 * strip; row <= 2 * strip + 1; row++) begin
          while (gap_percent != 0 && image_random.range(99, 0) < gap_percent) @(negedge clk);
          if (sent == abort_after) begin
            abort = 1'b1;
            abort_seen = 1'b1;
            @(negedge clk);
            abort = 1'b0;
            return;
          end
          pixel_valid = 1'b1;
          pixel = frame_byte[row][col];
          pixel_foreground = foreground[row/BLOCK_SIZE][col/BLOCK_SIZE];
          @(negedge clk);
          pixel_valid = 1'b0;
          pixel = 'x;
          pixel_foreground = 1'bx;
          sent++;
        end
      end
    end
  endtask

  // Check whether the running pass is the kind to abort
  function automatic bit in_abort_pass(input abort_e kind);
    if (u_dut.u_pass.state_r != 3'd1) return 1'b0;
    case (kind)
      ABORT_BINARY_PASS: return u_dut.u_pass.feed_bin_r && !u_dut.u_pass.write_pass_r;
      ABORT_SKELETON_ONLY_PASS: return u_dut.u_pass.feed_skel_r && max_iterations == 0;
      ABORT_FIRST_PASS: return u_dut.u_pass.feed_bin_r && u_dut.u_pass.write_pass_r;
      ABORT_SECOND_SUBITERATION: return u_dut.u_pass.subiteration_r;
      ABORT_LATER_ITERATION:
      return !u_dut.u_pass.subiteration_r && u_dut.u_pass.write_pass_r && !u_dut.u_pass.feed_bin_r;
      ABORT_SKELETON_PASS: return u_dut.u_pass.feed_skel_r && max_iterations != 0;
      default: return 1'b0;
    endcase
  endfunction

  // Run one job, pass 3 then pass 4, and return the cycles from start to busy low
  task automatic run_job(input abort_e abort_kind, input int abort_delay, output bit timed_out,
                         output bit aborted);
    int waited;
    job_config = '0;
    job_config.thin = 1'b1;
    job_config.width = SIZE_WIDTH'(width);
    job_config.height = SIZE_WIDTH'(height);
    job_config.thin_threshold = PIXEL_WIDTH'(threshold);
    job_config.thin_polarity = polarity[0];
    job_config.thin_max_iterations = THIN_ITERATION_WIDTH'(max_iterations);
    bin_words.delete();
    skel_words.delete();
    pass_begin_cycle.delete();
    status_count = 0;
    conflict_cycles = 0;
    writes_after_abort = 0;
    abort_seen = 1'b0;
    timed_out = 1'b0;
    aborted = 1'b0;
    drive_pass3(abort_kind == ABORT_PASS3 ? abort_delay : -1);
    if (abort_kind == ABORT_PASS3) begin
      aborted = 1'b1;
      if (busy) errors.add_at(cycle, "busy after an abort in pass 3");
      repeat (20) @(negedge clk);
      return;
    end
    repeat (3) @(negedge clk);
    start = 1'b1;
    start_cycle = cycle;
    @(negedge clk);
    start  = 1'b0;
    waited = 0;
    while (busy) begin
      if (abort_kind != ABORT_NONE && in_abort_pass(abort_kind)) begin
        repeat (abort_delay) @(negedge clk);
        abort = 1'b1;
        abort_seen = 1'b1;
        aborted = 1'b1;
        @(negedge clk);
        abort = 1'b0;
        if (busy) errors.add_at(cycle, "busy the cycle after an abort");
        break;
      end
      @(negedge clk);
      waited++;
      if (waited > WATCHDOG_CYCLES) begin
        timed_out = 1'b1;
        return;
      end
    end
    end_cycle = cycle;
    repeat (20) @(negedge clk);
  endtask

  // Cycle bound of one pass over the store
  function automatic int pass_bound();
    return height * (row_words + 1) + BOUND_SLACK;
  endfunction

  // Compare both images, the status and the pass cycles
  task automatic check_job(input string name, input bit check_cycles);
    int longest = 0;
    int pass_cycles[$];
    string detail;
    if (bin_words.size() != height * row_words || skel_words.size() != height * row_words) begin
      errors.add($sformatf(
                 "words: binary %0d skeleton %0d expected %0d each",
                 bin_words.size(),
                 skel_words.size(),
                 height * row_words
                 ));
    end
    for (int y = 0; y < height; y++) begin
      for (int word = 0; word < row_words; word++) begin
        int index = y * row_words + word;
        if (index < bin_words.size() && bin_words[index] !== image_word(1'b0, y, word)) begin
          errors.add($sformatf(
                     "binary row %0d word %0d is %h expected %h",
                     y,
                     word,
                     bin_words[index],
                     image_word(
                         1'b0, y, word
                     )
                     ));
        end
        if (index < skel_words.size() && skel_words[index] !== image_word(1'b1, y, word)) begin
          errors.add($sformatf(
                     "skeleton row %0d word %0d is %h expected %h",
                     y,
                     word,
                     skel_words[index],
                     image_word(
                         1'b1, y, word
                     )
                     ));
        end
      end
    end
    if (status_count != 1) errors.add($sformatf("%0d status pulses", status_count));
    if (seen_iterations != expected_iterations || seen_converged != expected_converged) begin
      errors.add($sformatf(
                 "status iterations %0d converged %0d expected %0d %0d",
                 seen_iterations,
                 seen_converged,
                 expected_iterations,
                 expected_converged
                 ));
    end
    if (pass_begin_cycle.size() != expected_passes) begin
      errors.add($sformatf("%0d passes expected %0d", pass_begin_cycle.size(), expected_passes));
    end
    // Measure each pass from its start to the next, the first from i_start and the last to idle
    for (int pass = 0; pass < pass_begin_cycle.size(); pass++) begin
      longint unsigned from = (pass == 0) ? start_cycle : pass_begin_cycle[pass];
      longint unsigned till = (pass + 1 < pass_begin_cycle.size()) ?
          pass_begin_cycle[pass+1] : end_cycle;
      pass_cycles.push_back(int'(till - from));
      if (int'(till - from) > longest) longest = int'(till - from);
    end
    if (check_cycles && longest > pass_bound()) begin
      errors.add($sformatf("pass of %0d cycles over the bound %0d", longest, pass_bound()));
    end
    detail = $sformatf(
        "%0dx%0d iterations %0d converged %0d passes %0d",
        width,
        height,
        expected_iterations,
        expected_converged,
        expected_passes
    );
    if (check_cycles) begin
      detail = {detail, $sformatf(", longest pass %0d of bound %0d cycles", longest, pass_bound())};
    end
    tally.judge(name, errors.count == 0, detail, $sformatf("%s, %0d errors", detail, errors.count));
    if (check_cycles) begin
      string list = "";
      foreach (pass_cycles[pass]) list = {list, $sformatf(" %0d", pass_cycles[pass])};
      $display("  cycles per pass:%s", list);
    end
  endtask

  // Run and check one job
  task automatic test_job(input string name, input int job_width, input int job_height,
                          input pattern_e pattern, input int foreground_percent, input int density,
                          input int period, input int job_max_iterations, input int job_threshold,
                          input int job_polarity, input int job_ready);
    bit timed_out;
    bit aborted;
    width = job_width;
    height = job_height;
    row_words = (width + THIN_WORD_WIDTH - 1) / THIN_WORD_WIDTH;
    max_iterations = job_max_iterations;
    threshold = job_threshold;
    polarity = job_polarity;
    ready_percent = job_ready;
    errors.clear();
    make_frame(pattern, foreground_percent, density, period);
    reference_thin();
    if (pattern == PATTERN_EDGES) begin
      $display("  reference removals: %0d at bit 0, %0d at bit 63, %0d at the frame edge",
               removed_at_bit_0, removed_at_bit_63, removed_at_frame_edge);
      if (removed_at_bit_0 == 0 || removed_at_bit_63 == 0 || removed_at_frame_edge == 0) begin
        errors.add("test setup: no removal at a word or frame edge");
      end
    end
    run_job(ABORT_NONE, 0, timed_out, aborted);
    if (timed_out) tally.abandon($sformatf("%s did not finish", name));
    check_job(name, job_ready == 100);
  endtask

  // Abort a job in one kind of pass, then run a job to completion
  task automatic test_abort(input string name, input abort_e kind, input int job_max_iterations,
                            input int delay);
    bit timed_out;
    bit aborted;
    width = 80;
    height = 64;
    row_words = 2;
    max_iterations = job_max_iterations;
    threshold = 128;
    polarity = 0;
    ready_percent = 70;
    errors.clear();
    make_frame(PATTERN_STRIPES, 100, 5, 9);
    reference_thin();
    run_job(kind, delay, timed_out, aborted);
    if (timed_out) tally.abandon($sformatf("%s did not reach its pass", name));
    if (writes_after_abort != 0)
      errors.add($sformatf("%0d store accesses after the abort", writes_after_abort));
    if (status_count != 0) errors.add("status after an abort");
    tally.judge(name, aborted && errors.count == 0, "busy low the cycle after the abort", $sformatf(
                "aborted %0d, %0d errors", aborted, errors.count));
    test_job({name, "_then_job"}, 144, 80, PATTERN_NOISE, 80, 45, 8, 3, 128, 1, 60);
  endtask

  // Reset the unit in pass 4, check it is idle, then run a job to completion
  task automatic test_reset(input string name, input int delay);
    bit idle_ok = 1'b1;
    width = 80;
    height = 64;
    row_words = 2;
    max_iterations = 15;
    threshold = 128;
    polarity = 0;
    ready_percent = 70;
    errors.clear();
    make_frame(PATTERN_STRIPES, 100, 5, 9);
    job_config = '0;
    job_config.thin = 1'b1;
    job_config.width = SIZE_WIDTH'(width);
    job_config.height = SIZE_WIDTH'(height);
    job_config.thin_threshold = PIXEL_WIDTH'(threshold);
    job_config.thin_max_iterations = THIN_ITERATION_WIDTH'(max_iterations);
    drive_pass3(-1);
    repeat (3) @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    repeat (delay) @(negedge clk);
    u_clock.reset(3);
    // Check every output idle after reset
    repeat (2) begin
      if (busy || bin_valid || skel_valid || status_valid) idle_ok = 1'b0;
      @(negedge clk);
    end
    tally.judge(name, idle_ok && errors.count == 0, "idle after a reset in pass 4",
                "output active after reset");
    test_job({name, "_then_job"}, 144, 80, PATTERN_NOISE, 80, 45, 8, 3, 128, 1, 60);
  endtask

  initial begin
    image_random = new(SEED);
    ready_random = new(SEED, 1);
    cycle = 0;
    job_config = '0;
    pass3_start = 1'b0;
    pixel_valid = 1'b0;
    pixel = '0;
    pixel_foreground = 1'b0;
    start = 1'b0;
    abort = 1'b0;
    gap_percent = 0;
    u_clock.reset(4);

    $display("Widths and heights, random prints, always ready");
    test_job("stripes_64x64", 64, 64, PATTERN_STRIPES, 85, 3, 10, 15, 128, 0, 100);
    test_job("stripes_80x80", 80, 80, PATTERN_STRIPES, 85, 5, 9, 15, 128, 0, 100);
    test_job("stripes_144x96", 144, 96, PATTERN_STRIPES, 85, 11, 12, 15, 128, 1, 100);
    test_job("stripes_256x400", 256, 400, PATTERN_STRIPES, 90, 4, 10, 15, 128, 0, 100);
    test_job("noise_64x80", 64, 80, PATTERN_NOISE, 80, 50, 0, 15, 128, 0, 100);
    test_job("noise_80x64", 80, 64, PATTERN_NOISE, 80, 60, 0, 15, 100, 1, 100);
    test_job("noise_144x64", 144, 64, PATTERN_NOISE, 80, 55, 0, 15, 128, 0, 100);
    test_job("noise_256x128", 256, 128, PATTERN_NOISE, 80, 60, 0, 15, 90, 1, 100);

    $display("Iteration limits");
    test_job("max_iter_0_80x80", 80, 80, PATTERN_STRIPES, 85, 5, 9, 0, 128, 0, 100);
    test_job("max_iter_0_256x400", 256, 400, PATTERN_STRIPES, 90, 4, 10, 0, 128, 0, 100);
    test_job("max_iter_1_80x80", 80, 80, PATTERN_STRIPES, 85, 5, 9, 1, 128, 0, 100);
    test_job("max_iter_1_256x400", 256, 400, PATTERN_STRIPES, 90, 4, 10, 1, 128, 0, 100);
    test_job("max_iter_2_144x64", 144, 64, PATTERN_NOISE, 80, 60, 0, 2, 128, 0, 100);
    test_job("wide_blob_256x400_max_15", 256, 400, PATTERN_BLOB, 100, 0, 0, 15, 128, 0, 100);
    test_job("wide_blob_80x80_max_15", 80, 80, PATTERN_ONE, 100, 0, 0, 15, 128, 0, 100);

    $display("Thresholds, polarity and uniform images");
    test_job("threshold_0_polarity_0", 80, 64, PATTERN_NOISE, 80, 50, 0, 15, 0, 0, 100);
    test_job("threshold_255_polarity_1", 80, 64, PATTERN_NOISE, 80, 50, 0, 15, 255, 1, 100);
    test_job("threshold_255_polarity_0", 144, 64, PATTERN_NOISE, 80, 50, 0, 15, 255, 0, 100);
    test_job("threshold_0_polarity_1", 144, 64, PATTERN_NOISE, 80, 50, 0, 15, 0, 1, 100);
    test_job("all_zero_256x64", 256, 64, PATTERN_ZERO, 100, 0, 0, 15, 128, 0, 100);
    test_job("all_one_256x64", 256, 64, PATTERN_ONE, 100, 0, 0, 15, 128, 1, 100);
    test_job("all_one_64x64_max_1", 64, 64, PATTERN_ONE, 100, 0, 0, 1, 128, 0, 100);
    test_job("background_only_144x80", 144, 80, PATTERN_ONE, 0, 0, 0, 15, 128, 0, 100);

    $display("Word and frame edges");
    test_job("edges_64x64", 64, 64, PATTERN_EDGES, 100, 0, 0, 15, 128, 0, 100);
    test_job("edges_80x80", 80, 80, PATTERN_EDGES, 100, 0, 0, 15, 128, 1, 100);
    test_job("edges_144x96", 144, 96, PATTERN_EDGES, 100, 0, 0, 15, 128, 0, 100);
    test_job("edges_256x400", 256, 400, PATTERN_EDGES, 100, 0, 0, 15, 128, 0, 100);

    $display("Stream backpressure and lane gaps");
    gap_percent = 20;
    test_job("ready_50_80x80", 80, 80, PATTERN_STRIPES, 85, 5, 9, 15, 128, 0, 50);
    test_job("ready_30_256x112", 256, 112, PATTERN_NOISE, 80, 55, 0, 15, 128, 0, 30);
    test_job("ready_80_144x64_max_0", 144, 64, PATTERN_NOISE, 80, 55, 0, 0, 128, 1, 80);
    test_job("ready_10_64x64", 64, 64, PATTERN_STRIPES, 85, 3, 7, 15, 128, 1, 10);
    test_job("ready_60_256x400", 256, 400, PATTERN_STRIPES, 90, 4, 10, 15, 128, 0, 60);
    gap_percent = 0;

    $display("Abort in every kind of pass");
    test_abort("abort_pass3", ABORT_PASS3, 15, 3000);
    test_abort("abort_binary_pass", ABORT_BINARY_PASS, 0, 40);
    test_abort("abort_skeleton_only_pass", ABORT_SKELETON_ONLY_PASS, 0, 17);
    test_abort("abort_first_pass", ABORT_FIRST_PASS, 15, 51);
    test_abort("abort_second_subiteration", ABORT_SECOND_SUBITERATION, 15, 3);
    test_abort("abort_later_iteration", ABORT_LATER_ITERATION, 15, 77);
    test_abort("abort_skeleton_pass", ABORT_SKELETON_PASS, 15, 30);

    $display("Reset in pass 4");
    test_reset("reset_in_first_pass", 40);
    test_reset("reset_in_later_pass", 600);

    tally.finish();
  end

endmodule
