// Frequency unit test

module tb_freq;

  import ngb_pkg::*;
  import ngb_unit_pkg::*;

  import "DPI-C" function void freq_reference_size(
    input int frame_width,
    input int frame_height
  );
  import "DPI-C" function void freq_reference_pixel(
    input int y,
    input int x,
    input int value
  );
  import "DPI-C" function void freq_reference_block(
    input int block_row,
    input int block_col,
    input int is_foreground,
    input int bin
  );
  import "DPI-C" function void freq_reference_run(input int default_bin);
  import "DPI-C" function int freq_reference_pass2_valid(
    input int block_row,
    input int block_col
  );
  import "DPI-C" function int freq_reference_pass2_bin(
    input int block_row,
    input int block_col
  );
  import "DPI-C" function int freq_reference_peaks(
    input int block_row,
    input int block_col
  );
  import "DPI-C" function int freq_reference_final(
    input int block_row,
    input int block_col
  );
  import "DPI-C" function int freq_reference_clamped();
  import "DPI-C" function int freq_reference_filled_at(
    input int block_row,
    input int block_col
  );

  localparam int SEED = 7;
  localparam int WATCHDOG_CYCLES = 120000;
  localparam int PASS2_BUDGET = 53000;
  localparam int FILL_IN_BUDGET = 2000;
  localparam int MAX_REPORTS = 8;
  localparam real PI = 3.14159265358979;
  localparam int FILLED_DEFAULT = 5;

  logic clk;
  logic rst_n;
  phase_e phase;
  job_config_t job;

  // Frame-buffer write port
  logic fbuf_write_valid;
  logic [ROW_WIDTH-1:0] fbuf_write_row;
  logic [COL_WORD_WIDTH-1:0] fbuf_write_col_word;
  logic [FBUF_DATA_WIDTH-1:0] fbuf_write_data;
  logic tile_response_valid;
  logic [FBUF_BANKS-1:0][FBUF_DATA_WIDTH-1:0] tile_data;

  // Gather port
  logic gather_valid;
  gather_sample_t [GATHER_SAMPLES-1:0] gather_samples;
  logic [GATHER_TAG_WIDTH-1:0] gather_tag;
  logic gather_ready;
  logic gather_response_valid;
  logic [GATHER_SAMPLES-1:0][PIXEL_WIDTH-1:0] gather_pixels;
  logic [GATHER_TAG_WIDTH-1:0] gather_response_tag;

  // Block map
  logic [BMAP_CLIENTS-1:0] bmap_valid;
  bmap_request_t [BMAP_CLIENTS-1:0] bmap_request;
  logic [BMAP_CLIENTS-1:0] bmap_grant;
  logic [BMAP_CLIENTS-1:0] bmap_read_valid;
  logic [RECORD_WIDTH-1:0] bmap_read_data;

  // Unit control
  logic start;
  logic abort;
  logic busy;
  logic fill_in;

  ngb_unit_clock u_clock (
      .o_clk  (clk),
      .o_rst_n(rst_n)
  );

  ngb_fbuf u_fbuf (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_height        (job.height),
      .i_write_valid   (fbuf_write_valid),
      .i_write_row     (fbuf_write_row),
      .i_write_col_word(fbuf_write_col_word),
      .i_write_data    (fbuf_write_data),
      .i_tile_valid    (1'b0),
      .i_tile_request  ('0),
      .o_tile_valid    (tile_response_valid),
      .o_tile_data     (tile_data),
      .i_gather_valid  (gather_valid),
      .i_gather_samples(gather_samples),
      .i_gather_tag    (gather_tag),
      .o_gather_ready  (gather_ready),
      .o_gather_valid  (gather_response_valid),
      .o_gather_pixels (gather_pixels),
      .o_gather_tag    (gather_response_tag)
  );

  ngb_bmap u_bmap (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_phase     (phase),
      .i_valid     (bmap_valid),
      .i_request   (bmap_request),
      .o_grant     (bmap_grant),
      .o_read_valid(bmap_read_valid),
      .o_read_data (bmap_read_data)
  );

  ngb_freq u_freq (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_start          (start),
      .i_abort          (abort),
      .i_config         (job),
      .o_busy           (busy),
      .o_fill_in        (fill_in),
      .o_gather_valid   (gather_valid),
      .o_gather_samples (gather_samples),
      .o_gather_tag     (gather_tag),
      .i_gather_ready   (gather_ready),
      .i_gather_valid   (gather_response_valid),
      .i_gather_pixels  (gather_pixels),
      .i_gather_tag     (gather_response_tag),
      .o_bmap_valid     (bmap_valid[BMAP_FREQ]),
      .o_bmap_request   (bmap_request[BMAP_FREQ]),
      .i_bmap_grant     (bmap_grant[BMAP_FREQ]),
      .i_bmap_read_valid(bmap_read_valid[BMAP_FREQ]),
      .i_bmap_read_data (bmap_read_data)
  );

  // Test inputs
  byte unsigned frame[MAX_FRAME_HEIGHT][MAX_FRAME_WIDTH];
  bit foreground[MAX_BLOCKS_Y][MAX_BLOCKS_X];
  int orientation[MAX_BLOCKS_Y][MAX_BLOCKS_X];
  logic [RECORD_WIDTH-1:0] record[MAX_BLOCKS_Y][MAX_BLOCKS_X];

  int width;
  int height;
  ngb_unit_tally tally = new("frequency");
  ngb_unit_errors reports = new("error", MAX_REPORTS);

  // Coverage of the reference outcomes
  int covered_two_peaks;
  int covered_no_peak_frames;
  int covered_filled[FILLED_DEFAULT+1];
  int covered_bins[8];
  int bins_missing;
  int covered_clamped;

  // Measured figures
  int pass2_cycles;
  int fill_in_cycles;
  int conflict_cycles;

  function automatic int block_cols();
    return width / BLOCK_SIZE;
  endfunction

  function automatic int block_rows();
    return height / BLOCK_SIZE;
  endfunction

  // Build frames
  function automatic void set_size(input int frame_width, input int frame_height);
    width  = frame_width;
    height = frame_height;
    for (int br = 0; br < MAX_BLOCKS_Y; br++) begin
      for (int bc = 0; bc < MAX_BLOCKS_X; bc++) begin
        foreground[br][bc]  = 1'b0;
        orientation[br][bc] = 0;
      end
    end
  endfunction

  function automatic int stripe_value(input int y, input int x, input real angle_bin,
                                      input real period, input real offset, input int amplitude);
    real angle;
    real distance;
    angle = angle_bin * 11.25 * PI / 180.0;
    distance = x * $sin(angle) - y * $cos(angle);
    return 128 + int'($floor(amplitude * $cos(2.0 * PI * distance / period + offset)));
  endfunction

  function automatic void fill_stripes(input int bin, input real period, input int noise);
    real offset;
    offset = real'($urandom_range(0, 628)) / 100.0;
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        int value;
        value = stripe_value(y, x, bin, period, offset, 90);
        if (noise > 0) begin
          value = value + $urandom_range(0, 2 * noise) - noise;
        end
        frame[y][x] = byte'(value < 0 ? 0 : (value > 255 ? 255 : value));
      end
    end
  endfunction

  function automatic void fill_flat_blocks(input int first_row, input int first_col, input int rows,
                                           input int cols, input int value);
    for (int y = first_row * BLOCK_SIZE; y < (first_row + rows) * BLOCK_SIZE; y++) begin
      for (int x = first_col * BLOCK_SIZE; x < (first_col + cols) * BLOCK_SIZE; x++) begin
        if (y < height && x < width) begin
          frame[y][x] = byte'(value);
        end
      end
    end
  endfunction

  function automatic void set_blocks(input int bin, input int foreground_percent);
    for (int br = 0; br < block_rows(); br++) begin
      for (int bc = 0; bc < block_cols(); bc++) begin
        foreground[br][bc]  = $urandom_range(0, 99) < foreground_percent;
        orientation[br][bc] = bin < 0 ? $urandom_range(0, 15) : bin;
      end
    end
  endfunction

  // Load the frame buffer through its write port
  task automatic load_frame();
    phase = PHASE_FILL;
    for (int y = 0; y < height; y++) begin
      for (int word = 0; word < width / PIXELS_PER_WORD; word++) begin
        @(negedge clk);
        fbuf_write_valid    = 1'b1;
        fbuf_write_row      = ROW_WIDTH'(y);
        fbuf_write_col_word = COL_WORD_WIDTH'(word);
        for (int lane = 0; lane < PIXELS_PER_WORD; lane++) begin
          fbuf_write_data[lane*PIXEL_WIDTH+:PIXEL_WIDTH] = frame[y][word*PIXELS_PER_WORD+lane];
        end
      end
    end
    @(negedge clk);
    fbuf_write_valid = 1'b0;
  endtask

  // Write every record through the orient client
  task automatic load_records();
    phase = PHASE_PASS1;
    for (int br = 0; br < block_rows(); br++) begin
      for (int bc = 0; bc < block_cols(); bc++) begin
        block_record_t value;
        value = block_record_t'($urandom());
        value.foreground = foreground[br][bc];
        value.orientation = ORIENT_BIN_WIDTH'(orientation[br][bc]);
        record[br][bc] = value;
        @(negedge clk);
        bmap_valid[BMAP_ORIENT] = 1'b1;
        bmap_request[BMAP_ORIENT].write = 1'b1;
        bmap_request[BMAP_ORIENT].address = BLOCK_INDEX_WIDTH'(br * block_cols() + bc);
        bmap_request[BMAP_ORIENT].write_data = value;
        bmap_request[BMAP_ORIENT].write_mask = '1;
      end
    end
    @(negedge clk);
    bmap_valid[BMAP_ORIENT] = 1'b0;
    phase = PHASE_IDLE;
  endtask

  // Hand the same inputs to the reference
  task automatic run_reference(input int default_bin);
    freq_reference_size(width, height);
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        freq_reference_pixel(y, x, int'(frame[y][x]));
      end
    end
    for (int br = 0; br < block_rows(); br++) begin
      for (int bc = 0; bc < block_cols(); bc++) begin
        freq_reference_block(br, bc, int'(foreground[br][bc]), orientation[br][bc]);
      end
    end
    freq_reference_run(default_bin);
  endtask

  // Compare the pass 2 map with the reference
  function automatic int check_pass2();
    int errors;
    errors = 0;
    for (int br = 0; br < block_rows(); br++) begin
      for (int bc = 0; bc < block_cols(); bc++) begin
        logic seen_foreground;
        logic seen_valid;
        int   seen_bin;
        int   expected_valid;
        int   expected_bin;
        seen_foreground = u_freq.u_fill.map_r[br][bc].foreground;
        seen_valid = u_freq.u_fill.map_r[br][bc].valid;
        seen_bin = int'(u_freq.u_fill.map_r[br][bc].bin);
        expected_valid = freq_reference_pass2_valid(br, bc);
        expected_bin = freq_reference_pass2_bin(br, bc);
        if (seen_foreground !== foreground[br][bc] || int'(seen_valid) != expected_valid ||
            (expected_valid != 0 && seen_bin != expected_bin)) begin
          errors++;
          reports.add($sformatf(
                      {
                        "pass 2 block (%0d,%0d) bin %0d: seen fg %0d valid %0d bin %0d, ",
                        "expected fg %0d valid %0d bin %0d peaks %0d"
                      },
                      br,
                      bc,
                      orientation[br][bc],
                      seen_foreground,
                      seen_valid,
                      seen_bin,
                      foreground[br][bc],
                      expected_valid,
                      expected_bin,
                      freq_reference_peaks(
                          br, bc
                      )
                      ));
        end
      end
    end
    return errors;
  endfunction

  // Configure the job and load its frame and records
  task automatic load_case(input int default_bin);
    reports.clear();
    job = '0;
    job.width = SIZE_WIDTH'(width);
    job.height = SIZE_WIDTH'(height);
    job.default_frequency = FREQ_BIN_WIDTH'(default_bin);
    load_frame();
    load_records();
  endtask

  task automatic start_pass2();
    @(negedge clk);
    phase = PHASE_PASS2;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
  endtask

  // Start the unit and follow its phases
  task automatic run_freq(output int errors);
    int cycles;
    errors = 0;
    cycles = 0;
    conflict_cycles = 0;
    start_pass2();
    if (!busy) begin
      errors++;
      reports.add("busy low after start");
    end
    cycles = 1;
    while (!fill_in && cycles < WATCHDOG_CYCLES) begin
      if (gather_valid && !gather_ready) begin
        conflict_cycles++;
      end
      @(negedge clk);
      cycles++;
    end
    pass2_cycles = cycles;
    if (!fill_in) begin
      errors++;
      reports.add("watchdog: pass 2 did not end");
      return;
    end
    errors += check_pass2();
    phase  = PHASE_FILLIN;
    cycles = 0;
    while (busy && cycles < WATCHDOG_CYCLES) begin
      @(negedge clk);
      cycles++;
      if (busy != fill_in) begin
        errors++;
        reports.add("fill-in flag and busy differ in the fill-in");
      end
    end
    fill_in_cycles = cycles;
    if (busy) begin
      errors++;
      reports.add("watchdog: fill-in did not end");
    end
    phase = PHASE_IDLE;
  endtask

  // Read every record back through the write DMA client
  task automatic check_records(output int errors);
    int total;
    errors = 0;
    total  = block_rows() * block_cols();
    phase  = PHASE_DRAIN;
    for (int index = 0; index <= total; index++) begin
      @(negedge clk);
      if (index > 0) begin
        int br;
        int bc;
        logic [RECORD_WIDTH-1:0] expected;
        br = (index - 1) / block_cols();
        bc = (index - 1) % block_cols();
        expected = record[br][bc];
        expected[6:4] = FREQ_BIN_WIDTH'(freq_reference_final(br, bc));
        if (!bmap_read_valid[BMAP_WDMA] || bmap_read_data !== expected) begin
          errors++;
          reports.add($sformatf(
                      "record (%0d,%0d): seen %08h valid %0d, expected %08h",
                      br,
                      bc,
                      bmap_read_data,
                      bmap_read_valid[BMAP_WDMA],
                      expected
                      ));
        end
      end
      bmap_valid[BMAP_WDMA] = index < total;
      bmap_request[BMAP_WDMA].write = 1'b0;
      bmap_request[BMAP_WDMA].address = BLOCK_INDEX_WIDTH'(index);
    end
    @(negedge clk);
    bmap_valid[BMAP_WDMA] = 1'b0;
    phase = PHASE_IDLE;
  endtask

  // Record which reference outcomes a case reached
  function automatic void collect_coverage();
    int frame_peaks;
    frame_peaks = 0;
    for (int br = 0; br < block_rows(); br++) begin
      for (int bc = 0; bc < block_cols(); bc++) begin
        if (foreground[br][bc]) begin
          int peaks;
          peaks = freq_reference_peaks(br, bc);
          frame_peaks += peaks;
          if (freq_reference_pass2_valid(br, bc) != 0) begin
            covered_bins[freq_reference_pass2_bin(br, bc)]++;
            if (peaks == 2) begin
              covered_two_peaks++;
            end
          end
          covered_filled[freq_reference_filled_at(br, bc)]++;
        end
      end
    end
    covered_clamped += freq_reference_clamped();
    if (frame_peaks == 0) begin
      covered_no_peak_frames++;
    end
  endfunction

  // Run one case end to end
  task automatic run_case(input string name, input int default_bin);
    int errors;
    int record_errors;
    load_case(default_bin);
    run_reference(default_bin);
    run_freq(errors);
    check_records(record_errors);
    errors += record_errors;
    collect_coverage();
    tally.judge(name, errors == 0, $sformatf(
                "%0dx%0d, pass 2 %0d cycles, %0d conflict cycles, fill-in %0d cycles",
                width,
                height,
                pass2_cycles,
                conflict_cycles,
                fill_in_cycles
                ), $sformatf("%0d errors", errors));
  endtask

  // Abort in the middle, then run the same case again
  task automatic run_abort_case(input string name, input int abort_cycle);
    int errors;
    errors = 0;
    load_case(2);
    start_pass2();
    repeat (abort_cycle) @(negedge clk);
    abort = 1'b1;
    phase = PHASE_ABORT;
    @(negedge clk);
    abort = 1'b0;
    @(negedge clk);
    if (busy || gather_valid || bmap_valid[BMAP_FREQ] || fill_in) begin
      errors++;
      reports.add("not idle 2 cycles after abort");
    end
    phase = PHASE_IDLE;
    repeat (5) @(negedge clk);
    tally.judge(name, errors == 0, $sformatf("idle after abort at cycle %0d", abort_cycle),
                $sformatf("%0d errors", errors));
    run_case({name, " rerun"}, 2);
  endtask

  // Reset in the middle of pass 2 or the fill-in, then run the same case again
  task automatic run_reset_case(input string name, input int reset_cycle, input bit in_fill_in);
    int errors;
    int cycles;
    errors = 0;
    load_case(6);
    start_pass2();
    cycles = 0;
    if (in_fill_in) begin
      while (!fill_in && cycles < WATCHDOG_CYCLES) begin
        @(negedge clk);
        cycles++;
      end
      phase = PHASE_FILLIN;
    end
    repeat (reset_cycle) @(negedge clk);
    u_clock.assert_reset();
    phase = PHASE_IDLE;
    repeat (4) @(negedge clk);
    if (busy || gather_valid || bmap_valid[BMAP_FREQ] || fill_in) begin
      errors++;
      reports.add("not idle in reset");
    end
    u_clock.release_reset();
    repeat (3) @(negedge clk);
    if (busy || gather_valid || bmap_valid[BMAP_FREQ] || fill_in || gather_response_valid) begin
      errors++;
      reports.add("not idle after reset");
    end
    tally.judge(name, errors == 0, $sformatf("idle after reset at cycle %0d", reset_cycle),
                $sformatf("%0d errors", errors));
    run_case({name, " rerun"}, 1);
  endtask

  initial begin
    void'($urandom(SEED));
    covered_two_peaks = 0;
    covered_no_peak_frames = 0;
    covered_clamped = 0;
    foreach (covered_filled[index]) covered_filled[index] = 0;
    foreach (covered_bins[index]) covered_bins[index] = 0;
    phase = PHASE_IDLE;
    job = '0;
    start = 1'b0;
    abort = 1'b0;
    fbuf_write_valid = 1'b0;
    fbuf_write_row = '0;
    fbuf_write_col_word = '0;
    fbuf_write_data = '0;
    bmap_valid = '0;
    bmap_request = '0;

    u_clock.reset(5);

    // Stripes of periods 5, 10 and 15 at every bin
    $display("stripes at every bin");
    for (int bin = 0; bin < 16; bin++) begin
      for (int step = 0; step < 3; step++) begin
        int period;
        period = 5 * (step + 1);
        set_size(64 + 16 * (bin % 3), 64 + 16 * (step % 2));
        set_blocks(bin, 100);
        fill_stripes(bin, real'(period), 0);
        run_case($sformatf("stripes bin %0d period %0d", bin, period), 0);
      end
    end

    // Long periods that leave two peaks
    $display("two peaks");
    for (int bin = 0; bin < 16; bin += 5) begin
      set_size(96, 96);
      set_blocks(bin, 100);
      fill_stripes(bin, 13.5, 3);
      run_case($sformatf("two peaks bin %0d", bin), 1);
    end

    // A flat print has no peak anywhere
    $display("no peaks");
    set_size(128, 96);
    set_blocks(-1, 100);
    fill_flat_blocks(0, 0, block_rows(), block_cols(), 77);
    run_case("no peaks", 5);

    // Fill-in from valid neighbours
    $display("fill-in");
    set_size(128, 128);
    set_blocks(2, 100);
    fill_stripes(2, 8.0, 0);
    fill_flat_blocks(3, 3, 1, 1, 128);
    run_case("one failed block", 6);

    set_size(256, 256);
    set_blocks(13, 100);
    fill_stripes(13, 11.0, 2);
    fill_flat_blocks(2, 2, 5, 5, 128);
    fill_flat_blocks(4, 9, 1, 6, 128);
    run_case("failed 5x5 region", 3);

    set_size(192, 208);
    set_blocks(6, 100);
    fill_stripes(6, 7.0, 0);
    fill_flat_blocks(1, 1, 11, 11, 128);
    run_case("failed 11x11 region with default", 7);

    // Mixed periods around a hole
    set_size(160, 160);
    set_blocks(0, 100);
    for (int y = 0; y < height; y++) begin
      for (int x = 0; x < width; x++) begin
        frame[y][x] = byte'(stripe_value(y, x, 0.0, 5.0 + real'(x) / 16.0, 0.0, 80));
      end
    end
    fill_flat_blocks(3, 3, 4, 4, 128);
    run_case("mixed periods around a hole", 4);

    // Random sizes, masks, bins and noise
    $display("random");
    for (int trial = 0; trial < 12; trial++) begin
      set_size(64 + 16 * $urandom_range(0, 12), 64 + 16 * $urandom_range(0, 21));
      set_blocks(-1, $urandom_range(40, 100));
      fill_stripes($urandom_range(0, 15), 5.0 + real'($urandom_range(0, 1000)) / 100.0, 20);
      if (trial % 3 == 0) begin
        for (int y = 0; y < height; y++) begin
          for (int x = 0; x < width; x++) begin
            frame[y][x] = byte'($urandom_range(0, 255));
          end
        end
      end
      run_case($sformatf("random %0d", trial), $urandom_range(0, 7));
    end

    // Abort and rerun
    $display("abort");
    set_size(96, 80);
    set_blocks(-1, 80);
    fill_stripes(9, 9.0, 5);
    run_abort_case("abort in pass 2", 300);
    run_abort_case("abort early", 1);

    // Reset under traffic
    $display("reset");
    run_reset_case("reset in pass 2", 700, 1'b0);
    run_reset_case("reset in the fill-in writes", 120, 1'b1);

    // Full frame budgets at every bin
    $display("full frame at every bin");
    for (int bin = 0; bin < 16; bin++) begin
      set_size(MAX_FRAME_WIDTH, MAX_FRAME_HEIGHT);
      set_blocks(bin, 100);
      fill_stripes(bin, 10.0, 4);
      run_case($sformatf("full frame bin %0d", bin), 0);
      $display("  bin %0d: %0d cycles per block, %0d conflict cycles", bin,
               pass2_cycles / MAX_BLOCKS, conflict_cycles);
      if (pass2_cycles > PASS2_BUDGET || fill_in_cycles > FILL_IN_BUDGET) begin
        tally.judge($sformatf("budget bin %0d", bin), 1'b0, "", $sformatf(
                    "pass 2 %0d of %0d, fill-in %0d of %0d",
                    pass2_cycles,
                    PASS2_BUDGET,
                    fill_in_cycles,
                    FILL_IN_BUDGET
                    ));
      end
    end

    // Check that the cases reached their purpose
    bins_missing = 0;
    foreach (covered_bins[bin]) begin
      if (covered_bins[bin] == 0) begin
        bins_missing++;
      end
    end
    $display("coverage: %0d blocks with two peaks, %0d frames without peaks", covered_two_peaks,
             covered_no_peak_frames);
    for (int bin = 0; bin < 8; bin++) begin
      $display("coverage: %0d blocks measured at bin %0d", covered_bins[bin], bin);
    end
    for (int iteration = 1; iteration < FILLED_DEFAULT; iteration++) begin
      $display("coverage: %0d blocks filled in iteration %0d", covered_filled[iteration],
               iteration);
    end
    $display("coverage: %0d blocks given the default bin", covered_filled[FILLED_DEFAULT]);
    $display("coverage: %0d samples clamped to the frame edge", covered_clamped);
    tally.judge("coverage",
                !(covered_two_peaks == 0 || covered_no_peak_frames == 0 ||
                              covered_filled[1] == 0 || covered_filled[2] == 0 ||
                              covered_filled[3] == 0 || covered_filled[FILLED_DEFAULT] == 0 ||
                              covered_clamped == 0 || bins_missing != 0),
                "", "a case missed its purpose");
    tally.finish();
  end

endmodule
