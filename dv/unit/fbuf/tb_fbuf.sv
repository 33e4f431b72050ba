// Frame buffer unit test

module tb_fbuf;

  import ngb_pkg::*;
  import ngb_unit_pkg::*;

  localparam int SEED = 11;
  localparam int TILE_REQUESTS = 4000;
  localparam int GATHER_REQUESTS = 6000;
  localparam int WATCHDOG_CYCLES = 100000;
  localparam int MAX_REPORTS = 8;

  typedef struct {
    logic [GATHER_TAG_WIDTH-1:0]                tag;
    logic [GATHER_SAMPLES-1:0][PIXEL_WIDTH-1:0] pixels;
  } response_t;

  logic clk;
  logic rst_n;
  logic [SIZE_WIDTH-1:0] height;

  logic write_valid;
  logic [ROW_WIDTH-1:0] write_row;
  logic [COL_WORD_WIDTH-1:0] write_col_word;
  logic [FBUF_DATA_WIDTH-1:0] write_data;
  logic tile_valid;
  tile_request_t tile_request;
  logic tile_response_valid;
  logic [FBUF_BANKS-1:0][FBUF_DATA_WIDTH-1:0] tile_data;
  logic gather_valid;
  gather_sample_t [GATHER_SAMPLES-1:0] gather_samples;
  logic [GATHER_TAG_WIDTH-1:0] gather_tag;
  logic gather_ready;
  logic gather_response_valid;
  logic [GATHER_SAMPLES-1:0][PIXEL_WIDTH-1:0] gather_pixels;
  logic [GATHER_TAG_WIDTH-1:0] gather_response_tag;

  ngb_unit_clock u_clock (
      .o_clk  (clk),
      .o_rst_n(rst_n)
  );

  ngb_fbuf u_fbuf (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_height        (height),
      .i_write_valid   (write_valid),
      .i_write_row     (write_row),
      .i_write_col_word(write_col_word),
      .i_write_data    (write_data),
      .i_tile_valid    (tile_valid),
      .i_tile_request  (tile_request),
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

  byte unsigned frame[MAX_FRAME_HEIGHT][MAX_FRAME_WIDTH];
  int width;
  ngb_unit_tally tally = new("frame buffer");
  ngb_unit_errors errors = new("error", MAX_REPORTS);
  response_t expected_responses[$];

  function automatic int clamp(input int value, input int low, input int high);
    return value < low ? low : (value > high ? high : value);
  endfunction

  function automatic void finish_step(input string name, input string detail);
    tally.judge(name, errors.count == 0, detail, $sformatf("%0d errors", errors.count));
    errors.clear();
  endfunction

  // Write a random frame through the write port
  task automatic load_frame(input int frame_width, input int frame_height);
    width  = frame_width;
    height = SIZE_WIDTH'(frame_height);
    for (int y = 0; y < frame_height; y++) begin
      for (int word = 0; word < width / PIXELS_PER_WORD; word++) begin
        @(negedge clk);
        write_valid    = 1'b1;
        write_row      = ROW_WIDTH'(y);
        write_col_word = COL_WORD_WIDTH'(word);
        for (int lane = 0; lane < PIXELS_PER_WORD; lane++) begin
          frame[y][word*PIXELS_PER_WORD+lane] = byte'($urandom());
          write_data[lane*PIXEL_WIDTH+:PIXEL_WIDTH] = frame[y][word*PIXELS_PER_WORD+lane];
        end
      end
    end
    @(negedge clk);
    write_valid = 1'b0;
  endtask

  // Issue a tile request every cycle and check each response
  task automatic run_tiles(input int count);
    tile_request_t previous;
    logic previous_valid;
    previous_valid = 1'b0;
    previous = '0;
    for (int request = 0; request <= count; request++) begin
      @(negedge clk);
      if (previous_valid) begin
        if (!tile_response_valid) begin
          errors.add("tile response missing");
        end
        for (int lane = 0; lane < FBUF_BANKS; lane++) begin
          int row;
          logic [FBUF_DATA_WIDTH-1:0] expected;
          row = clamp(int'(previous.first_row) + lane, 0, int'(height) - 1);
          for (int pixel = 0; pixel < PIXELS_PER_WORD; pixel++) begin
            expected[pixel*PIXEL_WIDTH+:PIXEL_WIDTH] =
                frame[row][int'(previous.col_word)*PIXELS_PER_WORD+pixel];
          end
          if (tile_data[lane] !== expected) begin
            errors.add($sformatf(
                       "tile first row %0d word %0d lane %0d: seen %016h expected %016h",
                       previous.first_row,
                       previous.col_word,
                       lane,
                       tile_data[lane],
                       expected
                       ));
          end
        end
      end else if (tile_response_valid) begin
        errors.add("tile response without request");
      end
      previous_valid = request < count && $urandom_range(0, 9) != 0;
      if (previous_valid) begin
        int first_row;
        case ($urandom_range(
            0, 3
        ))
          0: first_row = $urandom_range(0, 14) - 7;
          1: first_row = int'(height) - 16 + $urandom_range(0, 24);
          default: first_row = $urandom_range(0, int'(height) + 15) - 7;
        endcase
        previous.first_row = TILE_ROW_WIDTH'(first_row);
        previous.col_word  = COL_WORD_WIDTH'($urandom_range(0, width / PIXELS_PER_WORD - 1));
      end
      tile_valid   = previous_valid;
      tile_request = previous;
    end
    @(negedge clk);
    tile_valid = 1'b0;
  endtask

  // Choose samples with planned bank conflicts and shared words
  function automatic void make_samples(output gather_sample_t [GATHER_SAMPLES-1:0] samples);
    int kind;
    kind = $urandom_range(0, 4);
    for (int sample = 0; sample < GATHER_SAMPLES; sample ++) begin
      samples[sample].row = ROW_WIDTH'($urandom_range(0, int'(height) - 1));
      samples[sample].col = COL_WIDTH'($urandom_range(0, width - 1));
    end
    for (int sample = 1; sample < GATHER_SAMPLES; sample ++) begin
      int source;
      source = $urandom_range(0, sample - 1);
      case (kind)
        // Same bank, any row
        1: begin
          int row;
          row = (int'(samples[source].row) % FBUF_BANKS) +
              FBUF_BANKS * $urandom_range(0, int'(height) / FBUF_BANKS - 1);
          samples[sample].row = ROW_WIDTH'(row);
        end
        // Same word, any pixel
        2: begin
          samples[sample].row = samples[source].row;
          samples[sample].col = {samples[source].col[COL_WIDTH-1:3], 3'($urandom())};
        end
        // Clamped to one edge row
        3: begin
          if ($urandom_range(0, 1) == 0) begin
            samples[sample].row = samples[source].row;
          end
        end
        default: ;
      endcase
    end
  endfunction

  // Count distinct words per bank, the reads a request needs
  function automatic int reads_needed(input gather_sample_t [GATHER_SAMPLES-1:0] samples);
    int most;
    most = 0;
    for (int bank = 0; bank < FBUF_BANKS; bank++) begin
      int distinct;
      distinct = 0;
      for (int sample = 0; sample < GATHER_SAMPLES; sample ++) begin
        logic seen_before;
        seen_before = 1'b0;
        if (int'(samples[sample].row) % FBUF_BANKS != bank) begin
          continue;
        end
        for (int earlier = 0; earlier < sample; earlier++) begin
          if (samples[earlier].row == samples[sample].row &&
              samples[earlier].col[COL_WIDTH-1:3] == samples[sample].col[COL_WIDTH-1:3]) begin
            seen_before = 1'b1;
          end
        end
        if (!seen_before) begin
          distinct++;
        end
      end
      most = distinct > most ? distinct : most;
    end
    return most;
  endfunction

  // Check responses as they return
  int responses_seen;

  always @(negedge clk) begin
    if (rst_n && gather_response_valid) begin
      responses_seen++;
      if (expected_responses.size() == 0) begin
        errors.add("gather response without request");
      end else begin
        response_t expected;
        expected = expected_responses.pop_front();
        if (gather_response_tag !== expected.tag || gather_pixels !== expected.pixels) begin
          errors.add($sformatf(
                     "gather tag %04h pixels %08h, expected tag %04h pixels %08h",
                     gather_response_tag,
                     gather_pixels,
                     expected.tag,
                     expected.pixels
                     ));
        end
      end
    end
  end

  // Issue gather requests, holding each until ready
  task automatic run_gathers(input int count, input bit allow_drop);
    int accepted;
    int cycles_total;
    int merged;
    int conflicted;
    accepted = 0;
    cycles_total = 0;
    merged = 0;
    conflicted = 0;
    responses_seen = 0;
    for (int request = 0; request < count; request++) begin
      gather_sample_t [GATHER_SAMPLES-1:0] samples;
      logic [GATHER_TAG_WIDTH-1:0] tag;
      int needed;
      int waited;
      response_t expected;
      bit dropped;
      make_samples(samples);
      tag = GATHER_TAG_WIDTH'($urandom());
      needed = reads_needed(samples);
      if (needed > 1) begin
        conflicted++;
      end
      // Idle gaps between requests
      if ($urandom_range(0, 3) == 0) begin
        @(negedge clk);
        gather_valid = 1'b0;
        repeat ($urandom_range(0, 3)) @(negedge clk);
      end else begin
        @(negedge clk);
      end
      gather_valid   = 1'b1;
      gather_samples = samples;
      gather_tag     = tag;
      waited         = 1;
      dropped        = 1'b0;
      #1;
      while (!gather_ready) begin
        if (allow_drop && $urandom_range(0, 7) == 0) begin
          dropped = 1'b1;
          break;
        end
        @(negedge clk);
        waited++;
        #1;
        if (waited > 8) begin
          errors.add("gather request never accepted");
          break;
        end
      end
      if (dropped) begin
        @(negedge clk);
        gather_valid = 1'b0;
        continue;
      end
      if (waited != needed) begin
        errors.add($sformatf("gather took %0d cycles, expected %0d", waited, needed));
      end
      if (needed == 1 && samples[0].row == samples[1].row) begin
        merged++;
      end
      expected.tag = tag;
      for (int sample = 0; sample < GATHER_SAMPLES; sample ++) begin
        expected.pixels[sample] = frame[samples[sample].row][samples[sample].col];
      end
      expected_responses.push_back(expected);
      accepted++;
      cycles_total += waited;
    end
    @(negedge clk);
    gather_valid = 1'b0;
    repeat (4) @(negedge clk);
    if (expected_responses.size() != 0 || responses_seen != accepted) begin
      errors.add($sformatf("%0d responses for %0d requests", responses_seen, accepted));
      expected_responses.delete();
    end
    finish_step(allow_drop ? "gather with dropped requests" : "gather", $sformatf(
                "%0d requests, %0d cycles, %0d with conflicts, %0d merged",
                accepted,
                cycles_total,
                conflicted,
                merged
                ));
  endtask

  initial begin
    void'($urandom(SEED));
    height = SIZE_WIDTH'(MAX_FRAME_HEIGHT);
    write_valid = 1'b0;
    write_row = '0;
    write_col_word = '0;
    write_data = '0;
    tile_valid = 1'b0;
    tile_request = '0;
    gather_valid = 1'b0;
    gather_samples = '0;
    gather_tag = '0;
    responses_seen = 0;

    u_clock.reset(5);

    for (int trial = 0; trial < 4; trial++) begin
      int frame_width;
      int frame_height;
      frame_width  = trial == 0 ? MAX_FRAME_WIDTH : 64 + 16 * $urandom_range(0, 12);
      frame_height = trial == 0 ? MAX_FRAME_HEIGHT : 64 + 16 * $urandom_range(0, 21);
      $display("frame %0dx%0d", frame_width, frame_height);
      load_frame(frame_width, frame_height);
      run_tiles(TILE_REQUESTS);
      finish_step("tile", $sformatf("%0d requests with clamped rows", TILE_REQUESTS));
      run_gathers(GATHER_REQUESTS, 1'b0);
      run_gathers(GATHER_REQUESTS / 4, 1'b1);
    end

    tally.finish();
  end

  // Stop a hung test
  initial begin
    repeat (WATCHDOG_CYCLES * 20) @(posedge clk);
    tally.abandon("test did not finish");
  end

endmodule
