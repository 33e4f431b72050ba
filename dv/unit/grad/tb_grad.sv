// Pass 1 gradient sums unit test

module tb_grad;
  import ngb_pkg::*;

  localparam int SEED = 5;
  localparam int WATCHDOG_CYCLES = 100000;
  localparam int PASS1_MARGIN = 100;
  localparam int SLOW_READY_PERIOD = 150;

  typedef enum int {
    FRAME_RANDOM,
    FRAME_CHECKER,
    FRAME_STRIPES,
    FRAME_FLAT,
    FRAME_EDGES
  } frame_e;

  // Expected values from the project's C model
  import ngb_model_dpi_pkg::*;
  import ngb_unit_pkg::*;

  logic clk;
  logic rst_n;
  logic start;
  logic abort;
  job_config_t job_config;
  logic busy;
  logic tile_valid;
  tile_request_t tile_request;
  logic tile_response_valid;
  logic [FBUF_BANKS-1:0][FBUF_DATA_WIDTH-1:0] tile_data;
  logic sums_valid;
  block_sums_t sums;
  logic sums_ready;

  ngb_unit_clock u_clock (
      .o_clk  (clk),
      .o_rst_n(rst_n)
  );

  ngb_grad u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_start       (start),
      .i_abort       (abort),
      .i_config      (job_config),
      .o_busy        (busy),
      .o_tile_valid  (tile_valid),
      .o_tile_request(tile_request),
      .i_tile_valid  (tile_response_valid),
      .i_tile_data   (tile_data),
      .o_sums_valid  (sums_valid),
      .o_sums        (sums),
      .i_sums_ready  (sums_ready)
  );

  // Frame and stimulus modes
  logic [7:0] frame[MAX_FRAME_HEIGHT][MAX_FRAME_WIDTH];
  byte unsigned frame_bytes[MAX_FRAME_WIDTH * MAX_FRAME_HEIGHT];
  longint expected_sums[MAX_BLOCKS][5];
  int frame_width;
  int frame_height;
  int block_count;
  bit random_ready;
  bit slow_ready;

  int cycle;
  ngb_unit_errors errors = new();
  int blocks_seen;
  ngb_unit_tally tally = new("grad");

  always @(posedge clk) cycle <= cycle + 1;

  // Tile port model, TILE_LATENCY cycles from request to data, rows clamped to the frame
  logic [TILE_LATENCY-1:0] model_valid;
  logic [FBUF_BANKS-1:0][FBUF_DATA_WIDTH-1:0] model_data[TILE_LATENCY];

  always @(posedge clk) begin
    model_valid[0] <= tile_valid;
    if (tile_valid) begin
      for (int lane = 0; lane < FBUF_BANKS; lane++) begin
        int row;
        row = int'(tile_request.first_row) + lane;
        row = row < 0 ? 0 : (row > frame_height - 1 ? frame_height - 1 : row);
        for (int col = 0; col < PIXELS_PER_WORD; col++) begin
          model_data[0][lane][8*col+:8] <=
              frame[row][PIXELS_PER_WORD*int'(tile_request.col_word)+col];
        end
      end
    end else begin
      model_data[0] <= {FBUF_BANKS{64'hDEAD_BEEF_0BAD_F00D}};
    end
    for (int stage = 1; stage < TILE_LATENCY; stage++) begin
      model_valid[stage] <= model_valid[stage-1];
      model_data[stage]  <= model_data[stage-1];
    end
  end

  assign tile_response_valid = model_valid[TILE_LATENCY-1];
  assign tile_data = model_data[TILE_LATENCY-1];

  // Take sums always, at random, or once in SLOW_READY_PERIOD cycles
  always_ff @(negedge clk) begin
    if (slow_ready) begin
      sums_ready <= (cycle % SLOW_READY_PERIOD) == 0;
    end else begin
      sums_ready <= random_ready ? 1'($urandom_range(3) == 0) : 1'b1;
    end
  end

  // Check each block's sums in raster order
  always @(posedge clk) begin
    if (rst_n && sums_valid && sums_ready) begin
      longint expected[5];
      longint seen[5];
      if (blocks_seen >= block_count) begin
        errors.add_at(longint'(cycle), "sums beyond the last block");
      end else begin
        seen[0] = longint'(sums.gxx);
        seen[1] = longint'(sums.gyy);
        seen[2] = longint'(sums.gxy);
        seen[3] = longint'(sums.pixel_sum);
        seen[4] = longint'(sums.square_sum);
        for (int k = 0; k < 5; k++) begin
          expected[k] = expected_sums[blocks_seen][k];
          if (seen[k] != expected[k]) begin
            errors.add_at(
                longint'(cycle), $sformatf(
                "block %0d sum %0d is %0d expected %0d", blocks_seen, k, seen[k], expected[k]));
          end
        end
      end
      blocks_seen++;
    end
  end

  // Fill the frame with a pattern
  task automatic make_frame(input frame_e pattern);
    int period;
    period = 3 + $urandom_range(9);
    for (int y = 0; y < frame_height; y++) begin
      for (int x = 0; x < frame_width; x++) begin
        case (pattern)
          FRAME_CHECKER: frame[y][x] = ((x + y) % 2 == 0) ? 8'd255 : 8'd0;
          FRAME_STRIPES: frame[y][x] = (((x + 2 * y) / period) % 2 == 0) ? 8'd230 : 8'd20;
          FRAME_FLAT: frame[y][x] = 8'd77;
          FRAME_EDGES:
          frame[y][x] = (x == 0 || y == 0 || x == frame_width - 1 ||
                                      y == frame_height - 1) ? 8'd255 : 8'($urandom_range(40));
          default: frame[y][x] = 8'($urandom);
        endcase
        frame_bytes[y*frame_width+x] = frame[y][x];
      end
    end
    for (int b = 0; b < block_count; b++) begin
      int unsigned gxx;
      int unsigned gyy;
      int gxy;
      int unsigned pixel_sum;
      int unsigned square_sum;
      ngb_dpi_block_sums(frame_bytes, frame_width, frame_height, b / (frame_width / 16),
                         b % (frame_width / 16), gxx, gyy, gxy, pixel_sum, square_sum);
      expected_sums[b][0] = longint'(gxx);
      expected_sums[b][1] = longint'(gyy);
      expected_sums[b][2] = longint'(gxy);
      expected_sums[b][3] = longint'(pixel_sum);
      expected_sums[b][4] = longint'(square_sum);
    end
  endtask

  // Run one frame and compare every block
  task automatic run_frame(input string name, input int width, input int height,
                           input frame_e pattern, input bit ready_random, input bit check_budget);
    int start_cycle;
    int cycles;
    frame_width  = width;
    frame_height = height;
    block_count  = (width / 16) * (height / 16);
    random_ready = ready_random;
    errors.clear();
    blocks_seen = 0;
    make_frame(pattern);
    job_config = '0;
    job_config.width = SIZE_WIDTH'(width);
    job_config.height = SIZE_WIDTH'(height);
    @(negedge clk);
    start = 1'b1;
    start_cycle = cycle;
    @(negedge clk);
    start = 1'b0;
    while (busy && cycle - start_cycle < WATCHDOG_CYCLES) @(negedge clk);
    cycles = cycle - start_cycle;
    if (busy) begin
      errors.add_at(longint'(cycle), "watchdog expired");
    end
    if (blocks_seen != block_count) begin
      errors.add_at(longint'(cycle), $sformatf("%0d blocks for %0d", blocks_seen, block_count));
    end
    if (check_budget && cycles > width * height / 4 + PASS1_MARGIN) begin
      errors.add_at(longint'(cycle), $sformatf(
                    "%0d cycles over the budget of %0d", cycles, width * height / 4 + PASS1_MARGIN
                    ));
    end
    tally.judge(name, errors.count == 0, $sformatf(
                "%0dx%0d, %0d cycles (W*H/4 = %0d)", width, height, cycles, width * height / 4),
                $sformatf("%0d errors", errors.count));
  endtask

  // Abort in mid-frame and check that the unit goes idle
  task automatic run_abort();
    int abort_errors;
    abort_errors = 0;
    frame_width  = 64;
    frame_height = 64;
    block_count  = 16;
    random_ready = 1'b0;
    errors.clear();
    blocks_seen = 0;
    make_frame(FRAME_RANDOM);
    job_config.width  = SIZE_WIDTH'(64);
    job_config.height = SIZE_WIDTH'(64);
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    repeat (300 + $urandom_range(300)) @(negedge clk);
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;
    @(negedge clk);
    for (int i = 0; i < 20; i++) begin
      if (busy || sums_valid || tile_valid) begin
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
    job_config = '0;
    block_count = 0;
    frame_width = 64;
    frame_height = 64;
    random_ready = 1'b0;
    slow_ready = 1'b0;

    u_clock.reset(4);

    $display("grad: frames");
    run_frame("random 64x64", 64, 64, FRAME_RANDOM, 1'b0, 1'b1);
    run_frame("checker 64x64", 64, 64, FRAME_CHECKER, 1'b1, 1'b0);
    run_frame("edges 80x48", 80, 48, FRAME_EDGES, 1'b1, 1'b0);
    run_frame("stripes 96x112", 96, 112, FRAME_STRIPES, 1'b1, 1'b0);
    run_frame("flat 64x80", 64, 80, FRAME_FLAT, 1'b0, 1'b1);
    run_frame("random 256x64", 256, 64, FRAME_RANDOM, 1'b1, 1'b0);
    run_frame("checker 64x400", 64, 400, FRAME_CHECKER, 1'b0, 1'b1);

    $display("grad: sums taken slower than blocks arrive");
    slow_ready = 1'b1;
    run_frame("random 64x64, slow sums", 64, 64, FRAME_RANDOM, 1'b0, 1'b0);
    run_frame("stripes 128x48, slow sums", 128, 48, FRAME_STRIPES, 1'b0, 1'b0);
    slow_ready = 1'b0;

    $display("grad: abort and restart");
    run_abort();
    run_frame("random after abort 112x64", 112, 64, FRAME_RANDOM, 1'b1, 1'b0);

    $display("grad: pass 1 budget at 256x400");
    run_frame("random 256x400", 256, 400, FRAME_RANDOM, 1'b0, 1'b1);
    run_frame("checker 256x400", 256, 400, FRAME_CHECKER, 1'b0, 1'b1);

    tally.finish();
  end

endmodule
