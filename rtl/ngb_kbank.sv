// Kernel bank
module ngb_kbank
  import ngb_pkg::*;
(
    input  logic                                                 i_clk,
    input  logic                                                 i_rst_n,
    input  logic                                                 i_start,
    input  logic                                                 i_abort,
    input  logic                                                 i_blend,
    input  logic                                                 i_quad,
    // Kernel load port
    input  logic                                                 i_load_valid,
    input  logic        [  KSRAM_ADDR_WIDTH-1:0]                 i_load_address,
    input  logic        [  KSRAM_DATA_WIDTH-1:0]                 i_load_data,
    // Kernel window
    input  logic                                                 i_window_valid,
    input  logic                                                 i_window_write,
    input  logic        [ WINDOW_WORD_WIDTH-1:0]                 i_window_address,
    input  logic        [    APB_DATA_WIDTH-1:0]                 i_window_write_data,
    input  logic        [  APB_DATA_WIDTH/8-1:0]                 i_window_write_strobe,
    output logic                                                 o_window_done,
    output logic        [    APB_DATA_WIDTH-1:0]                 o_window_read_data,
    // Kernel selection from the filter, plain mode
    input  logic                                                 i_next_valid,
    input  logic        [KERNEL_INDEX_WIDTH-1:0]                 i_next_kernel,
    input  logic        [   TRANSFORM_WIDTH-1:0]                 i_next_transform,
    output logic                                                 o_next_ready,
    output logic                                                 o_next_loaded,
    input  logic                                                 i_advance,
    // Coefficient-file pool, blend mode
    input  logic                                                 i_assign_valid,
    input  kernel_tag_t                                          i_assign_tag,
    output logic                                                 o_assign_ready,
    output logic        [  POOL_INDEX_WIDTH-1:0]                 o_assign_file,
    input  logic        [        POOL_FILES-1:0]                 i_release,
    output logic        [        POOL_FILES-1:0]                 o_file_valid,
    input  logic        [  POOL_INDEX_WIDTH-1:0]                 i_read_file,
    input  logic                                                 i_read_odd,
    output logic signed [        COEF_COUNT-1:0][COEF_WIDTH-1:0] o_coefficients
);

  localparam int WINDOW_LANES = KSRAM_DATA_WIDTH / APB_DATA_WIDTH;
  localparam int LANE_INDEX_WIDTH = $clog2(WINDOW_LANES);
  localparam int BYTE_WIDTH = 8;
  localparam int STROBE_WIDTH = APB_DATA_WIDTH / BYTE_WIDTH;
  localparam int QUAD_LOAD_WORDS = 2 * KERNEL_WORDS;
  localparam int WORD_INDEX_WIDTH = $clog2(QUAD_LOAD_WORDS + 1);
  // Read words 10 to 19 of a quad load come from the odd set
  localparam int ODD_WORD_OFFSET = ODD_FIRST_WORD - KERNEL_WORDS;
  localparam int TRANSFORM_COUNT = 2 ** TRANSFORM_WIDTH;
  // Counts reach seven. At most four half blocks name one file at a time, two
  // planned, one issuing and one waiting for its release.
  localparam int COUNT_WIDTH = 3;
  localparam logic [COUNT_WIDTH-1:0] COUNT_MAX = '1;
  localparam int LAST_COEF = COEF_COUNT - 1;
  localparam int MIRROR_SUM = 2 * LAST_COEF;
  localparam int TRANSFORM_SIGN_PERIOD = 4;
  // The staging register holds every word of a half but its last, which comes from the SRAM
  localparam int STAGED_WORDS = KERNEL_WORDS - 1;
  localparam int STAGED_WORD_WIDTH = COEFS_PER_WORD * COEF_WIDTH;
  // One transform select copy drives the word muxes of this many coefficient indices
  localparam int TRANSFORM_GROUP_COEFS = 4;
  localparam int TRANSFORM_COPIES = (COEF_COUNT + TRANSFORM_GROUP_COEFS - 1) /
      TRANSFORM_GROUP_COEFS;
  // An odd coefficient stored as -512 reads as -511, so that its negation fits
  localparam logic [COEF_WIDTH-1:0] COEF_LOWEST = {1'b1, {(COEF_WIDTH - 1) {1'b0}}};
  localparam logic [COEF_WIDTH-1:0] ODD_LOWEST = COEF_LOWEST + 1'b1;

  typedef enum logic [1:0] {
    LOADER_IDLE,
    LOADER_READ,
    LOADER_LOADED
  } loader_state_e;

  // Map a transformed raster index to its canonical raster index
  function automatic int source_index(input int transform, input int index);
    int dr;
    int dc;
    int sr;
    int sc;
    int source;
    dr = index / KERNEL_TAPS - KERNEL_TAPS / 2;
    dc = index % KERNEL_TAPS - KERNEL_TAPS / 2;
    case (transform)
      0: begin
        sr = dr;
        sc = dc;
      end
      1: begin
        sr = dc;
        sc = dr;
      end
      2: begin
        sr = dc;
        sc = -dr;
      end
      3: begin
        sr = -dr;
        sc = dc;
      end
      4: begin
        sr = -dr;
        sc = -dc;
      end
      5: begin
        sr = -dc;
        sc = -dr;
      end
      6: begin
        sr = -dc;
        sc = dr;
      end
      default: begin
        sr = dr;
        sc = -dc;
      end
    endcase
    source = KERNEL_TAPS * (sr + KERNEL_TAPS / 2) + (sc + KERNEL_TAPS / 2);
    return source;
  endfunction

  // Kernel SRAM port
  logic ram_enable;
  logic ram_write;
  logic [KSRAM_ADDR_WIDTH-1:0] ram_address;
  logic [KSRAM_DATA_WIDTH-1:0] ram_write_data;
  logic [KSRAM_DATA_WIDTH-1:0] ram_write_mask;
  logic [KSRAM_DATA_WIDTH-1:0] ram_read_data;

  // Window request
  logic window_pending_r;
  logic window_write_r;
  logic [WINDOW_WORD_WIDTH-1:0] window_address_r;
  logic [APB_DATA_WIDTH-1:0] window_data_r;
  logic [STROBE_WIDTH-1:0] window_strobe_r;
  logic window_request;
  logic window_request_write;
  logic [WINDOW_WORD_WIDTH-1:0] window_request_address;
  logic [APB_DATA_WIDTH-1:0] window_request_data;
  logic [STROBE_WIDTH-1:0] window_request_strobe;
  logic window_issue;
  logic window_done_r;
  logic window_answer_r;
  logic [APB_DATA_WIDTH-1:0] window_read_data_r;
  logic window_read_r;
  logic [LANE_INDEX_WIDTH-1:0] window_lane_r;
  logic [LANE_INDEX_WIDTH-1:0] window_request_lane;
  logic [KSRAM_DATA_WIDTH-1:0] window_mask;

  // Loader
  loader_state_e loader_state_r;
  logic [KERNEL_INDEX_WIDTH-1:0] load_kernel_r;
  logic [TRANSFORM_WIDTH-1:0] load_transform_r;
  logic load_capture;
  logic [TRANSFORM_WIDTH-1:0] load_transform_nxt;
  logic [TRANSFORM_COPIES-1:0][TRANSFORM_WIDTH-1:0] transform_copies;
  logic load_skip_r;
  logic load_blend_r;
  logic load_quad_r;
  logic [WORD_INDEX_WIDTH-1:0] load_words;
  logic [KSRAM_ADDR_WIDTH-1:0] read_address;
  logic [POOL_INDEX_WIDTH-1:0] load_target_r;
  logic [WORD_INDEX_WIDTH-1:0] read_word_r;
  logic loader_reading;
  logic read_issue;
  logic [KSRAM_ADDR_WIDTH-1:0] kernel_base;
  logic word_valid_r;
  logic [WORD_INDEX_WIDTH-1:0] word_index_r;
  logic word_odd;
  logic half_last;
  logic load_done;
  logic stop;
  logic accept;
  logic tag_match;

  // Active file and tag, plain mode
  logic active_r;
  logic [KERNEL_INDEX_WIDTH-1:0] tag_kernel_r;
  logic [TRANSFORM_WIDTH-1:0] tag_transform_r;
  logic tag_valid_r;
  logic ram_written;
  logic swap;
  logic active_next;

  // Pool tags, valid bits and counts, blend mode
  kernel_tag_t file_tag_r[POOL_FILES];
  logic [POOL_FILES-1:0] file_valid_r;
  logic [COUNT_WIDTH-1:0] file_count_r[POOL_FILES];
  logic [POOL_FILES-1:0] file_loading;
  logic [POOL_FILES-1:0] file_hit;
  logic [POOL_FILES-1:0] file_free;
  logic [POOL_FILES-1:0] file_spare;
  logic [POOL_FILES-1:0] file_full;
  logic [POOL_FILES-1:0] file_counted;
  logic [POOL_FILES-1:0] file_taken;
  logic [POOL_INDEX_WIDTH-1:0] hit_file;
  logic [POOL_INDEX_WIDTH-1:0] free_file;
  logic assign_request;
  logic take_hit;
  logic take_load;
  logic take;

  // Staging register of a half
  logic staging_clk;
  logic [STAGED_WORDS-1:0][STAGED_WORD_WIDTH-1:0] staging_r;
  logic [KERNEL_WORDS-1:0][STAGED_WORD_WIDTH-1:0] half_words;

  // Coefficient files and registered select
  logic [POOL_FILES-1:0] file_write;
  logic [POOL_FILES-1:0] file_write_even;
  logic [POOL_FILES-1:0] file_write_odd;
  logic [COEF_COUNT-1:0][COEF_WIDTH-1:0] coefficient_value;
  logic [ODD_COEF_COUNT-1:0][COEF_WIDTH-1:0] odd_value;
  logic [POOL_FILES-1:0][COEF_COUNT-1:0][COEF_WIDTH-1:0] file_values;
  logic [POOL_FILES-1:0][ODD_COEF_COUNT-1:0][COEF_WIDTH-1:0] file_odd_values;
  logic [POOL_INDEX_WIDTH-1:0] read_index;
  logic [COEF_COUNT-1:0][COEF_WIDTH-1:0] read_even_value;
  logic [ODD_COEF_COUNT-1:0][COEF_WIDTH-1:0] read_odd_value;
  logic [COEF_COUNT-1:0][COEF_WIDTH-1:0] read_value;
  logic [COEF_COUNT-1:0][COEF_WIDTH-1:0] coefficients_r;

  // Select window request, new or held
  always_comb begin
    if (window_pending_r) begin
      window_request         = 1'b1;
      window_request_write   = window_write_r;
      window_request_address = window_address_r;
      window_request_data    = window_data_r;
      window_request_strobe  = window_strobe_r;
    end else begin
      window_request         = i_window_valid;
      window_request_write   = i_window_write;
      window_request_address = i_window_address;
      window_request_data    = i_window_write_data;
      window_request_strobe  = i_window_write_strobe;
    end
  end

  assign window_request_lane = window_request_address[LANE_INDEX_WIDTH-1:0];

  // Expand strobes to the lane
  always_comb begin
    window_mask = '0;
    for (int lane = 0; lane < WINDOW_LANES; lane++) begin
      for (int byte_index = 0; byte_index < STROBE_WIDTH; byte_index++) begin
        if (window_request_lane == LANE_INDEX_WIDTH'(lane)) begin
          window_mask[lane*APB_DATA_WIDTH+BYTE_WIDTH*byte_index+:BYTE_WIDTH] =
              {BYTE_WIDTH{window_request_strobe[byte_index]}};
        end
      end
    end
  end

  // Give the port to load, then window, then loader
  assign window_issue = window_request && !i_load_valid;
  assign kernel_base = KSRAM_ADDR_WIDTH'(load_kernel_r) * KSRAM_ADDR_WIDTH'(KERNEL_WORDS);
  assign loader_reading = (loader_state_r == LOADER_READ);
  assign load_words = load_quad_r ? WORD_INDEX_WIDTH'(QUAD_LOAD_WORDS) :
      WORD_INDEX_WIDTH'(KERNEL_WORDS);
  assign read_issue = loader_reading && (read_word_r < load_words) && !i_load_valid &&
      !window_request;

  // Read the even words, then the odd words of the same kernel
  always_comb begin
    read_address = kernel_base + KSRAM_ADDR_WIDTH'(read_word_r);
    if (read_word_r >= WORD_INDEX_WIDTH'(KERNEL_WORDS)) begin
      read_address = read_address + KSRAM_ADDR_WIDTH'(ODD_WORD_OFFSET);
    end
  end

  always_comb begin
    ram_enable     = 1'b0;
    ram_write      = 1'b0;
    ram_address    = '0;
    ram_write_data = i_load_data;
    ram_write_mask = '1;
    if (i_load_valid) begin
      ram_enable  = 1'b1;
      ram_write   = 1'b1;
      ram_address = i_load_address;
    end else if (window_request) begin
      ram_enable     = 1'b1;
      ram_write      = window_request_write;
      ram_address    = KSRAM_ADDR_WIDTH'(window_request_address >> LANE_INDEX_WIDTH);
      ram_write_data = {WINDOW_LANES{window_request_data}};
      ram_write_mask = window_mask;
    end else if (read_issue) begin
      ram_enable  = 1'b1;
      ram_address = read_address;
    end
  end

  ngb_sram_sp #(
      .DEPTH(KSRAM_DEPTH),
      .WIDTH(KSRAM_DATA_WIDTH)
  ) u_kernels (
      .i_clk   (i_clk),
      .i_enable(ram_enable && i_rst_n),
      .i_write (ram_write),
      .i_addr  (ram_address),
      .i_wdata (ram_write_data),
      .i_wmask (ram_write_mask),
      .o_rdata (ram_read_data)
  );

  // Hold window request until the port is free
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_pending_r <= 1'b0;
      window_done_r    <= 1'b0;
      window_read_r    <= 1'b0;
      window_lane_r    <= '0;
    end else begin
      window_pending_r <= window_request && !window_issue;
      window_done_r    <= window_issue;
      if (window_issue) begin
        window_read_r <= !window_request_write;
        window_lane_r <= window_request_lane;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_window_valid && !window_pending_r) begin
      window_write_r   <= i_window_write;
      window_address_r <= i_window_address;
      window_data_r    <= i_window_write_data;
      window_strobe_r  <= i_window_write_strobe;
    end
  end

  // Register window read data
  // The macro's access takes most of the cycle, so its data goes through a
  // flop before the APB read mux, which costs one more wait state.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      window_answer_r    <= 1'b0;
      window_read_data_r <= '0;
    end else begin
      window_answer_r <= window_done_r;
      if (window_done_r) begin
        window_read_data_r <= window_read_r ?
            ram_read_data[APB_DATA_WIDTH*window_lane_r+:APB_DATA_WIDTH] : '0;
      end
    end
  end

  assign o_window_done = window_answer_r;
  assign o_window_read_data = window_read_data_r;

  // Accept the next kernel, skip it when already active
  assign o_next_ready = (loader_state_r == LOADER_IDLE) && !i_blend;
  assign o_next_loaded = (loader_state_r == LOADER_LOADED);
  assign accept = i_next_valid && o_next_ready && !i_start;
  assign tag_match = tag_valid_r && (i_next_kernel == tag_kernel_r) &&
      (i_next_transform == tag_transform_r);
  assign swap = i_advance && (loader_state_r == LOADER_LOADED) && !load_skip_r;
  assign ram_written = ram_enable && ram_write;
  assign stop = i_start || i_abort;
  assign load_done = word_valid_r && (word_index_r == load_words - 1'b1);
  assign word_odd = (word_index_r >= WORD_INDEX_WIDTH'(KERNEL_WORDS));
  assign half_last = (word_index_r == WORD_INDEX_WIDTH'(KERNEL_WORDS - 1)) ||
      (word_index_r == WORD_INDEX_WIDTH'(QUAD_LOAD_WORDS - 1));

  // Drop a load at start or abort, so its file stays invalid
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      loader_state_r <= LOADER_IDLE;
      load_skip_r    <= 1'b0;
      load_blend_r   <= 1'b0;
      load_quad_r    <= 1'b0;
      load_target_r  <= POOL_INDEX_WIDTH'(1);
      read_word_r    <= '0;
      word_valid_r   <= 1'b0;
      word_index_r   <= '0;
    end else if (stop) begin
      loader_state_r <= LOADER_IDLE;
      load_skip_r    <= 1'b0;
      read_word_r    <= '0;
      word_valid_r   <= 1'b0;
    end else begin
      word_valid_r <= read_issue;
      if (read_issue) begin
        word_index_r <= read_word_r;
        read_word_r  <= read_word_r + 1'b1;
      end
      case (loader_state_r)
        LOADER_IDLE: begin
          if (accept) begin
            load_skip_r <= tag_match;
            load_blend_r <= 1'b0;
            load_quad_r <= i_quad;
            load_target_r <= POOL_INDEX_WIDTH'(!active_r);
            read_word_r <= '0;
            loader_state_r <= tag_match ? LOADER_LOADED : LOADER_READ;
          end else if (take_load) begin
            load_skip_r <= 1'b0;
            load_blend_r <= 1'b1;
            load_quad_r <= i_quad;
            load_target_r <= free_file;
            read_word_r <= '0;
            loader_state_r <= LOADER_READ;
          end
        end
        LOADER_READ: begin
          if (load_done) begin
            loader_state_r <= load_blend_r ? LOADER_IDLE : LOADER_LOADED;
          end
        end
        LOADER_LOADED: begin
          if (i_advance) begin
            loader_state_r <= LOADER_IDLE;
          end
        end
        default: loader_state_r <= LOADER_IDLE;
      endcase
    end
  end

  // Take kernel and transform of the request that starts a load
  assign load_capture = accept || take_load;
  assign load_transform_nxt = accept ? i_next_transform : i_assign_tag.transform;

  always_ff @(posedge i_clk) begin
    if (accept) begin
      load_kernel_r <= i_next_kernel;
    end else if (take_load) begin
      load_kernel_r <= i_assign_tag.kernel;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      load_transform_r <= '0;
    end else if (load_capture) begin
      load_transform_r <= load_transform_nxt;
    end
  end

  // Copy the transform select, one flop per group of coefficient indices
  // A single flop would drive the lane muxes of every coefficient. The keep attribute stops
  // synthesis from merging the identical copies back.
  for (genvar copy = 0; copy < TRANSFORM_COPIES; copy++) begin : g_transform_copy
    logic [TRANSFORM_WIDTH-1:0] transform_copy_r;

    (* keep *)
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        transform_copy_r <= '0;
      end else if (load_capture) begin
        transform_copy_r <= load_transform_nxt;
      end
    end

    assign transform_copies[copy] = transform_copy_r;
  end

  // Swap files at the block edge
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r        <= 1'b0;
      tag_kernel_r    <= '0;
      tag_transform_r <= '0;
      tag_valid_r     <= 1'b0;
    end else begin
      if (swap) begin
        active_r        <= load_target_r[0];
        tag_kernel_r    <= load_kernel_r;
        tag_transform_r <= load_transform_r;
        tag_valid_r     <= 1'b1;
      end
      if (i_start || ram_written) begin
        tag_valid_r <= 1'b0;
      end
    end
  end

  // Compare the tag with every resident file
  for (genvar file = 0; file < POOL_FILES; file++) begin : g_pool
    assign file_loading[file] = loader_reading && load_blend_r &&
        (load_target_r == POOL_INDEX_WIDTH'(file));
    assign file_hit[file] = (file_valid_r[file] || file_loading[file]) &&
        (file_tag_r[file] == i_assign_tag);
    assign file_free[file] = !file_counted[file] && !file_loading[file];
    assign file_spare[file] = file_free[file] && !file_valid_r[file];
    assign file_full[file] = (file_count_r[file] == COUNT_MAX);
    assign file_counted[file] = (file_count_r[file] != '0);
    assign file_taken[file] = take && (o_assign_file == POOL_INDEX_WIDTH'(file));
  end

  // Encode the hit, pick a free file, invalid files first
  always_comb begin
    hit_file  = '0;
    free_file = '0;
    for (int file = 0; file < POOL_FILES; file++) begin
      if (file_hit[file]) begin
        hit_file = hit_file | POOL_INDEX_WIDTH'(file);
      end
    end
    for (int file = POOL_FILES - 1; file >= 0; file--) begin
      if (file_free[file]) begin
        free_file = POOL_INDEX_WIDTH'(file);
      end
    end
    for (int file = POOL_FILES - 1; file >= 0; file--) begin
      if (file_spare[file]) begin
        free_file = POOL_INDEX_WIDTH'(file);
      end
    end
  end

  // Take a resident tag at once, a new one when the loader is free
  assign assign_request = i_blend && i_assign_valid && !stop;
  assign take_hit = assign_request && (|file_hit) && !(|(file_hit & file_full));
  assign take_load = assign_request && !(|file_hit) && (|file_free) &&
      (loader_state_r == LOADER_IDLE);
  assign take = take_hit || take_load;
  assign o_assign_ready = take;
  assign o_assign_file = (|file_hit) ? hit_file : free_file;
  assign o_file_valid = file_valid_r;

  // Count the half blocks naming each file
  // An abort flushes the filter, so it clears the counts too.
  always_ff @(posedge i_clk) begin
    for (int file = 0; file < POOL_FILES; file++) begin
      if (!i_rst_n || stop) begin
        file_count_r[file] <= '0;
      end else begin
        file_count_r[file] <= file_count_r[file] + COUNT_WIDTH'(file_taken[file]) -
            COUNT_WIDTH'(i_release[file]);
      end
    end
  end

  // Clear valid bits at start and on kernel writes, set one when its load ends
  always_ff @(posedge i_clk) begin
    for (int file = 0; file < POOL_FILES; file++) begin
      if (!i_rst_n || i_start || ram_written) begin
        file_valid_r[file] <= 1'b0;
      end else if (take_load && (free_file == POOL_INDEX_WIDTH'(file))) begin
        file_valid_r[file] <= 1'b0;
      end else if (load_done && file_loading[file] && !i_abort) begin
        file_valid_r[file] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int file = 0; file < POOL_FILES; file++) begin
      if (!i_rst_n) begin
        file_tag_r[file] <= '0;
      end else if (take_load && (free_file == POOL_INDEX_WIDTH'(file))) begin
        file_tag_r[file] <= i_assign_tag;
      end
    end
  end

  // Shift each word of a half into the staging register
  // The register holds no control state, so its clock stays closed during reset.
  ngb_clock_gate u_staging_gate (
      .i_clk        (i_clk),
      .i_enable     (word_valid_r),
      .i_test_enable(1'b0),
      .o_clk        (staging_clk)
  );

  always_ff @(posedge staging_clk) begin
    for (int word = 0; word < STAGED_WORDS - 1; word++) begin
      staging_r[word] <= staging_r[word+1];
    end
    staging_r[STAGED_WORDS-1] <= ram_read_data[STAGED_WORD_WIDTH-1:0];
  end

  // Line up the words of a half, the last one straight from the SRAM
  // Odd word 10 + w sits where even word w sat, so one set of muxes serves both halves.
  assign half_words = {ram_read_data[STAGED_WORD_WIDTH-1:0], staging_r};

  // Route each canonical coefficient through the transform
  for (genvar index = 0; index < COEF_COUNT; index++) begin : g_coefficient
    logic [TRANSFORM_COUNT-1:0][COEF_WIDTH-1:0] transform_value;

    for (genvar transform = 0; transform < TRANSFORM_COUNT; transform++) begin : g_transform
      localparam int RASTER = source_index(transform, index);
      localparam int SOURCE = (RASTER > LAST_COEF) ? MIRROR_SUM - RASTER : RASTER;
      localparam int SOURCE_WORD = SOURCE / COEFS_PER_WORD;
      localparam int SOURCE_LANE = SOURCE % COEFS_PER_WORD;
      assign transform_value[transform] =
          half_words[SOURCE_WORD][SOURCE_LANE*COEF_WIDTH+:COEF_WIDTH];
    end

    assign coefficient_value[index] =
        transform_value[transform_copies[index/TRANSFORM_GROUP_COEFS]];
  end

  // Take each odd coefficient from the lane of its even one
  // A coefficient reached through its mirror is negated, and transforms 1 and 2 negate the whole
  // odd kernel. Transforms 4 to 7 take the sign of transforms 0 to 3.
  for (genvar index = 0; index < ODD_COEF_COUNT; index++) begin : g_odd_coefficient
    logic [TRANSFORM_COUNT-1:0] transform_negate;
    logic [     COEF_WIDTH-1:0] odd_stored;

    for (genvar transform = 0; transform < TRANSFORM_COUNT; transform++) begin : g_transform
      localparam int RASTER = source_index(transform, index);
      localparam bit MIRRORED = RASTER > LAST_COEF;
      localparam int SIGN_PHASE = transform % TRANSFORM_SIGN_PERIOD;
      localparam bit FLIPPED = (SIGN_PHASE == 1) || (SIGN_PHASE == 2);
      assign transform_negate[transform] = MIRRORED ^ FLIPPED;
    end

    // Read -512 as -511 before the negation
    assign odd_stored = (coefficient_value[index] == COEF_LOWEST) ?
        ODD_LOWEST : coefficient_value[index];
    assign odd_value[index] = transform_negate[transform_copies[index/TRANSFORM_GROUP_COEFS]] ?
        -odd_stored : odd_stored;
  end

  // Write a half of the target file in one cycle, on its last word
  // Each file is its own register, because synthesis would turn an array of six into a RAM. A
  // clock gate per half takes the place of an enable mux in front of every flop.
  for (genvar file = 0; file < POOL_FILES; file++) begin : g_file
    logic                                      even_clk;
    logic                                      odd_clk;
    logic [    COEF_COUNT-1:0][COEF_WIDTH-1:0] file_r;
    logic [ODD_COEF_COUNT-1:0][COEF_WIDTH-1:0] file_odd_r;

    assign file_write[file] = word_valid_r && half_last && !stop &&
        (load_target_r == POOL_INDEX_WIDTH'(file));
    assign file_write_even[file] = file_write[file] && !word_odd;
    assign file_write_odd[file] = file_write[file] && word_odd;

    ngb_clock_gate u_even_gate (
        .i_clk        (i_clk),
        .i_enable     (file_write_even[file]),
        .i_test_enable(1'b0),
        .o_clk        (even_clk)
    );

    ngb_clock_gate u_odd_gate (
        .i_clk        (i_clk),
        .i_enable     (file_write_odd[file]),
        .i_test_enable(1'b0),
        .o_clk        (odd_clk)
    );

    always_ff @(posedge even_clk) begin
      file_r <= coefficient_value;
    end

    always_ff @(posedge odd_clk) begin
      file_odd_r <= odd_value;
    end

    assign file_values[file] = file_r;
    assign file_odd_values[file] = file_odd_r;
  end

  // Register the file select ahead of the multipliers
  // Plain mode selects the file that is active in the next cycle, so the output changes on the
  // edge that swaps the files, as an unregistered select of the active file would.
  assign active_next = swap ? load_target_r[0] : active_r;
  assign read_index  = i_blend ? i_read_file : POOL_INDEX_WIDTH'(active_next);

  always_comb begin
    read_even_value = '0;
    read_odd_value  = '0;
    for (int file = 0; file < POOL_FILES; file++) begin
      if (read_index == POOL_INDEX_WIDTH'(file)) begin
        read_even_value = file_values[file];
        read_odd_value  = file_odd_values[file];
      end
    end
  end

  // Show the odd half with a zero centre
  assign read_value = i_read_odd ? {COEF_WIDTH'(0), read_odd_value} : read_even_value;

  always_ff @(posedge i_clk) begin
    coefficients_r <= read_value;
  end

  assign o_coefficients = coefficients_r;

`ifndef SYNTHESIS
  // Bound the cycles of a load, one per word and six more
  localparam int LOAD_EXTRA_CYCLES = 6;
  localparam int PLAIN_LOAD_CYCLES = KERNEL_WORDS + LOAD_EXTRA_CYCLES;
  localparam int QUAD_LOAD_CYCLES = QUAD_LOAD_WORDS + LOAD_EXTRA_CYCLES;

  // Check loader never writes a half of the active file in plain mode
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(file_write_even[POOL_INDEX_WIDTH'(active_r)] && !load_blend_r))
  else $error("ngb_kbank: loader wrote the even half of the active coefficient file");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !(file_write_odd[POOL_INDEX_WIDTH'(active_r)] && !load_blend_r))
  else $error("ngb_kbank: loader wrote the odd half of the active coefficient file");

  // Check every transform select copy equals the transform
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   transform_copies == {TRANSFORM_COPIES{load_transform_r}})
  else $error("ngb_kbank: transform select copies disagree");

  // Check swap only when loaded
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_advance |-> o_next_loaded)
  else $error("ngb_kbank: advance without a loaded kernel");

  // Check loads only from the read state
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   word_valid_r |-> (loader_state_r == LOADER_READ))
  else $error("ngb_kbank: coefficient word outside a load");

  // Check load ends within one block. A request accepted in the cycle of an
  // abort starts no load, because the abort has priority in the loader.
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   accept && !i_abort && !i_quad |->
                   ##[1:PLAIN_LOAD_CYCLES] (o_next_loaded || i_start || i_abort))
  else $error("ngb_kbank: load took more than %0d cycles", PLAIN_LOAD_CYCLES);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   accept && !i_abort && i_quad |->
                   ##[1:QUAD_LOAD_CYCLES] (o_next_loaded || i_start || i_abort))
  else $error("ngb_kbank: quad load took more than %0d cycles", QUAD_LOAD_CYCLES);

  // Check odd words only in a quad load
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (word_valid_r && word_odd) |-> load_quad_r)
  else $error("ngb_kbank: odd kernel word read by a load without quad mode");

  // Check each word of a load follows the one before it
  // The staging register then holds the earlier words of a half when its last word arrives.
  logic [WORD_INDEX_WIDTH-1:0] check_next_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || stop || load_capture) begin
      check_next_word_r <= '0;
    end else if (word_valid_r) begin
      check_next_word_r <= word_index_r + 1'b1;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   word_valid_r |-> (word_index_r == check_next_word_r))
  else
    $error("ngb_kbank: load word %0d arrived, word %0d expected", word_index_r, check_next_word_r);

  // Check request data stable while waiting, an abort may withdraw it
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start)
                   i_next_valid && !o_next_ready ##1 i_next_valid |->
                   $stable(
      {i_next_kernel, i_next_transform}
  ))
  else $error("ngb_kbank: kernel request changed before it was accepted");

  // Check window answered once per request
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_window_valid |-> !window_pending_r)
  else $error("ngb_kbank: window request while one is pending");

  // Check write only while idle or loading kernels
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ram_written |-> (loader_state_r != LOADER_READ))
  else $error("ngb_kbank: kernel SRAM written during a coefficient load");

  // Check a load takes only a file no half block names
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   take_load |-> (file_count_r[free_file] == '0))
  else $error("ngb_kbank: load took a file with a non-zero count");

  // Check a counted file is written only by its own load, before it is valid, in either half
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ((file_write_even | file_write_odd) & file_counted &
                    ~(file_loading & ~file_valid_r)) == '0)
  else $error("ngb_kbank: coefficient write to a file that steps may read");

  // Check the file being loaded is in the pool and not valid
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   loader_reading && load_blend_r |->
                   (load_target_r < POOL_INDEX_WIDTH'(POOL_FILES)))
  else $error("ngb_kbank: load into file %0d outside the pool", load_target_r);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (file_loading & file_valid_r) == '0)
  else $error("ngb_kbank: file valid while it loads");

  // Check counts never underflow or overflow
  for (genvar file = 0; file < POOL_FILES; file++) begin : g_check_count
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_release[file] |-> (file_count_r[file] != '0))
    else $error("ngb_kbank: release of file %0d with a zero count", file);

    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     file_taken[file] |-> (!file_full[file] || i_release[file]))
    else $error("ngb_kbank: count of file %0d overflows", file);
  end

  // Check the assignment answer
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(file_hit))
  else $error("ngb_kbank: tag resident in two files");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_assign_ready |->
                   (i_assign_valid && (o_assign_file < POOL_INDEX_WIDTH'(POOL_FILES))))
  else $error("ngb_kbank: assignment answered without a request or outside the pool");

  logic                               check_take_r;
  logic        [POOL_INDEX_WIDTH-1:0] check_file_r;
  kernel_tag_t                        check_tag_r;

  always_ff @(posedge i_clk) begin
    check_take_r <= take;
    check_file_r <= o_assign_file;
    check_tag_r  <= i_assign_tag;
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   check_take_r |-> (file_tag_r[check_file_r] == check_tag_r))
  else $error("ngb_kbank: assigned file does not carry the assigned tag");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_blend |-> (i_read_file < POOL_INDEX_WIDTH'(POOL_FILES)))
  else $error("ngb_kbank: read of a file outside the pool");

  // Check valid bits and counts clear after start, counts after abort, valid bits after writes
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_start |=> (file_valid_r == '0) && (file_counted == '0))
  else $error("ngb_kbank: valid bit or count left after start");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |=> (file_counted == '0))
  else $error("ngb_kbank: count left after abort");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) ram_written |=> (file_valid_r == '0))
  else $error("ngb_kbank: valid bit left after a kernel write");

  // Check window addresses inside both kernel sets
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   window_issue |->
                   (32'(window_request_address) < WINDOW_LANES * KSRAM_DEPTH))
  else $error("ngb_kbank: window address %0d outside the kernel SRAM", window_request_address);

  // Track the halves each file holds since its load was taken
  logic                  check_quad_r;
  logic [POOL_FILES-1:0] check_even_done_r;
  logic [POOL_FILES-1:0] check_odd_done_r;
  logic                  check_plain_take;
  logic [POOL_FILES-1:0] check_taken;
  logic [POOL_FILES-1:0] check_halves;

  assign check_plain_take = accept && !tag_match && !i_abort;

  for (genvar file = 0; file < POOL_FILES; file++) begin : g_check_half
    assign check_taken[file] = (take_load && !i_abort && (free_file == POOL_INDEX_WIDTH'(file))) ||
        (check_plain_take && (POOL_INDEX_WIDTH'(file) == POOL_INDEX_WIDTH'(!active_r)));
    assign check_halves[file] = check_even_done_r[file] &&
        (check_odd_done_r[file] || !check_quad_r);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_quad_r      <= 1'b0;
      check_even_done_r <= '0;
      check_odd_done_r  <= '0;
    end else begin
      if (i_start) begin
        check_quad_r <= i_quad;
      end
      check_even_done_r <= (check_even_done_r & ~check_taken) | file_write_even;
      check_odd_done_r  <= (check_odd_done_r & ~check_taken) | file_write_odd;
    end
  end

  // Check a valid file holds its even half, and in a quad job its odd half too
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (file_valid_r & ~check_halves) == '0)
  else
    $error("ngb_kbank: valid files %b miss a half of their kernel", file_valid_r & ~check_halves);

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_next_loaded |->
                   check_halves[load_skip_r ? POOL_INDEX_WIDTH'(active_r) : load_target_r])
  else $error("ngb_kbank: plain kernel loaded without both halves of a quad job");

  // Check a load keeps the quad mode of its job
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   loader_reading && !i_start |-> (load_quad_r == check_quad_r))
  else
    $error(
        "ngb_kbank: load in quad mode %0b during a job in quad mode %0b", load_quad_r, check_quad_r
    );

  // Check the odd half is read only in a quad job
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_read_odd |-> check_quad_r)
  else $error("ngb_kbank: odd half read outside a quad job");
`endif

`ifdef FORMAL
  // Proof helpers, one expression each
  logic active_file_written;
  logic read_target_active;
  logic word_outside_read;
  logic counted_file_taken;
  logic counted_file_written;
  logic loading_file_valid;
  logic loader_state_illegal;
  logic plain_target_outside;
  logic tag_resident_twice;
  logic odd_word_outside_quad;
  logic plain_words_outside;

  assign active_file_written = i_rst_n && !load_blend_r &&
      (file_write_even[POOL_INDEX_WIDTH'(active_r)] || file_write_odd[POOL_INDEX_WIDTH'(active_r)]);
  assign read_target_active = i_rst_n && (loader_state_r == LOADER_READ) && !load_blend_r &&
      (load_target_r == POOL_INDEX_WIDTH'(active_r));
  assign word_outside_read = i_rst_n && word_valid_r && (loader_state_r != LOADER_READ);
  assign counted_file_taken = i_rst_n && take_load && (file_count_r[free_file] != '0);
  assign counted_file_written = i_rst_n &&
      ((file_write & file_counted & ~(file_loading & ~file_valid_r)) != '0);
  assign loading_file_valid = i_rst_n && ((file_loading & file_valid_r) != '0);
  assign plain_target_outside = i_rst_n && !load_blend_r && (load_target_r > POOL_INDEX_WIDTH'(1));
  assign odd_word_outside_quad = i_rst_n && word_valid_r && word_odd && !load_quad_r;
  assign plain_words_outside = i_rst_n && !load_quad_r &&
      (read_word_r > WORD_INDEX_WIDTH'(KERNEL_WORDS));
  assign loader_state_illegal = i_rst_n && (loader_state_r != LOADER_IDLE) &&
      (loader_state_r != LOADER_READ) && (loader_state_r != LOADER_LOADED);

  // Compare the tags of every pair of resident files
  logic [POOL_FILES-1:0][POOL_FILES-1:0] pair_same;

  for (genvar first = 0; first < POOL_FILES; first++) begin : g_pair_first
    for (genvar second = 0; second < POOL_FILES; second++) begin : g_pair_second
      if (second > first) begin : g_pair
        assign pair_same[first][second] =
            (file_valid_r[first] || file_loading[first]) &&
            (file_valid_r[second] || file_loading[second]) &&
            (file_tag_r[first] == file_tag_r[second]);
      end else begin : g_no_pair
        assign pair_same[first][second] = 1'b0;
      end
    end
  end

  assign tag_resident_twice = i_rst_n && (pair_same != '0);

  assert property (@(posedge i_clk) !active_file_written);
  assert property (@(posedge i_clk) !read_target_active);
  assert property (@(posedge i_clk) !word_outside_read);
  assert property (@(posedge i_clk) !counted_file_taken);
  assert property (@(posedge i_clk) !counted_file_written);
  assert property (@(posedge i_clk) !loading_file_valid);
  assert property (@(posedge i_clk) !loader_state_illegal);
  assert property (@(posedge i_clk) !plain_target_outside);
  assert property (@(posedge i_clk) !tag_resident_twice);
  assert property (@(posedge i_clk) !odd_word_outside_quad);
  assert property (@(posedge i_clk) !plain_words_outside);
`endif

endmodule
