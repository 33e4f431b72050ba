// Pass 3 filter and kernel bank test

module tb_gabor;
  import ngb_pkg::*;
  import ngb_unit_pkg::*;

  import "DPI-C" function void ref_reset(
    input int width,
    input int height
  );
  import "DPI-C" function void ref_set_pixel(
    input int y,
    input int x,
    input int value
  );
  import "DPI-C" function void ref_set_record(
    input int block,
    input int record
  );
  import "DPI-C" function void ref_set_kernel_lane(
    input int word,
    input int lane,
    input int value
  );
  import "DPI-C" function void ref_run(
    input int output_shift,
    input int output_offset,
    input int fill_value
  );
  import "DPI-C" function void ref_run_mode(
    input int output_shift,
    input int output_offset,
    input int fill_value,
    input int blend
  );
  import "DPI-C" function void ref_run_quad(
    input int output_shift,
    input int output_offset,
    input int fill_value,
    input int blend,
    input int odd_shift
  );
  import "DPI-C" function void ref_set_odd_kernel_lane(
    input int word,
    input int lane,
    input int value
  );
  import "DPI-C" function int ref_coefficient(
    input int q,
    input int t,
    input int i
  );
  import "DPI-C" function int ref_odd_coefficient(
    input int q,
    input int t,
    input int i
  );
  import "DPI-C" function int ref_output(
    input int y,
    input int x
  );
  import "DPI-C" function int ref_odd_output(
    input int y,
    input int x
  );
  import "DPI-C" function int ref_normalized_pixel(
    input int y,
    input int x
  );

  localparam int SEED = 1;
  // Frame buffer from rtl/, or the behavioural tile model when 0
  localparam bit USE_FBUF = 1'b1;
  localparam int WATCHDOG_CYCLES = 600_000;
  localparam int ABORT_IDLE_CYCLES = 2;
  localparam int KERNEL_LANES = KSRAM_DATA_WIDTH / 32;
  localparam int TREE_TARGET_PERCENT = 65;
  // Pass 3 cycle target of the requirements on an all-foreground 256 x 400 frame, within 2%
  localparam int PASS3_TARGET_CYCLES = 108_000;
  localparam int PASS3_TOLERANCE_PERCENT = 2;
  localparam string KERNEL_FILE = "dv/tests/cases/kernels.hex";
  localparam logic [COEF_WIDTH-1:0] COEF_MOST_NEGATIVE = {1'b1, {(COEF_WIDTH - 1) {1'b0}}};

  typedef enum int {
    MASK_ALL,
    MASK_NONE,
    MASK_RANDOM,
    MASK_CHECKER,
    MASK_STAIRCASE,
    MASK_PARTIAL,
    MASK_SPLIT,
    MASK_BANDS,
    MASK_BINS,
    MASK_ALTERNATE,
    MASK_UNIFORM
  } mask_e;

  typedef enum int {
    CREDITS_FAST,
    CREDITS_RANDOM,
    CREDITS_STARVED
  } credit_mode_e;

  typedef struct {
    string        name;
    int           width;
    int           height;
    mask_e        mask;
    int           bins_offset;
    bit           ridges;
    credit_mode_e credits;
    int           grant_percent;
    int           output_shift;
    int           output_offset;
    int           fill_value;
    bit           check_timing;
    bit           check_ratio;
    bit           check_budget;
    bit           check_overlap;
    bit           check_credit_overlap;
    bit           blend;
    bit           quad;
    int           odd_shift;
    credit_mode_e odd_credits;
  } job_t;

  // Clock and reset
  logic clk;
  logic rst_n;

  ngb_unit_clock u_clock (
      .o_clk  (clk),
      .o_rst_n(rst_n)
  );

  // Control
  logic                                                        start;
  logic                                                        abort;
  job_config_t                                                 job_config;

  // Tile port
  logic                                                        tile_valid;
  tile_request_t                                               tile_request;
  logic                                                        tile_response_valid;
  logic          [        FBUF_BANKS-1:0][FBUF_DATA_WIDTH-1:0] tile_data;

  // Normalized words written back by gabor
  logic                                                        gabor_write_valid;
  logic          [         ROW_WIDTH-1:0]                      gabor_write_row;
  logic          [    COL_WORD_WIDTH-1:0]                      gabor_write_col_word;
  logic          [   FBUF_DATA_WIDTH-1:0]                      gabor_write_data;

  // Block map
  logic                                                        bmap_valid;
  bmap_request_t                                               bmap_request;
  logic                                                        bmap_grant;
  logic                                                        bmap_read_valid;
  logic          [      RECORD_WIDTH-1:0]                      bmap_read_data;

  // Kernel selection
  logic                                                        next_valid;
  logic          [KERNEL_INDEX_WIDTH-1:0]                      next_kernel;
  logic          [   TRANSFORM_WIDTH-1:0]                      next_transform;
  logic                                                        next_ready;
  logic                                                        next_loaded;
  logic                                                        advance;
  logic signed   [        COEF_COUNT-1:0][     COEF_WIDTH-1:0] coefficients;
  logic signed   [        COEF_COUNT-1:0][     COEF_WIDTH-1:0] bank_coefficients;
  // The bank runs plain mode only here, so its pool answers are not read
  logic                                                        bank_assign_ready;
  logic          [  POOL_INDEX_WIDTH-1:0]                      bank_assign_file;
  logic          [        POOL_FILES-1:0]                      bank_file_valid;

  // Coefficient-file pool of blend mode
  logic                                                        assign_valid;
  kernel_tag_t                                                 assign_tag;
  logic                                                        assign_ready;
  logic          [  POOL_INDEX_WIDTH-1:0]                      assign_file;
  logic          [        POOL_FILES-1:0]                      release_files;
  logic          [        POOL_FILES-1:0]                      file_valid;
  logic          [  POOL_INDEX_WIDTH-1:0]                      read_file;
  logic                                                        read_odd;
  logic                                                        load_wait;

  // Kernel load and window
  logic                                                        load_valid;
  logic          [  KSRAM_ADDR_WIDTH-1:0]                      load_address;
  logic          [  KSRAM_DATA_WIDTH-1:0]                      load_data;
  logic                                                        window_done;
  logic          [    APB_DATA_WIDTH-1:0]                      window_read_data;

  // Output bytes
  logic                                                        pixel_valid;
  logic          [       PIXEL_WIDTH-1:0]                      pixel;
  logic                                                        pixel_foreground;
  logic                                                        credit_return;
  logic                                                        odd_valid;
  logic          [       PIXEL_WIDTH-1:0]                      odd_pixel;
  logic                                                        odd_credit_return;
  logic                                                        tree_enable;
  logic                                                        norm_enable;
  logic                                                        busy;

  ngb_gabor u_gabor (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_start              (start),
      .i_abort              (abort),
      .i_config             (job_config),
      .o_busy               (busy),
      .o_tile_valid         (tile_valid),
      .o_tile_request       (tile_request),
      .i_tile_valid         (tile_response_valid),
      .i_tile_data          (tile_data),
      .o_fbuf_write_valid   (gabor_write_valid),
      .o_fbuf_write_row     (gabor_write_row),
      .o_fbuf_write_col_word(gabor_write_col_word),
      .o_fbuf_write_data    (gabor_write_data),
      .o_bmap_valid         (bmap_valid),
      .o_bmap_request       (bmap_request),
      .i_bmap_grant         (bmap_grant),
      .i_bmap_read_valid    (bmap_read_valid),
      .i_bmap_read_data     (bmap_read_data),
      .o_next_valid         (next_valid),
      .o_next_kernel        (next_kernel),
      .o_next_transform     (next_transform),
      .i_next_ready         (next_ready),
      .i_next_loaded        (next_loaded),
      .o_advance            (advance),
      .i_coefficients       (coefficients),
      .o_assign_valid       (assign_valid),
      .o_assign_tag         (assign_tag),
      .i_assign_ready       (assign_ready),
      .i_assign_file        (assign_file),
      .o_release            (release_files),
      .i_file_valid         (file_valid),
      .o_read_file          (read_file),
      .o_read_odd           (read_odd),
      .o_load_wait          (load_wait),
      .o_pixel_valid        (pixel_valid),
      .o_pixel              (pixel),
      .o_pixel_foreground   (pixel_foreground),
      .i_credit_return      (credit_return),
      .o_odd_valid          (odd_valid),
      .o_odd_pixel          (odd_pixel),
      .i_odd_credit_return  (odd_credit_return),
      .o_tree_enable        (tree_enable),
      .o_norm_enable        (norm_enable)
  );

  // Run the real bank in plain mode, the behavioural pool below serves blend mode
  ngb_kbank u_kbank (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_start              (start),
      .i_abort              (abort),
      .i_blend              (1'b0),
      .i_quad               (job_config.quad),
      .i_load_valid         (load_valid),
      .i_load_address       (load_address),
      .i_load_data          (load_data),
      .i_window_valid       (1'b0),
      .i_window_write       (1'b0),
      .i_window_address     ('0),
      .i_window_write_data  ('0),
      .i_window_write_strobe('0),
      .o_window_done        (window_done),
      .o_window_read_data   (window_read_data),
      .i_next_valid         (next_valid),
      .i_next_kernel        (next_kernel),
      .i_next_transform     (next_transform),
      .o_next_ready         (next_ready),
      .o_next_loaded        (next_loaded),
      .i_advance            (advance),
      .i_assign_valid       (1'b0),
      .i_assign_tag         ('0),
      .o_assign_ready       (bank_assign_ready),
      .o_assign_file        (bank_assign_file),
      .i_release            ('0),
      .o_file_valid         (bank_file_valid),
      .i_read_file          ('0),
      .i_read_odd           (read_odd),
      .o_coefficients       (bank_coefficients)
  );

  // Behavioural odd half of the active file in plain mode. It follows the
  // bank's kernel requests and swaps, and gives the odd coefficients of the
  // active kernel one cycle after the filter names the odd half, as the bank
  // presents them. Coefficient 112 and the cycles that name no odd half are
  // scrambled, so that the tree must zero the centre and select the half.
  kernel_tag_t                                     odd_requested             [$];
  int                                              odd_range_errors;
  kernel_tag_t                                     odd_active;
  logic                                            odd_selected_r;
  logic signed    [COEF_COUNT-1:0][COEF_WIDTH-1:0] odd_coefficients;
  ngb_unit_random                                  odd_random = new(SEED, 5);

  // Take an odd coefficient of the reference, which must fit the 10 bits of a
  // file, or a wrapped value would hide a reference that the bank cannot hold
  function automatic logic [COEF_WIDTH-1:0] odd_file_coefficient(kernel_tag_t tag, int index);
    int value;
    value = ref_odd_coefficient(int'(tag.kernel), int'(tag.transform), index);
    if (value < -(2 ** (COEF_WIDTH - 1)) || value >= 2 ** (COEF_WIDTH - 1)) begin
      odd_range_errors++;
    end
    return COEF_WIDTH'(value);
  endfunction

  always @(posedge clk) begin
    kernel_tag_t active_next;
    int unsigned scramble;
    scramble = odd_random.range(32'h7FFF_FFFF, 0);
    if (!rst_n || start) begin
      odd_requested.delete();
    end
    if (next_valid && next_ready) begin
      odd_requested.push_back('{kernel: next_kernel, transform: next_transform});
    end
    active_next = odd_active;
    if (advance && odd_requested.size() > 0) begin
      active_next = odd_requested.pop_front();
    end
    odd_active <= active_next;
    odd_selected_r <= read_odd;
    for (int index = 0; index < COEF_COUNT; index++) begin
      if (read_odd && index < COEF_COUNT - 1) begin
        odd_coefficients[index] <= odd_file_coefficient(active_next, index);
      end else begin
        odd_coefficients[index] <= COEF_WIDTH'(scramble ^ (32'(index) * 32'h85EB_CA6B));
      end
    end
  end

  // Check the odd half follows the bank, whose even half holds the active
  // kernel in the cycle after each swap
  logic advance_r;
  int   odd_follow_errors;

  always @(posedge clk) begin
    advance_r <= advance && rst_n;
    if (advance_r && counting && !job_config.blend) begin
      for (int index = 0; index < COEF_COUNT; index++) begin
        if (bank_coefficients[index] !== COEF_WIDTH'(ref_coefficient(
                int'(odd_active.kernel), int'(odd_active.transform), index
            ))) begin
          odd_follow_errors++;
          if (odd_follow_errors <= 4) begin
            $display("  odd half does not follow the bank's kernel %0d transform %0d at cycle %0d",
                     odd_active.kernel, odd_active.transform, cycle);
          end
          break;
        end
      end
    end
  end

  // Behavioural pool of six files. A lookup takes a resident tag at once and
  // loads a new one into a free file of count zero, picked at random, when the
  // loader is idle. The coefficients follow the file named one cycle earlier,
  // and are scrambled in every cycle whose file is not loaded or that follows
  // no tree pass, so that a misaligned read gives wrong bytes.
  localparam int POOL_LOAD_CYCLES = 12;

  // Draw the pool's numbers from a stream of their own, so that the other jobs see the
  // same random data with or without the pool
  ngb_unit_random                                  pool_random = new(SEED, 3);
  int unsigned                                     pool_scramble;

  kernel_tag_t                                     pool_tag                   [POOL_FILES];
  int                                              pool_count                 [POOL_FILES];
  logic           [POOL_FILES-1:0]                 pool_valid;
  int                                              pool_loading;
  int                                              pool_load_left;
  int                                              pool_loads;
  int                                              pool_errors;
  int                                              load_wait_cycles;
  int                                              read_outside_cycles;
  int                                              pool_pick;
  logic signed    [COEF_COUNT-1:0][COEF_WIDTH-1:0] pool_coefficients;

  function automatic bit pool_resident(kernel_tag_t tag, output int file);
    for (int index = 0; index < POOL_FILES; index++) begin
      if ((pool_valid[index] || pool_loading == index) && pool_tag[index] == tag) begin
        file = index;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Answer assignments in the cycle they are asked
  always_comb begin
    int file;
    int free_count;
    int chosen;
    assign_ready = 1'b0;
    assign_file  = '0;
    free_count   = 0;
    file         = 0;
    chosen       = 0;
    if (assign_valid && job_config.blend) begin
      if (pool_resident(assign_tag, file)) begin
        assign_ready = 1'b1;
        assign_file  = POOL_INDEX_WIDTH'(file);
      end else if (pool_loading < 0) begin
        for (int index = 0; index < POOL_FILES; index++) begin
          if (pool_count[index] == 0) free_count++;
        end
        if (free_count != 0) begin
          chosen = pool_pick % free_count;
          for (int index = 0; index < POOL_FILES; index++) begin
            if (pool_count[index] == 0) begin
              if (chosen == 0) begin
                assign_ready = 1'b1;
                assign_file  = POOL_INDEX_WIDTH'(index);
              end
              chosen--;
            end
          end
        end
      end
    end
  end

  assign file_valid = pool_valid;

  always @(posedge clk) begin
    int file;
    pool_pick <= int'(pool_random.range(1000, 0));
    pool_scramble = pool_random.range(32'h7FFF_FFFF, 0);
    if (!rst_n || start) begin
      pool_valid <= '0;
      pool_loading   = -1;
      pool_load_left = 0;
      for (int index = 0; index < POOL_FILES; index++) pool_count[index] = 0;
    end else begin
      // Count releases and assignments
      for (int index = 0; index < POOL_FILES; index++) begin
        if (release_files[index]) begin
          if (pool_count[index] == 0) begin
            pool_errors++;
            $display("  pool file %0d released below zero at cycle %0d", index, cycle);
          end else begin
            pool_count[index]--;
          end
        end
      end
      if (assign_valid && assign_ready) begin
        int found;
        file = int'(assign_file);
        if (!pool_resident(assign_tag, found)) begin
          pool_tag[file] = assign_tag;
          pool_valid[file] <= 1'b0;
          pool_loading   = file;
          pool_load_left = POOL_LOAD_CYCLES;
          pool_loads++;
        end
        pool_count[file]++;
      end

      // Finish a load
      if (pool_loading >= 0) begin
        pool_load_left--;
        if (pool_load_left <= 0) begin
          pool_valid[pool_loading] <= 1'b1;
          pool_loading = -1;
        end
      end
    end
    if (load_wait && counting) load_wait_cycles++;
    // Count cycles whose file select names no pool file, which the bank must never see
    if (rst_n && counting && job_config.blend && read_file >= POOL_INDEX_WIDTH'(POOL_FILES)) begin
      read_outside_cycles++;
    end

    // Give the named file and half one cycle later, scrambled unless a tree pass reads it
    for (int index = 0; index < COEF_COUNT; index++) begin
      if (u_gabor.blend_pass.valid && u_gabor.blend_pass.foreground && pool_valid[read_file] &&
          read_odd && index < COEF_COUNT - 1) begin
        pool_coefficients[index] <= odd_file_coefficient(pool_tag[read_file], index);
      end else if (u_gabor.blend_pass.valid && u_gabor.blend_pass.foreground &&
                   pool_valid[read_file] && !read_odd) begin
        pool_coefficients[index] <=
            COEF_WIDTH'(ref_coefficient(int'(pool_tag[read_file].kernel),
                                        int'(pool_tag[read_file].transform), index));
      end else begin
        pool_coefficients[index] <= COEF_WIDTH'(pool_scramble ^ (32'(index) * 32'h9E37_79B9));
      end
    end
  end

  assign coefficients = job_config.blend ? pool_coefficients :
      odd_selected_r ? odd_coefficients : bank_coefficients;

  // Frame, records and kernels of the current job
  logic [PIXEL_WIDTH-1:0] frame[MAX_FRAME_HEIGHT][MAX_FRAME_WIDTH];
  logic [RECORD_WIDTH-1:0] records[MAX_BLOCKS];
  logic [KSRAM_DATA_WIDTH-1:0] kernels[KSRAM_DEPTH];

  // Frame-buffer write port
  logic fbuf_write_valid;
  logic [ROW_WIDTH-1:0] fbuf_write_row;
  logic [COL_WORD_WIDTH-1:0] fbuf_write_col_word;
  logic [FBUF_DATA_WIDTH-1:0] fbuf_write_data;
  logic model_tile_valid;
  logic [FBUF_BANKS-1:0][FBUF_DATA_WIDTH-1:0] model_tile_data;
  logic [TILE_LATENCY-1:0] model_valid;
  logic [FBUF_BANKS-1:0][FBUF_DATA_WIDTH-1:0] model_data[TILE_LATENCY];
  logic fbuf_tile_valid;
  logic [FBUF_BANKS-1:0][FBUF_DATA_WIDTH-1:0] fbuf_tile_data;
  logic gather_ready;
  logic gather_valid;
  logic [GATHER_SAMPLES-1:0][PIXEL_WIDTH-1:0] gather_pixels;
  logic [GATHER_TAG_WIDTH-1:0] gather_tag;

  // Keep the ports idle before the first reset edge, since the RAM model checks
  // addresses even then
  ngb_fbuf u_fbuf (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_height        (job_config.height),
      .i_write_valid   (fbuf_write_valid || (gabor_write_valid && rst_n)),
      .i_write_row     (fbuf_write_valid ? fbuf_write_row : gabor_write_row),
      .i_write_col_word(fbuf_write_valid ? fbuf_write_col_word : gabor_write_col_word),
      .i_write_data    (fbuf_write_valid ? fbuf_write_data : gabor_write_data),
      .i_tile_valid    (tile_valid && rst_n),
      .i_tile_request  (tile_request),
      .o_tile_valid    (fbuf_tile_valid),
      .o_tile_data     (fbuf_tile_data),
      .i_gather_valid  (1'b0),
      .i_gather_samples('0),
      .i_gather_tag    ('0),
      .o_gather_ready  (gather_ready),
      .o_gather_valid  (gather_valid),
      .o_gather_pixels (gather_pixels),
      .o_gather_tag    (gather_tag)
  );

  // Behavioural tile model, lanes TILE_LATENCY cycles after the request, with the
  // words written up to the request
  always @(posedge clk) begin
    model_valid[0] <= tile_valid;
    for (int stage = 1; stage < TILE_LATENCY; stage++) begin
      model_valid[stage] <= model_valid[stage-1];
      model_data[stage]  <= model_data[stage-1];
    end
    if (gabor_write_valid) begin
      for (int pixel_index = 0; pixel_index < PIXELS_PER_WORD; pixel_index++) begin
        frame[gabor_write_row][8*gabor_write_col_word+pixel_index] =
            gabor_write_data[8*pixel_index+:8];
      end
    end
    if (tile_valid) begin
      for (int lane = 0; lane < FBUF_BANKS; lane++) begin
        int row;
        row = int'(tile_request.first_row) + lane;
        if (row < 0) row = 0;
        if (row > int'(job_config.height) - 1) row = int'(job_config.height) - 1;
        for (int pixel_index = 0; pixel_index < PIXELS_PER_WORD; pixel_index++) begin
          model_data[0][lane][8*pixel_index+:8] <= frame[row][8*tile_request.col_word+pixel_index];
        end
      end
    end
  end

  assign model_tile_valid = model_valid[TILE_LATENCY-1];
  assign model_tile_data  = model_data[TILE_LATENCY-1];

  // Scramble the bank outputs in every cycle that follows no read, as a RAM
  // whose output is not held would, so that gabor must keep what it needs
  logic [FBUF_BANKS-1:0][FBUF_DATA_WIDTH-1:0] scrambled_data;
  int                                         scrambled_cycles;

  always @(posedge clk) begin
    for (int lane = 0; lane < FBUF_BANKS; lane++) begin
      scrambled_data[lane] <= {$urandom, $urandom};
    end
    if (counting && !tile_response_valid) scrambled_cycles++;
  end

  assign tile_response_valid = USE_FBUF ? fbuf_tile_valid : model_tile_valid;
  assign tile_data = !tile_response_valid ? scrambled_data :
      USE_FBUF ? fbuf_tile_data : model_tile_data;

  // Check the frame buffer against the model
  always @(posedge clk) begin
    if (USE_FBUF && rst_n && model_tile_valid &&
        (!fbuf_tile_valid || fbuf_tile_data != model_tile_data)) begin
      $display("  frame buffer tile differs from the model at cycle %0d", cycle);
      tile_errors++;
    end
  end

  // Check each written word against the reference normalization, once per word
  int   write_errors;
  int   words_written;
  logic word_written  [MAX_FRAME_HEIGHT][MAX_FRAME_WIDTH / PIXELS_PER_WORD];

  always @(posedge clk) begin
    if (rst_n && gabor_write_valid) begin
      int y;
      int word;
      y    = int'(gabor_write_row);
      word = int'(gabor_write_col_word);
      words_written++;
      if (fbuf_write_valid || tile_valid) begin
        write_errors++;
        $display("  write of row %0d word %0d collides with another port at cycle %0d", y, word,
                 cycle);
      end
      if (word_written[y][word] === 1'b1) begin
        write_errors++;
        $display("  row %0d word %0d written twice", y, word);
      end
      word_written[y][word] = 1'b1;
      for (int pixel_index = 0; pixel_index < PIXELS_PER_WORD; pixel_index++) begin
        int expected;
        expected = ref_normalized_pixel(y, PIXELS_PER_WORD * word + pixel_index) & 255;
        if (int'(gabor_write_data[8*pixel_index+:8]) != expected) begin
          write_errors++;
          if (write_errors <= 8) begin
            $display("  row %0d pixel %0d normalized to %0d, expected %0d", y,
                     PIXELS_PER_WORD * word + pixel_index, gabor_write_data[8*pixel_index+:8],
                     expected);
          end
        end
      end
    end
  end

  // Check the order of write-backs and strip reads. A strip tile starts on an
  // odd row and a pre-pass tile on a multiple of 16.
  bit reach               [MAX_FRAME_HEIGHT / 16][MAX_FRAME_WIDTH / PIXELS_PER_WORD];
  int order_errors;
  int strips_read_rows;
  int overlap_writes;
  int credit_stall_writes;
  int strips_started;

  always @(posedge clk) begin
    if (rst_n && counting && tile_valid && tile_request.first_row[0]) begin
      int last_row;
      int last_block_row;
      last_row = int'(tile_request.first_row) + 15;
      if (last_row > int'(job_config.height) - 1) last_row = int'(job_config.height) - 1;
      last_block_row = last_row / 16;
      if (last_block_row + 1 > strips_read_rows) strips_read_rows = last_block_row + 1;
      strips_started = 1;
      // Check every tile of the block rows read is written back
      if (tile_request.col_word == '0) begin
        for (int br = 0; br <= last_block_row; br++) begin
          for (int word = 0; word < int'(job_config.width) / PIXELS_PER_WORD; word++) begin
            if (!reach[br][word]) continue;
            for (int y = 16 * br; y < 16 * br + 16; y++) begin
              if (word_written[y][word] !== 1'b1) begin
                order_errors++;
                if (order_errors <= 4) begin
                  $display("  strip of first row %0d reads row %0d word %0d before its write-back",
                           tile_request.first_row, y, word);
                end
              end
            end
          end
        end
      end
    end
    if (rst_n && counting && gabor_write_valid) begin
      if (int'(gabor_write_row) / 16 < strips_read_rows) begin
        order_errors++;
        if (order_errors <= 4) begin
          $display("  row %0d written back after a strip read its block row", gabor_write_row);
        end
      end
      if (strips_started != 0) overlap_writes++;
      if (u_gabor.u_issue.state_r == u_gabor.u_issue.ISSUE_RUN && !u_gabor.u_issue.credits_ok) begin
        credit_stall_writes++;
      end
    end
  end

  // Decide whether any foreground output reads a tile
  function automatic bit tile_reached(job_t job, int block_row, int word);
    int bw;
    int bh;
    bw = job.width / 16;
    bh = job.height / 16;
    for (int br = block_row - 1; br <= block_row + 1; br++) begin
      for (int bc = 0; bc < bw; bc++) begin
        block_record_t record;
        if (br < 0 || br >= bh) continue;
        record = block_record_t'(records[br*bw+bc]);
        // Outputs of block bc read columns 16 bc - 7 to 16 bc + 22
        if (record.foreground && 16 * bc - 7 <= PIXELS_PER_WORD * word + 7 &&
            16 * bc + 22 >= PIXELS_PER_WORD * word) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // Grant block-map reads with a chosen probability
  int   grant_percent;
  logic grant_allow_r;

  assign bmap_grant = bmap_valid && grant_allow_r;

  always @(posedge clk) begin
    grant_allow_r   <= ($urandom_range(99) < grant_percent);
    bmap_read_valid <= bmap_grant && !bmap_request.write;
    if (bmap_grant) begin
      bmap_read_data <= records[bmap_request.address];
    end
  end

  // Collect bytes and return credits
  int unsigned        cycle;
  credit_mode_e       credit_mode;
  int                 bytes_received;
  logic         [7:0] received           [MAX_FRAME_WIDTH * MAX_FRAME_HEIGHT];
  logic               received_foreground[MAX_FRAME_WIDTH * MAX_FRAME_HEIGHT];
  int                 credit_due         [                                 $];
  int                 last_due;
  int                 start_cycle;
  int                 first_byte_cycle;
  int                 strip_end_cycle    [                                 $];
  credit_mode_e       odd_credit_mode;
  int                 odd_bytes_received;
  logic         [7:0] odd_received       [MAX_FRAME_WIDTH * MAX_FRAME_HEIGHT];
  int                 odd_credit_due     [                                 $];
  int                 last_odd_due;
  int                 tree_cycles;
  int                 norm_cycles;
  logic               counting;

  // Count each clock gate's edges and the cycles its enable is high.
  // A gate may pass an edge only in a cycle whose enable is high.
  localparam int FIXED_GATES = 6;
  localparam int GATES = FIXED_GATES + ngb_gabor_pkg::TREE_STAGES;
  int gate_edges  [GATES];
  int gate_enables[GATES];

  always @(posedge u_gabor.u_prenorm.u_difference_gate.o_clk) if (counting) gate_edges[0]++;
  always @(posedge u_gabor.u_prenorm.u_product_gate.o_clk) if (counting) gate_edges[1]++;
  always @(posedge u_gabor.u_column.u_select_gate.o_clk) if (counting) gate_edges[2]++;
  always @(posedge u_gabor.u_column.u_column_gate.o_clk) if (counting) gate_edges[3]++;
  always @(posedge u_gabor.u_window.u_window_gate.o_clk) if (counting) gate_edges[4]++;
  always @(posedge u_gabor.u_prenorm.u_buffer_gate.o_clk) if (counting) gate_edges[5]++;

  always @(posedge clk) begin
    if (counting) begin
      gate_enables[0] += int'(u_gabor.u_prenorm.u_difference_gate.i_enable);
      gate_enables[1] += int'(u_gabor.u_prenorm.u_product_gate.i_enable);
      gate_enables[2] += int'(u_gabor.u_column.u_select_gate.i_enable);
      gate_enables[3] += int'(u_gabor.u_column.u_column_gate.i_enable);
      gate_enables[4] += int'(u_gabor.u_window.u_window_gate.i_enable);
      gate_enables[5] += int'(u_gabor.u_prenorm.u_buffer_gate.i_enable);
    end
  end

  for (genvar stage = 0; stage < ngb_gabor_pkg::TREE_STAGES; stage++) begin : g_tree_gate
    always @(posedge u_gabor.u_tree.g_gate[stage].u_stage_gate.o_clk) begin
      if (counting) gate_edges[FIXED_GATES+stage]++;
    end
    always @(posedge clk) begin
      if (counting) begin
        gate_enables[FIXED_GATES+stage] += int'(u_gabor.u_tree.g_gate[stage].u_stage_gate.i_enable);
      end
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    credit_return <= 1'b0;
    if (credit_due.size() > 0 && credit_due[0] <= int'(cycle)) begin
      credit_return <= 1'b1;
      void'(credit_due.pop_front());
    end
    if (counting) begin
      tree_cycles += int'(tree_enable);
      norm_cycles += int'(norm_enable);
    end
    if (pixel_valid) begin
      if (bytes_received == 0) begin
        first_byte_cycle = int'(cycle);
      end
      if (bytes_received < MAX_FRAME_WIDTH * MAX_FRAME_HEIGHT) begin
        received[bytes_received] = pixel;
        received_foreground[bytes_received] = pixel_foreground;
      end
      bytes_received++;
      if (bytes_received % (2 * int'(job_config.width)) == 0) begin
        strip_end_cycle.push_back(int'(cycle));
      end
      if (bytes_received % CREDIT_RETURN_BYTES == 0) begin
        int due;
        case (credit_mode)
          CREDITS_FAST:   due = int'(cycle) + 1;
          CREDITS_RANDOM: due = int'(cycle) + int'($urandom_range(40));
          default:        due = int'(cycle) + 100 + int'($urandom_range(400));
        endcase
        if (credit_mode == CREDITS_STARVED && due < last_due + 24) begin
          due = last_due + 24;
        end
        if (due <= last_due) begin
          due = last_due + 1;
        end
        last_due = due;
        credit_due.push_back(due);
      end
    end
  end

  // Collect odd bytes and return their credits, with delays from a stream of
  // their own so that the even lane sees the same delays with or without them
  always @(posedge clk) begin
    odd_credit_return <= 1'b0;
    if (odd_credit_due.size() > 0 && odd_credit_due[0] <= int'(cycle)) begin
      odd_credit_return <= 1'b1;
      void'(odd_credit_due.pop_front());
    end
    if (odd_valid) begin
      if (odd_bytes_received < MAX_FRAME_WIDTH * MAX_FRAME_HEIGHT) begin
        odd_received[odd_bytes_received] = odd_pixel;
      end
      odd_bytes_received++;
      if (odd_bytes_received % CREDIT_RETURN_BYTES == 0) begin
        int due;
        case (odd_credit_mode)
          CREDITS_FAST:   due = int'(cycle) + 1;
          CREDITS_RANDOM: due = int'(cycle) + int'(odd_random.range(40, 0));
          default:        due = int'(cycle) + 100 + int'(odd_random.range(400, 0));
        endcase
        if (odd_credit_mode == CREDITS_STARVED && due < last_odd_due + 24) begin
          due = last_odd_due + 24;
        end
        if (due <= last_odd_due) begin
          due = last_odd_due + 1;
        end
        last_odd_due = due;
        odd_credit_due.push_back(due);
      end
    end
  end

  ngb_unit_tally tally = new("gabor");
  int tile_errors;

  // Write all kernel words through the load port
  task automatic load_kernels();
    for (int word = 0; word < KSRAM_DEPTH; word++) begin
      load_valid   <= 1'b1;
      load_address <= KSRAM_ADDR_WIDTH'(word);
      load_data    <= kernels[word];
      @(posedge clk);
      for (int lane = 0; lane < KERNEL_LANES; lane++) begin
        if (word < KERNEL_SET_WORDS) begin
          ref_set_kernel_lane(word, lane, int'(kernels[word][32*lane+:32]));
        end else begin
          ref_set_odd_kernel_lane(word - KERNEL_SET_WORDS, lane, int'(kernels[word][32*lane+:32]));
        end
      end
    end
    load_valid <= 1'b0;
    @(posedge clk);
  endtask

  task automatic random_kernels();
    for (int word = 0; word < KSRAM_DEPTH; word++) begin
      for (int lane = 0; lane < KERNEL_LANES; lane++) begin
        kernels[word][32*lane+:32] = $urandom;
      end
    end
    // Store -512, which the bank reads as -511, in one coefficient of each odd kernel
    for (int kernel = 0; kernel < KERNEL_COUNT; kernel++) begin
      int coefficient;
      coefficient = (7 * kernel + 3) % ODD_COEF_COUNT;
      kernels[KERNEL_SET_WORDS+KERNEL_WORDS*kernel+coefficient/COEFS_PER_WORD]
          [COEF_WIDTH*(coefficient%COEFS_PER_WORD)+:COEF_WIDTH] = COEF_MOST_NEGATIVE;
    end
  endtask

  // Read the even kernels from the file, and keep the odd kernels random
  task automatic file_kernels();
    logic [63:0] beats[2*KERNEL_SET_WORDS];
    $readmemh(KERNEL_FILE, beats);
    for (int word = 0; word < KERNEL_SET_WORDS; word++) begin
      kernels[word] = {beats[2*word+1], beats[2*word]};
      if ($isunknown(kernels[word])) begin
        $fatal(1, "cannot read %s", KERNEL_FILE);
      end
    end
  endtask

  // Write the frame through the frame-buffer write port
  task automatic write_frame(job_t job);
    job_config.height = SIZE_WIDTH'(job.height);
    for (int y = 0; y < job.height; y++) begin
      for (int word = 0; word < job.width / PIXELS_PER_WORD; word++) begin
        @(negedge clk);
        fbuf_write_valid    = 1'b1;
        fbuf_write_row      = ROW_WIDTH'(y);
        fbuf_write_col_word = COL_WORD_WIDTH'(word);
        for (int pixel_index = 0; pixel_index < PIXELS_PER_WORD; pixel_index++) begin
          fbuf_write_data[8*pixel_index+:8] = frame[y][PIXELS_PER_WORD*word+pixel_index];
        end
      end
    end
    @(negedge clk);
    fbuf_write_valid = 1'b0;
  endtask

  // Decide whether a block is foreground
  function automatic bit block_foreground(job_t job, int br, int bc);
    int bw;
    int bh;
    int background_target;
    int cut;
    bw = job.width / 16;
    bh = job.height / 16;
    background_target = (bw * bh * 2) / 5;
    case (job.mask)
      MASK_NONE:      return 1'b0;
      MASK_RANDOM:    return $urandom_range(1) == 1;
      MASK_CHECKER:   return ((br + bc) % 2) == 0;
      MASK_STAIRCASE: return (bc >= br / 2) && (bc <= br / 2 + 3) || (bc + br / 3 == bw - 1);
      // Two background block rows, then two foreground ones
      MASK_BANDS:     return (br / 2) % 2 == 1;
      MASK_PARTIAL: begin
        // Left columns background, 40% of blocks
        cut = background_target / bh;
        return !(bc < cut || (bc == cut && br < background_target - cut * bh));
      end
      MASK_SPLIT: begin
        // Background gap in the middle, 40% of blocks
        cut = background_target / bh;
        return !((bc >= (bw - cut) / 2 && bc < (bw - cut) / 2 + cut) ||
                 (bc == (bw - cut) / 2 + cut && br < background_target - cut * bh));
      end
      default:        return 1'b1;
    endcase
  endfunction

  // Build frame and records of a job
  task automatic build_job(job_t job);
    int bw;
    bw = job.width / 16;
    ref_reset(job.width, job.height);
    for (int y = 0; y < job.height; y++) begin
      for (int x = 0; x < job.width; x++) begin
        int value;
        if (job.ridges) begin
          value = 128 + int'(90.0 * $cos(0.9 * x + 0.4 * y + 0.002 * x * y));
        end else begin
          value = int'($urandom_range(255));
        end
        frame[y][x] = 8'(value);
        ref_set_pixel(y, x, value);
      end
    end
    write_frame(job);
    write_errors  = 0;
    words_written = 0;
    for (int y = 0; y < MAX_FRAME_HEIGHT; y++) begin
      for (int word = 0; word < MAX_FRAME_WIDTH / PIXELS_PER_WORD; word++) begin
        word_written[y][word] = 1'b0;
      end
    end
    for (int br = 0; br < job.height / 16; br++) begin
      for (int bc = 0; bc < bw; bc++) begin
        block_record_t record;
        int            block;
        int            combination;
        block = br * bw + bc;
        record.foreground = block_foreground(job, br, bc);
        record.orientation = 4'($urandom_range(15));
        record.frequency = 3'($urandom_range(7));
        record.coherence = 8'($urandom_range(255));
        record.mean = 8'($urandom_range(60, 200));
        record.gain = ($urandom_range(3) == 0) ? 8'($urandom_range(255)) :
            8'($urandom_range(8, 48));
        if (job.mask == MASK_ALTERNATE) begin
          record.orientation = (bc % 2 == 0) ? 4'd3 : 4'd9;
          record.frequency   = (bc % 2 == 0) ? 3'd2 : 3'd5;
        end
        if (job.mask == MASK_UNIFORM) begin
          record.orientation = 4'd11;
          record.frequency   = 3'd6;
        end
        if (job.mask == MASK_BINS) begin
          combination        = (job.bins_offset + block) % 128;
          record.orientation = 4'(combination % 16);
          record.frequency   = 3'(combination / 16);
        end
        records[block] = record;
        ref_set_record(block, int'(record));
      end
    end
  endtask

  // Clear the order and overlap counts and find the tiles that must be written back
  task automatic clear_order_checks(job_t job);
    for (int br = 0; br < MAX_FRAME_HEIGHT / 16; br++) begin
      for (int word = 0; word < MAX_FRAME_WIDTH / PIXELS_PER_WORD; word++) begin
        reach[br][word] = (br < job.height / 16 && word < job.width / PIXELS_PER_WORD) ?
            tile_reached(job, br, word) : 1'b0;
      end
    end
    order_errors        = 0;
    strips_read_rows    = 0;
    overlap_writes      = 0;
    credit_stall_writes = 0;
    strips_started      = 0;
    scrambled_cycles    = 0;
  endtask

  // Count the distinct kernels of the half block of output column x in strip s
  function automatic int blend_kernels(job_t job, int strip, int x);
    int bw;
    int bh;
    int by;
    int bx;
    int ny;
    int nx;
    int tags[4];
    int rows[4];
    int cols[4];
    int count;
    block_record_t own;
    bw   = job.width / 16;
    bh   = job.height / 16;
    by   = (2 * strip) / 16;
    bx   = x / 16;
    ny   = ((2 * strip) % 16 < 8) ? by - 1 : by + 1;
    nx   = (x % 16 < 8) ? bx - 1 : bx + 1;
    own  = block_record_t'(records[by*bw+bx]);
    rows = '{by, by, ny, ny};
    cols = '{bx, nx, bx, nx};
    if (!own.foreground) return 1;
    count = 0;
    for (int block = 0; block < 4; block++) begin
      block_record_t record;
      block_record_t neighbour;
      record = own;
      if (rows[block] >= 0 && rows[block] < bh && cols[block] >= 0 && cols[block] < bw) begin
        neighbour = block_record_t'(records[rows[block]*bw+cols[block]]);
        if (neighbour.foreground) record = neighbour;
      end
      tags[block] = kernel_tag(record);
      count++;
      for (int other = 0; other < block; other++) begin
        if (tags[other] == tags[block]) begin
          count--;
          break;
        end
      end
    end
    return count;
  endfunction

  // Canonical kernel and transform of a record as one number
  function automatic int kernel_tag(block_record_t record);
    int o;
    int t;
    bin_kernel(int'(record.orientation), o, t);
    return 8 * (8 * o + int'(record.frequency)) + t;
  endfunction

  // Count the cycles of strip s, 28 + sum of P(c) over its columns, with P = 2K
  // and P = 4K for a foreground column in quad mode (K = 1 in plain mode)
  function automatic int strip_formula(job_t job, int strip);
    int strip_cycles;
    strip_cycles = 28;
    for (int x = 0; x < job.width; x++) begin
      block_record_t own;
      int kernels;
      own = block_record_t'(records[(2*strip/16)*(job.width/16)+x/16]);
      kernels = job.blend ? blend_kernels(job, strip, x) : 1;
      strip_cycles += (job.quad && own.foreground) ? 4 * kernels : 2 * kernels;
    end
    return strip_cycles;
  endfunction

  // Find whether the last column of a strip is foreground
  function automatic bit last_foreground(job_t job, int strip);
    block_record_t own;
    own = block_record_t'(records[(2*strip/16)*(job.width/16)+job.width/16-1]);
    return own.foreground;
  endfunction

  // Check the strips take 28 + sum of P(c) cycles, plus the cycles spent waiting for loads
  task automatic check_blend_timing(job_t job, int pass_cycles, inout bit ok);
    int formula;
    int strips_formula;
    int measured;
    formula = 0;
    strips_formula = 0;
    for (int strip = 0; strip < job.height / 2; strip++) begin
      int strip_cycles;
      strip_cycles = strip_formula(job, strip);
      formula += strip_cycles;
      if (strip >= 1) strips_formula += strip_cycles;
    end
    measured = strip_end_cycle.size() > 1 ?
        strip_end_cycle[strip_end_cycle.size()-1] - strip_end_cycle[0] : 0;
    $display(
        "  %s: blend mode, %0d pass-3 cycles, formula 28 + sum P = %0d, %0d load waits, %0d loads",
        job.name, pass_cycles, formula, load_wait_cycles, pool_loads);
    if (job.check_timing && (measured < strips_formula ||
                             measured > strips_formula + load_wait_cycles)) begin
      $display("  %s: strips 1 to %0d took %0d cycles, formula %0d with %0d load waits", job.name,
               job.height / 2 - 1, measured, strips_formula, load_wait_cycles);
      ok = 1'b0;
    end
  endtask

  // Run one job and compare every byte
  // Row and column of a byte of the strip order, two rows a column
  function automatic void strip_position(job_t job, int index, output int y, output int x);
    int strip = index / (2 * job.width);
    int position = index % (2 * job.width);
    x = position / 2;
    y = 2 * strip + position % 2;
  endfunction

  task automatic run_job(job_t job);
    int mismatches;
    int watchdog;
    int strips;
    int strip_cycles;
    int pass_cycles;
    int expected_cycles;
    int timing_errors;
    int expected_words;
    bit ok;
    build_job(job);
    ref_run_quad(job.output_shift, job.output_offset, job.fill_value, int'(job.blend),
                 job.odd_shift);
    job_config               = '0;
    job_config.blend         = job.blend;
    job_config.quad          = job.quad;
    job_config.odd_shift     = 5'(job.odd_shift);
    job_config.width         = SIZE_WIDTH'(job.width);
    job_config.height        = SIZE_WIDTH'(job.height);
    job_config.output_shift  = 5'(job.output_shift);
    job_config.output_offset = 8'(job.output_offset);
    job_config.fill_value    = 8'(job.fill_value);
    grant_percent            = job.grant_percent;
    credit_mode              = job.credits;
    odd_credit_mode          = job.odd_credits;
    bytes_received           = 0;
    odd_bytes_received       = 0;
    credit_due.delete();
    odd_credit_due.delete();
    strip_end_cycle.delete();
    last_due    = 0;
    last_odd_due = 0;
    tree_cycles = 0;
    norm_cycles = 0;
    gate_edges = '{default: 0};
    gate_enables = '{default: 0};
    load_wait_cycles = 0;
    read_outside_cycles = 0;
    pool_loads = 0;
    pool_errors = 0;
    clear_order_checks(job);
    @(posedge clk);
    start <= 1'b1;
    counting <= 1'b1;
    start_cycle = int'(cycle);
    @(posedge clk);
    start <= 1'b0;
    watchdog = 0;
    do begin
      @(posedge clk);
      watchdog++;
    end while (busy && watchdog < WATCHDOG_CYCLES);
    counting <= 1'b0;
    pass_cycles = int'(cycle) - start_cycle;
    ok = 1'b1;
    if (watchdog >= WATCHDOG_CYCLES) begin
      $display("  %s: watchdog expired after %0d cycles", job.name, watchdog);
      ok = 1'b0;
    end
    repeat (4) @(posedge clk);

    // Compare bytes in strip order
    if (bytes_received != job.width * job.height) begin
      $display("  %s: received %0d bytes, expected %0d", job.name, bytes_received,
               job.width * job.height);
      ok = 1'b0;
    end
    mismatches = 0;
    for (int index = 0; index < bytes_received && index < job.width * job.height; index++) begin
      int y;
      int x;
      int expected;
      strip_position(job, index, y, x);
      expected = ref_output(y, x);
      if (received_foreground[index] != ((records[(y/16)*(job.width/16)+x/16] & MASK_FOREGROUND) != 0))
      begin
        mismatches++;
        if (mismatches <= 8) begin
          $display("  %s: byte (%0d, %0d) foreground %0b, block record %08x", job.name, y, x,
                   received_foreground[index], records[(y/16)*(job.width/16)+x/16]);
        end
      end
      if (int'(received[index]) != expected) begin
        mismatches++;
        if (mismatches <= 8) begin
          $display("  %s: byte (%0d, %0d) seen %0d expected %0d, block record %08x", job.name, y,
                   x, received[index], expected, records[(y/16)*(job.width/16)+x/16]);
        end
      end
    end
    if (mismatches != 0) begin
      $display("  %s: %0d mismatching bytes", job.name, mismatches);
      ok = 1'b0;
    end

    // Compare odd bytes in strip order, or expect none without quad mode
    if (odd_bytes_received != (job.quad ? job.width * job.height : 0)) begin
      $display("  %s: received %0d odd bytes, expected %0d", job.name, odd_bytes_received,
               job.quad ? job.width * job.height : 0);
      ok = 1'b0;
    end
    mismatches = 0;
    for (int index = 0; index < odd_bytes_received && index < job.width * job.height; index++) begin
      int y;
      int x;
      int expected;
      strip_position(job, index, y, x);
      expected = ref_odd_output(y, x) & 255;
      if (int'(odd_received[index]) != expected) begin
        mismatches++;
        if (mismatches <= 8) begin
          $display("  %s: odd byte (%0d, %0d) seen %0d expected %0d, block record %08x", job.name,
                   y, x, $signed(odd_received[index]), $signed(8'(expected)),
                   records[(y/16)*(job.width/16)+x/16]);
        end
      end
    end
    if (mismatches != 0) begin
      $display("  %s: %0d mismatching odd bytes", job.name, mismatches);
      ok = 1'b0;
    end
    if (odd_range_errors != 0) begin
      $display("  %s: %0d odd coefficients outside 10 bits", job.name, odd_range_errors);
      ok = 1'b0;
      odd_range_errors = 0;
    end
    if (job.quad) begin
      $display("  %s: %0d odd bytes compared", job.name, odd_bytes_received);
    end
    if (odd_follow_errors != 0) begin
      $display("  %s: odd half lost the bank's kernel %0d times", job.name, odd_follow_errors);
      ok = 1'b0;
      odd_follow_errors = 0;
    end
    if (tile_errors != 0) begin
      $display("  %s: %0d tiles differ between frame buffer and model", job.name, tile_errors);
      ok = 1'b0;
      tile_errors = 0;
    end

    // Check exactly the tiles that foreground outputs read were normalized
    expected_words = 0;
    for (int br = 0; br < job.height / 16; br++) begin
      for (int word = 0; word < job.width / PIXELS_PER_WORD; word++) begin
        bit reached;
        reached = tile_reached(job, br, word);
        if (reached) expected_words += 16;
        for (int y = 16 * br; y < 16 * br + 16; y++) begin
          if (word_written[y][word] !== reached) begin
            write_errors++;
            if (write_errors <= 8) begin
              $display("  %s: row %0d word %0d written %0b, read by a foreground output %0b",
                       job.name, y, word, word_written[y][word], reached);
            end
          end
        end
      end
    end
    if (write_errors != 0) begin
      $display("  %s: %0d write-back errors", job.name, write_errors);
      ok = 1'b0;
    end
    $display("  %s: %0d words normalized and written back, %0d expected", job.name, words_written,
             expected_words);

    // Check write-backs against strip reads and report the overlap
    $display("  %s: %0d words written back while strips ran, %0d while they waited for credits",
             job.name, overlap_writes, credit_stall_writes);
    $display("  %s: bank outputs scrambled in %0d cycles", job.name, scrambled_cycles);
    if (order_errors != 0) begin
      $display("  %s: %0d strip reads or write-backs out of order", job.name, order_errors);
      ok = 1'b0;
    end
    if (job.check_overlap && overlap_writes == 0) begin
      $display("  %s: no write-back overlapped the strips", job.name);
      ok = 1'b0;
    end
    if (job.check_credit_overlap && credit_stall_writes == 0) begin
      $display("  %s: no write-back while the strips waited for credits", job.name);
      ok = 1'b0;
    end

    // Check the pool counts return to zero
    if (job.blend) begin
      int held;
      held = 0;
      for (int index = 0; index < POOL_FILES; index++) held += pool_count[index];
      if (held != 0 || pool_errors != 0) begin
        $display("  %s: %0d file counts left, %0d release errors", job.name, held, pool_errors);
        ok = 1'b0;
      end
      $display("  %s: file select outside the pool in %0d cycles", job.name, read_outside_cycles);
      if (read_outside_cycles != 0) ok = 1'b0;
      check_blend_timing(job, pass_cycles, ok);
    end

    // Check 2W + 28 cycles per strip, or 28 + sum of P(c) in quad mode
    strips = job.height / 2;
    strip_cycles = 2 * job.width + 28;
    timing_errors = 0;
    if (job.check_timing && !job.blend) begin
      for (int strip = 1; strip < strip_end_cycle.size(); strip++) begin
        int expected_strip;
        expected_strip = job.quad ? strip_formula(job, strip) : strip_cycles;
        // The last even byte of a quad strip leaves two cycles before the end
        // of its step when the last column is foreground
        if (job.quad) begin
          expected_strip += 2 *
              (int'(last_foreground(job, strip - 1)) - int'(last_foreground(job, strip)));
        end
        if (strip_end_cycle[strip] - strip_end_cycle[strip-1] != expected_strip) begin
          timing_errors++;
          if (timing_errors <= 4) begin
            $display("  %s: strip %0d took %0d cycles, expected %0d", job.name, strip,
                     strip_end_cycle[strip] - strip_end_cycle[strip-1], expected_strip);
          end
        end
      end
      if (timing_errors != 0) ok = 1'b0;
    end
    expected_cycles = 0;
    for (int strip = 0; strip < strips; strip++) begin
      expected_cycles += (job.quad && !job.blend) ? strip_formula(job, strip) : strip_cycles;
    end
    if (job.quad && !job.blend) begin
      $display("  %s: quad mode, %0d pass-3 cycles, formula 28 + sum P = %0d", job.name,
               pass_cycles, expected_cycles);
    end
    $display("  %s: %0d x %0d, %0d pass-3 cycles = %0d + %0d, first byte after %0d", job.name,
             job.width, job.height, pass_cycles, expected_cycles, pass_cycles - expected_cycles,
             first_byte_cycle - start_cycle);
    $display("  %s: tree enable %0d cycles (%0.1f%%), norm enable %0d cycles (%0.1f%%)", job.name,
             tree_cycles, 100.0 * tree_cycles / pass_cycles, norm_cycles,
             100.0 * norm_cycles / pass_cycles);
    // Check that no clock gate passed an edge while its enable was low
    $display("  %s: gated clock edges, pre-pass %0d, buffer %0d, column %0d, window %0d, tree %0d",
             job.name, gate_edges[0], gate_edges[5], gate_edges[2], gate_edges[4],
             gate_edges[FIXED_GATES]);
    for (int gate = 0; gate < GATES; gate++) begin
      if (gate_edges[gate] > gate_enables[gate]) begin
        $display("  %s: clock gate %0d passed %0d edges, its enable was high %0d cycles", job.name,
                 gate, gate_edges[gate], gate_enables[gate]);
        ok = 1'b0;
      end
    end
    if (job.check_budget && job.quad) begin
      // The cycle target is measured with quad mode clear, so a quad job only reports
      $display("  %s: %0d pass-3 cycles in quad mode, reported against no target", job.name,
               pass_cycles);
    end else if (job.check_budget) begin
      int limit;
      limit = PASS3_TARGET_CYCLES + PASS3_TARGET_CYCLES * PASS3_TOLERANCE_PERCENT / 100;
      if (pass_cycles > limit) begin
        $display("  %s: %0d pass-3 cycles, over %0d (%0d within %0d%%)", job.name, pass_cycles,
                 limit, PASS3_TARGET_CYCLES, PASS3_TOLERANCE_PERCENT);
        ok = 1'b0;
      end else begin
        $display("  %s: %0d pass-3 cycles, within %0d (%0d within %0d%%)", job.name, pass_cycles,
                 limit, PASS3_TARGET_CYCLES, PASS3_TOLERANCE_PERCENT);
      end
    end
    if (job.check_ratio && (tree_cycles * 100 > TREE_TARGET_PERCENT * pass_cycles ||
                            norm_cycles * 100 > TREE_TARGET_PERCENT * pass_cycles)) begin
      $display("  %s: enable ratio above %0d%%", job.name, TREE_TARGET_PERCENT);
      ok = 1'b0;
    end
    tally.judge(job.name, ok);
  endtask

  // Abort or reset a job midway and check busy falls. With wait_overlap the
  // stop comes once the strips run and the pre-pass has written back beside them.
  task automatic run_abort(job_t job, int abort_after, bit wait_overlap = 1'b0,
                           bit use_reset = 1'b0);
    int idle_cycles;
    int wait_cycles;
    bit prenorm_busy_at_stop;
    string what;
    build_job(job);
    ref_run(job.output_shift, job.output_offset, job.fill_value);
    job_config           = '0;
    job_config.blend     = job.blend;
    job_config.quad      = job.quad;
    job_config.odd_shift = 5'(job.odd_shift);
    job_config.width     = SIZE_WIDTH'(job.width);
    job_config.height    = SIZE_WIDTH'(job.height);
    credit_mode          = job.credits;
    odd_credit_mode      = job.odd_credits;
    grant_percent        = job.grant_percent;
    bytes_received       = 0;
    odd_bytes_received   = 0;
    credit_due.delete();
    odd_credit_due.delete();
    last_due     = 0;
    last_odd_due = 0;
    clear_order_checks(job);
    what = use_reset ? "reset" : "abort";
    @(posedge clk);
    start <= 1'b1;
    counting <= 1'b1;
    @(posedge clk);
    start <= 1'b0;
    wait_cycles = 0;
    while (wait_overlap && overlap_writes == 0 && wait_cycles < WATCHDOG_CYCLES) begin
      @(posedge clk);
      wait_cycles++;
    end
    repeat (abort_after) @(posedge clk);
    prenorm_busy_at_stop = u_gabor.prenorm_busy;
    if (wait_overlap) begin
      $display("  %s: %s with the pre-pass %0s and %0d words written back beside the strips",
               job.name, what, prenorm_busy_at_stop ? "busy" : "done", overlap_writes);
    end
    if (use_reset) begin
      u_clock.assert_reset();
      repeat (3) @(posedge clk);
      u_clock.release_reset();
    end else begin
      abort <= 1'b1;
      @(posedge clk);
      abort <= 1'b0;
    end
    idle_cycles = 0;
    while (busy && idle_cycles < 10) begin
      @(posedge clk);
      idle_cycles++;
    end
    counting <= 1'b0;
    repeat (4) @(posedge clk);
    tally.judge(job.name,
                idle_cycles <= ABORT_IDLE_CYCLES && !busy && !pixel_valid && !odd_valid &&
                !next_valid && !gabor_write_valid && write_errors == 0 && order_errors == 0 &&
                (!wait_overlap || (overlap_writes != 0 && prenorm_busy_at_stop)),
                $sformatf("busy low %0d cycles after %s", idle_cycles + 1, what), $sformatf(
                "busy high %0d cycles after %s, %0d write-back errors, %0d order errors",
                idle_cycles + 1,
                what,
                write_errors,
                order_errors
                ));
    // Reload the kernels, since reset clears the active tag
    if (use_reset) load_kernels();
  endtask

  function automatic job_t make_job(string name, int width, int height, mask_e mask);
    job_t job;
    job.name                 = name;
    job.width                = width;
    job.height               = height;
    job.mask                 = mask;
    job.bins_offset          = 0;
    job.ridges               = 1'b0;
    job.credits              = CREDITS_RANDOM;
    job.grant_percent        = 70;
    job.output_shift         = 8;
    job.output_offset        = 128;
    job.fill_value           = 37;
    job.check_timing         = 1'b0;
    job.check_ratio          = 1'b0;
    job.check_budget         = 1'b0;
    job.check_overlap        = 1'b0;
    job.check_credit_overlap = 1'b0;
    job.blend                = 1'b0;
    job.quad                 = 1'b0;
    job.odd_shift            = 8;
    job.odd_credits          = CREDITS_RANDOM;
    return job;
  endfunction

  // Job at full rate, credits and block-map grants at once, with strip timing checked
  function automatic job_t make_fast_job(string name, int width, int height, mask_e mask);
    job_t job;
    job               = make_job(name, width, height, mask);
    job.credits       = CREDITS_FAST;
    job.odd_credits   = CREDITS_FAST;
    job.grant_percent = 100;
    job.check_timing  = 1'b1;
    return job;
  endfunction

  // Full-size fast job on ridges that must overlap write-backs with the strips
  function automatic job_t make_ridge_job(string name, mask_e mask);
    job_t job;
    job               = make_fast_job(name, MAX_FRAME_WIDTH, MAX_FRAME_HEIGHT, mask);
    job.ridges        = 1'b1;
    job.check_overlap = 1'b1;
    job.output_shift  = 6;
    return job;
  endfunction

  // Run an 80 x 80 job in a mode, then plain, then in the mode again, on the same records
  task automatic run_mixed(int seed, bit blend, bit quad, string first, string plain, string again);
    job_t job;
    void'($urandom(seed));
    job = make_job(first, 80, 80, MASK_RANDOM);
    job.blend = blend;
    job.quad = quad;
    run_job(job);
    void'($urandom(seed));
    job = make_job(plain, 80, 80, MASK_RANDOM);
    run_job(job);
    void'($urandom(seed));
    job = make_job(again, 80, 80, MASK_RANDOM);
    job.blend = blend;
    job.quad = quad;
    run_job(job);
  endtask

  initial begin
    job_t job;
    void'($urandom(SEED));
    cycle               = 0;
    start               = 1'b0;
    abort               = 1'b0;
    load_valid          = 1'b0;
    tile_errors         = 0;
    odd_follow_errors   = 0;
    odd_range_errors    = 0;
    fbuf_write_valid    = 1'b0;
    fbuf_write_row      = '0;
    fbuf_write_col_word = '0;
    fbuf_write_data     = '0;
    load_address        = '0;
    load_data           = '0;
    credit_mode         = CREDITS_FAST;
    grant_percent       = 100;
    counting            = 1'b0;
    job_config          = '0;

    u_clock.reset(4);
    @(posedge clk);

    $display("loading random kernels");
    random_kernels();
    load_kernels();

    // Frame corners, all foreground
    job = make_fast_job("corners_64x64", 64, 64, MASK_ALL);
    job.check_overlap = 1'b1;
    run_job(job);

    // First and last block rows meet the overlap
    job = make_fast_job("corners_80x80", 80, 80, MASK_ALL);
    job.check_overlap = 1'b1;
    run_job(job);
    job = make_job("tall_64x400", 64, 400, MASK_ALL);
    job.check_overlap = 1'b1;
    run_job(job);
    job = make_fast_job("wide_256x64", 256, 64, MASK_ALL);
    job.check_overlap = 1'b1;
    run_job(job);

    job = make_job("corners_80x112_shift0", 80, 112, MASK_ALL);
    job.output_shift = 0;
    job.output_offset = 0;
    run_job(job);

    // Every orientation bin and frequency bin
    for (int part = 0; part < 2; part++) begin
      job = make_job($sformatf("bins_128x128_part%0d", part), 128, 128, MASK_BINS);
      job.bins_offset = 64 * part;
      job.output_shift = 6 + part;
      run_job(job);
    end

    // Foreground edges in every direction
    job = make_job("checker_96x80", 96, 80, MASK_CHECKER);
    run_job(job);
    job = make_job("staircase_128x96", 128, 96, MASK_STAIRCASE);
    job.output_shift = 10;
    job.output_offset = 90;
    run_job(job);
    job = make_job("random_mask_160x64", 160, 64, MASK_RANDOM);
    job.output_shift = 31;
    run_job(job);
    job = make_job("bands_128x160", 128, 160, MASK_BANDS);
    job.check_overlap = 1'b1;
    run_job(job);
    job = make_fast_job("background_64x64", 64, 64, MASK_NONE);
    run_job(job);

    // Credit starvation
    job = make_job("starved_64x96", 64, 96, MASK_CHECKER);
    job.credits = CREDITS_STARVED;
    job.grant_percent = 30;
    run_job(job);
    job = make_job("starved_256x64", 256, 64, MASK_ALL);
    job.credits = CREDITS_STARVED;
    job.check_overlap = 1'b1;
    job.check_credit_overlap = 1'b1;
    run_job(job);

    // Kernel reload between two jobs with the same records
    void'($urandom(SEED + 7));
    job = make_job("reload_before_64x64", 64, 64, MASK_ALL);
    run_job(job);
    $display("reloading kernels");
    random_kernels();
    load_kernels();
    void'($urandom(SEED + 7));
    job = make_job("reload_after_64x64", 64, 64, MASK_ALL);
    run_job(job);

    // Abort and restart
    job = make_job("abort_prepass_64x64", 64, 64, MASK_ALL);
    run_abort(job, 100);
    job = make_job("abort_64x64", 64, 64, MASK_RANDOM);
    run_abort(job, 1400);
    job = make_job("after_abort_64x64", 64, 64, MASK_RANDOM);
    run_job(job);

    // Abort and reset while the pre-pass and the strips overlap
    job = make_job("abort_overlap_256x128", 256, 128, MASK_ALL);
    run_abort(job, 37, 1'b1);
    job = make_job("after_overlap_abort_128x64", 128, 64, MASK_RANDOM);
    job.check_overlap = 1'b1;
    run_job(job);
    job = make_job("reset_overlap_256x128", 256, 128, MASK_CHECKER);
    run_abort(job, 11, 1'b1, 1'b1);
    job = make_job("after_overlap_reset_128x64", 128, 64, MASK_RANDOM);
    job.check_overlap = 1'b1;
    run_job(job);

    // Blend mode
    $display("blend mode");
    job = make_fast_job("blend_uniform_64x64", 64, 64, MASK_UNIFORM);
    job.blend = 1'b1;
    run_job(job);
    job = make_fast_job("blend_corners_64x64", 64, 64, MASK_ALL);
    job.blend = 1'b1;
    run_job(job);
    job = make_fast_job("blend_alternate_96x64", 96, 64, MASK_ALTERNATE);
    job.blend = 1'b1;
    run_job(job);
    job = make_job("blend_bins_128x128", 128, 128, MASK_BINS);
    job.blend = 1'b1;
    run_job(job);
    job = make_job("blend_checker_96x80", 96, 80, MASK_CHECKER);
    job.blend = 1'b1;
    run_job(job);
    job = make_job("blend_staircase_128x96", 128, 96, MASK_STAIRCASE);
    job.blend = 1'b1;
    run_job(job);
    job = make_job("blend_random_mask_160x64", 160, 64, MASK_RANDOM);
    job.blend = 1'b1;
    run_job(job);
    job = make_job("blend_starved_64x96", 64, 96, MASK_CHECKER);
    job.blend = 1'b1;
    job.credits = CREDITS_STARVED;
    job.grant_percent = 30;
    run_job(job);

    // Blend, plain and blend again on the same records
    run_mixed(SEED + 9, 1'b1, 1'b0, "mixed_blend_first_80x80", "mixed_plain_80x80",
              "mixed_blend_again_80x80");

    // Abort a blended job, then blend again
    job = make_job("blend_abort_64x64", 64, 64, MASK_ALL);
    job.blend = 1'b1;
    run_abort(job, 1500);
    job = make_job("blend_after_abort_64x64", 64, 64, MASK_RANDOM);
    job.blend = 1'b1;
    run_job(job);

    // Shipped kernels on ridges, full size, enable ratios
    $display("loading %s", KERNEL_FILE);
    file_kernels();
    load_kernels();
    job = make_ridge_job("budget_256x400", MASK_ALL);
    job.check_budget = 1'b1;
    run_job(job);
    job = make_ridge_job("partial_256x400", MASK_PARTIAL);
    job.check_ratio = 1'b1;
    run_job(job);
    job = make_ridge_job("split_256x400", MASK_SPLIT);
    job.check_ratio = 1'b1;
    run_job(job);
    job = make_ridge_job("blend_budget_256x400", MASK_ALL);
    job.blend = 1'b1;
    run_job(job);

    // Quad mode in plain mode, odd bytes against the odd kernels as the bank
    // presents them
    $display("quad mode, loading random kernels");
    random_kernels();
    load_kernels();
    job = make_fast_job("quad_corners_64x64", 64, 64, MASK_ALL);
    job.quad = 1'b1;
    job.check_overlap = 1'b1;
    run_job(job);
    job = make_fast_job("quad_corners_80x80", 80, 80, MASK_ALL);
    job.quad = 1'b1;
    job.odd_shift = 10;
    run_job(job);
    job = make_job("quad_shift0_80x112", 80, 112, MASK_ALL);
    job.quad = 1'b1;
    job.odd_shift = 0;
    job.output_shift = 0;
    job.output_offset = 0;
    run_job(job);
    for (int part = 0; part < 2; part++) begin
      job = make_job($sformatf("quad_bins_128x128_part%0d", part), 128, 128, MASK_BINS);
      job.quad = 1'b1;
      job.bins_offset = 64 * part;
      job.odd_shift = 7 + part;
      run_job(job);
    end

    // Foreground and background edges in every direction
    job = make_fast_job("quad_checker_96x80", 96, 80, MASK_CHECKER);
    job.quad = 1'b1;
    run_job(job);
    job = make_fast_job("quad_staircase_128x96", 128, 96, MASK_STAIRCASE);
    job.quad = 1'b1;
    job.odd_shift = 9;
    run_job(job);
    job = make_job("quad_random_mask_160x64", 160, 64, MASK_RANDOM);
    job.quad = 1'b1;
    job.odd_shift = 31;
    run_job(job);
    job = make_fast_job("quad_background_64x64", 64, 64, MASK_NONE);
    job.quad = 1'b1;
    run_job(job);

    // Credit backpressure on either lane and on both
    job = make_job("quad_odd_starved_64x96", 64, 96, MASK_CHECKER);
    job.quad = 1'b1;
    job.credits = CREDITS_FAST;
    job.odd_credits = CREDITS_STARVED;
    run_job(job);
    job = make_job("quad_even_starved_64x96", 64, 96, MASK_RANDOM);
    job.quad = 1'b1;
    job.credits = CREDITS_STARVED;
    job.odd_credits = CREDITS_FAST;
    run_job(job);
    job = make_job("quad_starved_256x64", 256, 64, MASK_ALL);
    job.quad = 1'b1;
    job.credits = CREDITS_STARVED;
    job.odd_credits = CREDITS_STARVED;
    job.grant_percent = 30;
    run_job(job);

    // Quad, plain and quad again on the same records
    run_mixed(SEED + 11, 1'b0, 1'b1, "mixed_quad_first_80x80", "mixed_plain_after_quad_80x80",
              "mixed_quad_again_80x80");

    // Abort and reset a quad job, then run again
    job = make_job("quad_abort_64x64", 64, 64, MASK_RANDOM);
    job.quad = 1'b1;
    run_abort(job, 1900);
    job = make_job("quad_after_abort_64x64", 64, 64, MASK_RANDOM);
    job.quad = 1'b1;
    run_job(job);
    job = make_job("quad_reset_overlap_256x128", 256, 128, MASK_CHECKER);
    job.quad = 1'b1;
    run_abort(job, 11, 1'b1, 1'b1);
    job = make_job("quad_after_reset_128x64", 128, 64, MASK_RANDOM);
    job.quad = 1'b1;
    run_job(job);

    // Full size on ridges, the pass-3 time of quad mode reported
    $display("loading %s", KERNEL_FILE);
    file_kernels();
    load_kernels();
    job = make_ridge_job("quad_budget_256x400", MASK_ALL);
    job.quad = 1'b1;
    job.check_budget = 1'b1;
    run_job(job);
    job = make_ridge_job("quad_partial_256x400", MASK_PARTIAL);
    job.quad = 1'b1;
    run_job(job);

    tally.finish();
  end

endmodule
