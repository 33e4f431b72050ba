// Frame buffer unit test

module tb_fbuf;

  import ngb_pkg::*;
  import ngb_unit_pkg::*;

  localparam int SEED = 11;
  localparam int FRAMES = 5;
  localparam int FIRST_ROW_BELOW_ZERO = 15;
  localparam int FIRST_ROW_PAST_HEIGHT = 7;
  localparam int EXTREME_REPEATS = 64;
  localparam int RANDOM_TILES = 3000;
  localparam int MIXED_CYCLES = 4000;
  localparam int PATTERN_REPEATS = 10;
  localparam int RANDOM_GATHERS = 2000;
  localparam int DROPPED_GATHERS = 1000;
  localparam int GATHER_WAIT_LIMIT = 8;
  localparam int GATHER_LATENCY = 2;
  localparam int GATHER_DRAIN_CYCLES = 5;
  localparam int TILE_DRAIN_CYCLES = TILE_LATENCY + 4;
  localparam int HISTORY_DEPTH = 16;
  localparam int PARTITIONS = 15;
  localparam int WATCHDOG_CYCLES = 1_000_000;
  localparam int MAX_REPORTS = 8;

  typedef logic [FBUF_BANKS-1:0][FBUF_DATA_WIDTH-1:0] tile_t;
  typedef logic [GATHER_SAMPLES-1:0][PIXEL_WIDTH-1:0] pixels_t;
  typedef gather_sample_t [GATHER_SAMPLES-1:0] samples_t;
  typedef int labels_t[GATHER_SAMPLES];

  typedef struct {
    tile_request_t request;
    tile_t         data;
  } tile_expect_t;

  typedef struct {
    logic [GATHER_TAG_WIDTH-1:0] tag;
    pixels_t                     pixels;
    int                          reads;
    longint                      accepted;
  } gather_expect_t;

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
  tile_t tile_data;
  logic gather_valid;
  samples_t gather_samples;
  logic [GATHER_TAG_WIDTH-1:0] gather_tag;
  logic gather_ready;
  logic gather_response_valid;
  pixels_t gather_pixels;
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

  ngb_unit_tally tally = new("frame buffer");
  ngb_unit_errors tile_timing_errors = new("tile timing", MAX_REPORTS);
  ngb_unit_errors tile_data_errors = new("tile data", MAX_REPORTS);
  ngb_unit_errors gather_errors = new("gather", MAX_REPORTS);
  ngb_unit_random rng = new(SEED);

  // Reference frame and pending responses
  byte unsigned frame[MAX_FRAME_HEIGHT][MAX_FRAME_WIDTH];
  int width;
  int frame_height;
  tile_expect_t tile_expected[$];
  gather_expect_t gather_expected[$];
  logic tile_history[HISTORY_DEPTH];
  longint cycle;

  // Gather handshake between driver and monitor
  int gather_reads;
  int gather_wait;
  bit gather_taken;

  // Set partitions of the 4 samples as restricted growth strings
  labels_t partitions[PARTITIONS];

  function automatic int clamp(input int value, input int low, input int high);
    return value < low ? low : (value > high ? high : value);
  endfunction

  function automatic int history_slot(input longint at);
    return int'(at % longint'(HISTORY_DEPTH));
  endfunction

  function automatic int floor_mod(input int value, input int modulus);
    return ((value % modulus) + modulus) % modulus;
  endfunction

  function automatic logic [FBUF_DATA_WIDTH-1:0] model_word(input int row, input int col_word);
    logic [FBUF_DATA_WIDTH-1:0] word;
    for (int lane = 0; lane < PIXELS_PER_WORD; lane++) begin
      word[lane*PIXEL_WIDTH+:PIXEL_WIDTH] = frame[row][col_word*PIXELS_PER_WORD+lane];
    end
    return word;
  endfunction

  function automatic tile_t model_tile(input tile_request_t request);
    tile_t tile;
    for (int lane = 0; lane < FBUF_BANKS; lane++) begin
      int row;
      row = clamp(int'($signed(request.first_row)) + lane, 0, frame_height - 1);
      tile[lane] = model_word(row, int'(request.col_word));
    end
    return tile;
  endfunction

  // Random numbers of the test
  function automatic int draw(input int low, input int high);
    return low + int'(rng.range(32'(high - low), 0));
  endfunction

  function automatic logic [FBUF_DATA_WIDTH-1:0] random_word();
    logic [FBUF_DATA_WIDTH-1:0] word;
    for (int part = 0; part < FBUF_DATA_WIDTH / 16; part++) begin
      word[part*16+:16] = 16'(rng.range(32'hFFFF, 0));
    end
    return word;
  endfunction

  function automatic int lowest_first_row();
    return -FIRST_ROW_BELOW_ZERO;
  endfunction

  function automatic int highest_first_row();
    return frame_height + FIRST_ROW_PAST_HEIGHT;
  endfunction

  function automatic int random_first_row();
    return draw(lowest_first_row(), highest_first_row());
  endfunction

  function automatic int random_col_word();
    return draw(0, width / PIXELS_PER_WORD - 1);
  endfunction

  // Drive one cycle's inputs at the falling edge
  function automatic void drive_idle();
    write_valid  = 1'b0;
    tile_valid   = 1'b0;
    gather_valid = 1'b0;
  endfunction

  function automatic void drive_tile(input int first_row, input int col_word);
    drive_idle();
    tile_valid             = 1'b1;
    tile_request.first_row = TILE_ROW_WIDTH'(first_row);
    tile_request.col_word  = COL_WORD_WIDTH'(col_word);
  endfunction

  function automatic void drive_write(input int row, input int col_word,
                                      input logic [FBUF_DATA_WIDTH-1:0] data);
    drive_idle();
    write_valid    = 1'b1;
    write_row      = ROW_WIDTH'(row);
    write_col_word = COL_WORD_WIDTH'(col_word);
    write_data     = data;
  endfunction

  function automatic void drive_gather(input samples_t samples,
                                       input logic [GATHER_TAG_WIDTH-1:0] tag, input int reads);
    drive_idle();
    gather_valid   = 1'b1;
    gather_samples = samples;
    gather_tag     = tag;
    gather_reads   = reads;
    gather_taken   = 1'b0;
  endfunction

  task automatic step();
    @(negedge clk);
  endtask

  // Check every cycle at the rising edge, before the design's flops update
  always @(posedge clk) begin
    if (!rst_n) begin
      cycle = 0;
      gather_wait = 0;
      foreach (tile_history[index]) tile_history[index] = 1'b0;
    end else begin
      logic expected_valid;

      // Check tile timing
      expected_valid = cycle >= longint'(TILE_LATENCY) ?
          tile_history[history_slot(cycle-longint'(TILE_LATENCY))] : 1'b0;
      if (tile_response_valid !== expected_valid) begin
        tile_timing_errors.add_at(cycle, $sformatf(
                                  "o_tile_valid %b, expected %b from a request %0d cycles before",
                                  tile_response_valid,
                                  expected_valid,
                                  TILE_LATENCY
                                  ));
      end

      // Check tile data in request order
      if (tile_response_valid === 1'b1) begin
        if (tile_expected.size() == 0) begin
          tile_data_errors.add_at(cycle, "tile response without request");
        end else begin
          tile_expect_t expected;
          int first_row;
          expected  = tile_expected.pop_front();
          first_row = int'($signed(expected.request.first_row));
          for (int lane = 0; lane < FBUF_BANKS; lane++) begin
            if (tile_data[lane] !== expected.data[lane]) begin
              tile_data_errors.add_at(cycle, $sformatf(
                                      "first row %0d word %0d lane %0d: seen %016h expected %016h",
                                      first_row,
                                      expected.request.col_word,
                                      lane,
                                      tile_data[lane],
                                      expected.data[lane]
                                      ));
              break;
            end
          end
        end
      end

      // Record tile request and write
      tile_history[history_slot(cycle)] = tile_valid;
      if (tile_valid) begin
        tile_expect_t expected;
        expected.request = tile_request;
        expected.data    = model_tile(tile_request);
        tile_expected.push_back(expected);
      end
      if (write_valid) begin
        for (int lane = 0; lane < PIXELS_PER_WORD; lane++) begin
          frame[write_row][int'(write_col_word)*PIXELS_PER_WORD+lane] =
              write_data[lane*PIXEL_WIDTH+:PIXEL_WIDTH];
        end
      end

      // Check gather responses in request order
      if (gather_response_valid === 1'b1) begin
        if (gather_expected.size() == 0) begin
          gather_errors.add_at(cycle, "gather response without request");
        end else begin
          gather_expect_t expected;
          expected = gather_expected.pop_front();
          if (expected.reads == 1 && cycle != expected.accepted + longint'(GATHER_LATENCY)) begin
            gather_errors.add_at(cycle, $sformatf(
                                 "response of a request without conflict %0d cycles after acceptance, expected %0d",
                                 cycle - expected.accepted,
                                 GATHER_LATENCY
                                 ));
          end
          if (gather_response_tag !== expected.tag || gather_pixels !== expected.pixels) begin
            gather_errors.add_at(cycle, $sformatf(
                                 "tag %04h pixels %08h, expected tag %04h pixels %08h",
                                 gather_response_tag,
                                 gather_pixels,
                                 expected.tag,
                                 expected.pixels
                                 ));
          end
        end
      end

      // Count the cycles a gather request waits
      if (gather_valid) begin
        gather_wait++;
        if (gather_ready === 1'b1) begin
          gather_expect_t expected;
          if (gather_wait != gather_reads) begin
            gather_errors.add_at(
                cycle, $sformatf(
                "request accepted after %0d cycles, expected %0d", gather_wait, gather_reads));
          end
          expected.tag      = gather_tag;
          expected.reads    = gather_reads;
          expected.accepted = cycle;
          for (int sample = 0; sample < GATHER_SAMPLES; sample ++) begin
            expected.pixels[sample] = frame[gather_samples[sample].row][gather_samples[sample].col];
          end
          gather_expected.push_back(expected);
          gather_taken = 1'b1;
          gather_wait  = 0;
        end
      end else begin
        gather_wait = 0;
      end

      cycle++;
    end
  end

  // Judge a group of tile cases, timing apart from data
  task automatic end_tile_group(input string name, input string detail);
    drive_idle();
    repeat (TILE_DRAIN_CYCLES) step();
    if (tile_expected.size() != 0) begin
      tile_data_errors.add($sformatf("%0d tile responses missing", tile_expected.size()));
      tile_expected.delete();
    end
    tally.judge({name, " timing"}, tile_timing_errors.count == 0, $sformatf(
                "data in cycle T + %0d", TILE_LATENCY), $sformatf(
                "%0d errors", tile_timing_errors.count));
    tally.judge({name, " data"}, tile_data_errors.count == 0 && gather_errors.count == 0, detail,
                $sformatf("%0d errors", tile_data_errors.count + gather_errors.count));
    tile_timing_errors.clear();
    tile_data_errors.clear();
    gather_errors.clear();
  endtask

  // Judge a group of gather cases
  task automatic end_gather_group(input string name, input string detail);
    drive_idle();
    repeat (GATHER_DRAIN_CYCLES) step();
    if (gather_expected.size() != 0) begin
      gather_errors.add($sformatf("%0d gather responses missing", gather_expected.size()));
      gather_expected.delete();
    end
    tally.judge(
        name,
        gather_errors.count == 0 && tile_data_errors.count == 0 && tile_timing_errors.count == 0,
        detail, $sformatf(
        "%0d errors", gather_errors.count + tile_data_errors.count + tile_timing_errors.count));
    tile_timing_errors.clear();
    tile_data_errors.clear();
    gather_errors.clear();
  endtask

  // Write a random frame through the write port
  task automatic load_frame(input int frame_width, input int rows);
    width = frame_width;
    frame_height = rows;
    height = SIZE_WIDTH'(rows);
    for (int row = 0; row < rows; row++) begin
      for (int col_word = 0; col_word < width / PIXELS_PER_WORD; col_word++) begin
        drive_write(row, col_word, random_word());
        step();
      end
    end
    drive_idle();
    step();
  endtask

  // Sweep every first row over every column word, one tile per cycle
  task automatic run_tile_sweep(input string name);
    int count;
    count = 0;
    for (int col_word = 0; col_word < width / PIXELS_PER_WORD; col_word++) begin
      for (int first_row = lowest_first_row(); first_row <= highest_first_row(); first_row++) begin
        drive_tile(first_row, col_word);
        step();
        count++;
      end
    end
    end_tile_group(name, $sformatf(
                   "first rows %0d to %0d over %0d words, %0d tiles",
                   lowest_first_row(),
                   highest_first_row(),
                   width / PIXELS_PER_WORD,
                   count
                   ));
  endtask

  // Follow each rotation of the banks by each other rotation
  task automatic run_tile_rotations(input string name);
    int count;
    count = 0;
    for (int first = 0; first < FBUF_BANKS; first++) begin
      for (int second = 0; second < FBUF_BANKS; second++) begin
        int rotations[2];
        rotations = '{first, second};
        foreach (rotations[index]) begin
          int first_row;
          int rotation;
          do begin
            first_row = random_first_row();
            rotation  = floor_mod(first_row, FBUF_BANKS);
          end while (rotation != rotations[index]);
          drive_tile(first_row, random_col_word());
          step();
          count++;
        end
      end
    end
    end_tile_group(name, $sformatf(
                   "all %0d pairs of rotations, %0d tiles", FBUF_BANKS * FBUF_BANKS, count));
  endtask

  // Alternate the extreme first rows back to back
  task automatic run_tile_extremes(input string name);
    int sequences[3][4];
    int count;
    sequences[0] = '{-7, frame_height + 7, 0, frame_height - 1};
    sequences[1] = '{
        lowest_first_row(),
        highest_first_row(),
        lowest_first_row(),
        highest_first_row()
    };
    sequences[2] = '{frame_height - 1, 0, frame_height - 16, -1};
    count = 0;
    foreach (sequences[index]) begin
      repeat (EXTREME_REPEATS) begin
        foreach (sequences[index][position]) begin
          drive_tile(sequences[index][position], random_col_word());
          step();
          count++;
        end
      end
    end

    // Mirror each first row about the middle of the range
    for (int first_row = lowest_first_row(); first_row <= highest_first_row(); first_row++) begin
      drive_tile(first_row, random_col_word());
      step();
      drive_tile(lowest_first_row() + highest_first_row() - first_row, random_col_word());
      step();
      count += 2;
    end
    end_tile_group(name, $sformatf("%0d tiles", count));
  endtask

  // Issue random tiles, mostly back to back
  task automatic run_tile_random(input string name, input int requests);
    int gaps;
    gaps = 0;
    for (int request = 0; request < requests; request++) begin
      if (draw(0, 9) == 0) begin
        drive_idle();
        step();
        gaps++;
      end
      drive_tile(random_first_row(), random_col_word());
      step();
    end
    end_tile_group(name, $sformatf("%0d tiles, %0d idle cycles", requests, gaps));
  endtask

  // Mix tiles and writes, often writing a word of the tile read in the cycle before
  task automatic run_tile_writes(input string name, input int cycles);
    bit previous_tile;
    bit have_write;
    int last_first_row;
    int last_col_word;
    int write_row_last;
    int write_col_word_last;
    int tiles;
    int writes;
    int writes_after_tile;
    int writes_into_tile;
    int tiles_over_write;
    previous_tile = 1'b0;
    have_write = 1'b0;
    last_first_row = 0;
    last_col_word = 0;
    write_row_last = 0;
    write_col_word_last = 0;
    tiles = 0;
    writes = 0;
    writes_after_tile = 0;
    writes_into_tile = 0;
    tiles_over_write = 0;
    for (int index = 0; index < cycles; index++) begin
      int choice;
      choice = draw(0, 99);
      if (choice < 45) begin
        int first_row;
        int col_word;
        if (have_write && draw(0, 1) == 0) begin
          first_row = write_row_last - draw(0, FBUF_BANKS - 1);
          col_word  = write_col_word_last;
          tiles_over_write++;
        end else begin
          first_row = random_first_row();
          col_word  = random_col_word();
        end
        drive_tile(first_row, col_word);
        last_first_row = first_row;
        last_col_word  = col_word;
        previous_tile  = 1'b1;
        tiles++;
      end else if (choice < 90) begin
        int row;
        int col_word;
        if (previous_tile && draw(0, 9) < 7) begin
          row = clamp(last_first_row + draw(0, FBUF_BANKS - 1), 0, frame_height - 1);
          col_word = last_col_word;
          writes_into_tile++;
        end else begin
          row = draw(0, frame_height - 1);
          col_word = random_col_word();
        end
        if (previous_tile) begin
          writes_after_tile++;
        end
        drive_write(row, col_word, random_word());
        write_row_last = row;
        write_col_word_last = col_word;
        have_write = 1'b1;
        previous_tile = 1'b0;
        writes++;
      end else begin
        drive_idle();
        previous_tile = 1'b0;
      end
      step();
    end
    end_tile_group(name, $sformatf(
                   "%0d tiles, %0d writes, %0d right after a tile, %0d of them into its words, %0d tiles over a written word",
                   tiles,
                   writes,
                   writes_after_tile,
                   writes_into_tile,
                   tiles_over_write
                   ));
  endtask

  // List the set partitions of the samples, labels in order of first use
  function automatic void make_partitions();
    int count;
    count = 0;
    for (int code = 0; code < GATHER_SAMPLES ** GATHER_SAMPLES; code++) begin
      labels_t labels;
      int highest;
      bit canonical;
      canonical = 1'b1;
      highest   = -1;
      for (int sample = 0; sample < GATHER_SAMPLES; sample ++) begin
        labels[sample] = (code / (GATHER_SAMPLES ** sample)) % GATHER_SAMPLES;
        if (labels[sample] > highest + 1) begin
          canonical = 1'b0;
        end
        highest = labels[sample] > highest ? labels[sample] : highest;
      end
      if (canonical) begin
        partitions[count] = labels;
        count++;
      end
    end
    if (count != PARTITIONS) begin
      $fatal(1, "found %0d set partitions of the samples, expected %0d", count, PARTITIONS);
    end
  endfunction

  // Words in one class only if their banks are in one class
  function automatic bit refines(input labels_t words, input labels_t banks);
    for (int first = 0; first < GATHER_SAMPLES; first++) begin
      for (int second = 0; second < GATHER_SAMPLES; second++) begin
        if (words[first] == words[second] && banks[first] != banks[second]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  function automatic int class_count(input labels_t labels);
    int highest;
    highest = 0;
    foreach (labels[sample]) highest = labels[sample] > highest ? labels[sample] : highest;
    return highest + 1;
  endfunction

  // Count the distinct words in the busiest bank, the reads a request needs
  function automatic int reads_needed(input samples_t samples);
    int most;
    most = 0;
    for (int bank = 0; bank < FBUF_BANKS; bank++) begin
      int distinct;
      distinct = 0;
      for (int sample = 0; sample < GATHER_SAMPLES; sample ++) begin
        bit seen_before;
        seen_before = 1'b0;
        if (int'(samples[sample].row) % FBUF_BANKS != bank) begin
          continue;
        end
        for (int earlier = 0; earlier < sample; earlier++) begin
          if (samples[earlier].row == samples[sample].row &&
              int'(samples[earlier].col) / PIXELS_PER_WORD ==
              int'(samples[sample].col) / PIXELS_PER_WORD)
          begin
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

  // Place the samples on banks and words as two partitions give
  function automatic samples_t pattern_samples(input labels_t banks, input labels_t words);
    samples_t samples;
    int bank_of_class[GATHER_SAMPLES];
    int bank_of_word[GATHER_SAMPLES];
    int group_of_word[GATHER_SAMPLES];
    int col_word_of_word[GATHER_SAMPLES];
    int groups;

    // Give each bank class its own bank
    for (int index = 0; index < GATHER_SAMPLES; index++) begin
      bit taken;
      do begin
        bank_of_class[index] = draw(0, FBUF_BANKS - 1);
        taken = 1'b0;
        for (int earlier = 0; earlier < index; earlier++) begin
          taken |= bank_of_class[earlier] == bank_of_class[index];
        end
      end while (taken);
    end

    // Give each word class its own word inside its bank
    groups = frame_height / FBUF_BANKS;
    for (int word = 0; word < class_count(words); word++) begin
      int sample;
      int reference;
      bit taken;
      sample = 0;
      while (words[sample] != word) sample ++;
      bank_of_word[word] = bank_of_class[banks[sample]];
      reference = -1;
      for (int earlier = 0; earlier < word; earlier++) begin
        if (bank_of_word[earlier] == bank_of_word[word]) begin
          reference = earlier;
        end
      end
      do begin
        int mode;
        mode = reference < 0 ? 2 : draw(0, 2);
        group_of_word[word] = mode == 0 ? group_of_word[reference] : draw(0, groups - 1);
        col_word_of_word[word] = mode == 1 ? col_word_of_word[reference] : random_col_word();
        taken = 1'b0;
        for (int earlier = 0; earlier < word; earlier++) begin
          taken |= bank_of_word[earlier] == bank_of_word[word] &&
              group_of_word[earlier] == group_of_word[word] &&
              col_word_of_word[earlier] == col_word_of_word[word];
        end
      end while (taken);
    end

    // Pick a pixel of each sample's word
    for (int index = 0; index < GATHER_SAMPLES; index++) begin
      int word;
      word = words[index];
      samples[index].row = ROW_WIDTH'(bank_of_word[word] + FBUF_BANKS * group_of_word[word]);
      samples[index].col =
          COL_WIDTH'(col_word_of_word[word] * PIXELS_PER_WORD + draw(0, PIXELS_PER_WORD - 1));
    end
    return samples;
  endfunction

  // Choose random samples with planned bank conflicts and shared words
  function automatic samples_t random_samples();
    samples_t samples;
    int kind;
    kind = draw(0, 4);
    for (int sample = 0; sample < GATHER_SAMPLES; sample ++) begin
      samples[sample].row = ROW_WIDTH'(draw(0, frame_height - 1));
      samples[sample].col = COL_WIDTH'(draw(0, width - 1));
    end
    for (int sample = 1; sample < GATHER_SAMPLES; sample ++) begin
      int source;
      source = draw(0, sample - 1);
      case (kind)
        // Same bank, any row
        1: begin
          samples[sample].row = ROW_WIDTH'(int'(samples[source].row) % FBUF_BANKS +
                                           FBUF_BANKS * draw(0, frame_height / FBUF_BANKS - 1));
        end
        // Same word, any pixel
        2: begin
          samples[sample].row = samples[source].row;
          samples[sample].col = COL_WIDTH'(int'(samples[source].col) / PIXELS_PER_WORD *
                                           PIXELS_PER_WORD + draw(0, PIXELS_PER_WORD - 1));
        end
        // Same row
        3: begin
          if (draw(0, 1) == 0) begin
            samples[sample].row = samples[source].row;
          end
        end
        default: ;
      endcase
    end
    return samples;
  endfunction

  // Present one gather request until taken, dropped or given up
  task automatic send_gather(input samples_t samples, input int reads, input bit may_drop,
                             output bit accepted);
    int waited;
    drive_gather(samples, 16'(rng.range(32'hFFFF, 0)), reads);
    waited   = 0;
    accepted = 1'b0;
    forever begin
      step();
      waited++;
      if (gather_taken) begin
        accepted = 1'b1;
        break;
      end
      if (may_drop && draw(0, 7) == 0) begin
        drive_idle();
        step();
        break;
      end
      if (waited >= GATHER_WAIT_LIMIT) begin
        gather_errors.add_at(cycle, $sformatf("request not accepted within %0d cycles", waited));
        drive_idle();
        step();
        break;
      end
    end
    gather_taken = 1'b0;
  endtask

  // Put idle cycles before some requests
  task automatic gather_gap();
    if (draw(0, 3) == 0) begin
      drive_idle();
      repeat (draw(1, 3)) step();
    end
  endtask

  // Send every bank pattern with every sharing of words inside a bank
  task automatic run_gather_patterns(input string name);
    int patterns;
    int requests;
    int by_reads [GATHER_SAMPLES+1];
    patterns = 0;
    requests = 0;
    foreach (by_reads[index]) by_reads[index] = 0;
    foreach (partitions[bank_index]) begin
      foreach (partitions[word_index]) begin
        int designed;
        if (!refines(partitions[word_index], partitions[bank_index])) begin
          continue;
        end
        patterns++;

        // Busiest bank class of the pattern
        designed = 0;
        for (int bank = 0; bank < class_count(partitions[bank_index]); bank++) begin
          int words_in_bank;
          words_in_bank = 0;
          for (int word = 0; word < class_count(partitions[word_index]); word++) begin
            int sample;
            sample = 0;
            while (partitions[word_index][sample] != word) sample ++;
            if (partitions[bank_index][sample] == bank) begin
              words_in_bank++;
            end
          end
          designed = words_in_bank > designed ? words_in_bank : designed;
        end

        repeat (PATTERN_REPEATS) begin
          samples_t samples;
          bit accepted;
          samples = pattern_samples(partitions[bank_index], partitions[word_index]);
          if (reads_needed(samples) != designed) begin
            gather_errors.add(
                $sformatf(
                "testbench placed a pattern with %0d reads as %0d", reads_needed(samples), designed
                ));
          end
          gather_gap();
          send_gather(samples, designed, 1'b0, accepted);
          requests++;
          by_reads[designed]++;
        end
      end
    end
    end_gather_group(name, $sformatf(
                     "%0d bank and word patterns, %0d requests, %0d/%0d/%0d/%0d needing 1/2/3/4 reads",
                     patterns,
                     requests,
                     by_reads[1],
                     by_reads[2],
                     by_reads[3],
                     by_reads[4]
                     ));
  endtask

  // Send random gather requests, optionally withdrawing some before they are taken
  task automatic run_gather_random(input string name, input int requests, input bit may_drop);
    int accepted_count;
    int conflicted;
    accepted_count = 0;
    conflicted = 0;
    for (int request = 0; request < requests; request++) begin
      samples_t samples;
      bit accepted;
      samples = random_samples();
      gather_gap();
      send_gather(samples, reads_needed(samples), may_drop, accepted);
      if (accepted) begin
        accepted_count++;
        conflicted += reads_needed(samples) > 1;
      end
    end
    end_gather_group(
        name, $sformatf(
        "%0d of %0d requests taken, %0d with conflicts", accepted_count, requests, conflicted));
  endtask

  initial begin
    int frame_widths [FRAMES];
    int frame_heights[FRAMES];

    // Load the tallest frames first, so rows past a short frame hold stale data
    frame_widths  = '{MAX_FRAME_WIDTH, 144, MAX_FRAME_WIDTH, MAX_FRAME_WIDTH, MIN_FRAME_WIDTH};
    frame_heights = '{MAX_FRAME_HEIGHT, MAX_FRAME_HEIGHT, MIN_FRAME_HEIGHT, 80, 80};
    make_partitions();
    height = SIZE_WIDTH'(MAX_FRAME_HEIGHT);
    width = MAX_FRAME_WIDTH;
    frame_height = MAX_FRAME_HEIGHT;
    write_row = '0;
    write_col_word = '0;
    write_data = '0;
    tile_request = '0;
    gather_samples = '0;
    gather_tag = '0;
    gather_reads = 0;
    gather_taken = 1'b0;
    drive_idle();

    u_clock.reset(5);

    foreach (frame_widths[index]) begin
      string size;
      size = $sformatf("%0dx%0d", frame_widths[index], frame_heights[index]);
      $display("frame %s, tile latency %0d", size, TILE_LATENCY);
      load_frame(frame_widths[index], frame_heights[index]);
      run_tile_sweep({"tile sweep ", size});
      run_tile_rotations({"tile rotations ", size});
      run_tile_extremes({"tile extremes ", size});
      run_tile_random({"tile random ", size}, RANDOM_TILES);
      run_tile_writes({"tile with writes ", size}, MIXED_CYCLES);
      run_gather_patterns({"gather patterns ", size});
      run_gather_random({"gather random ", size}, RANDOM_GATHERS, 1'b0);
      run_gather_random({"gather dropped ", size}, DROPPED_GATHERS, 1'b1);
    end

    tally.finish();
  end

  // Stop a hung test
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    tally.abandon($sformatf("test did not finish in %0d cycles", WATCHDOG_CYCLES));
  end

endmodule
