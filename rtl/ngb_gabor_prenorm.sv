// Pass 3 pixel normalization
module ngb_gabor_prenorm
  import ngb_pkg::*;
  import ngb_gabor_pkg::*;
(
    input  logic                                                           i_clk,
    input  logic                                                           i_rst_n,
    input  logic                                                           i_start,
    input  logic                                                           i_abort,
    // Only the word count of the width and the block count of the height are used
    // verilator lint_off UNUSEDSIGNAL
    input  logic          [           SIZE_WIDTH-1:0]                      i_width,
    input  logic          [           SIZE_WIDTH-1:0]                      i_height,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                                           o_busy,
    // Block rows written back, in order
    output logic          [BLOCK_ROW_COUNT_WIDTH-1:0]                      o_rows_done,
    // Tile port, shared with the strips, which read first
    input  logic                                                           i_strips_reading,
    output logic                                                           o_tile_valid,
    output tile_request_t                                                  o_tile_request,
    input  logic                                                           i_tile_valid,
    input  logic          [           FBUF_BANKS-1:0][FBUF_DATA_WIDTH-1:0] i_tile_data,
    // Frame-buffer write port
    output logic                                                           o_write_valid,
    output logic          [            ROW_WIDTH-1:0]                      o_write_row,
    output logic          [       COL_WORD_WIDTH-1:0]                      o_write_col_word,
    output logic          [      FBUF_DATA_WIDTH-1:0]                      o_write_data,
    // Block map reads
    output logic                                                           o_bmap_valid,
    output bmap_request_t                                                  o_bmap_request,
    input  logic                                                           i_bmap_grant,
    input  logic                                                           i_bmap_read_valid,
    input  logic          [         RECORD_WIDTH-1:0]                      i_bmap_read_data,
    // Multiplier clock enable, for the counters
    output logic                                                           o_enable
);

  localparam int ROW_COUNT_WIDTH = BLOCK_ROW_COUNT_WIDTH;
  localparam int COL_COUNT_WIDTH = BLOCK_COL_WIDTH + 1;
  localparam int WORD_COUNT_WIDTH = COL_WORD_WIDTH + 1;
  localparam int TILE_ROW_INDEX_WIDTH = $clog2(FBUF_BANKS);
  localparam int FOREGROUND_SLOTS = 4;
  localparam int FOREGROUND_SLOT_WIDTH = $clog2(FOREGROUND_SLOTS);
  localparam int SCALE_SLOTS = 2;
  localparam int ROUNDED_WIDTH = SCALED_WIDTH - NORM_SHIFT;
  localparam logic signed [NORM_WIDTH-1:0] NORM_MAX = {1'b0, {(NORM_WIDTH - 1) {1'b1}}};
  localparam logic signed [NORM_WIDTH-1:0] NORM_MIN = {1'b1, {(NORM_WIDTH - 1) {1'b0}}};

  // Job geometry
  logic [COL_COUNT_WIDTH-1:0] blocks_wide;
  logic [ROW_COUNT_WIDTH-1:0] blocks_high;
  logic [WORD_COUNT_WIDTH-1:0] words_wide;

  // Run state
  logic busy_r;
  logic walking_r;
  logic [ROW_COUNT_WIDTH-1:0] rows_done_r;
  logic [ROW_COUNT_WIDTH-1:0] rows_done_nxt;

  // Record fetch
  logic [ROW_COUNT_WIDTH-1:0] fetch_row_r;
  logic [BLOCK_COL_WIDTH-1:0] fetch_col_r;
  logic [BLOCK_INDEX_WIDTH-1:0] fetch_index_r;
  logic [ROW_COUNT_WIDTH-1:0] fetched_rows_r;
  logic fetch_active;
  logic fetch_row_last;
  logic flight_valid_r;
  logic [FOREGROUND_SLOT_WIDTH-1:0] flight_slot_r;
  logic [BLOCK_COL_WIDTH-1:0] flight_col_r;
  logic flight_last_r;
  // Only foreground, mean and gain are used here
  // verilator lint_off UNUSEDSIGNAL
  block_record_t read_record;
  // verilator lint_on UNUSEDSIGNAL

  // Foreground bits of four block rows, mean and gain of two
  logic [FOREGROUND_SLOTS-1:0][MAX_BLOCKS_X-1:0] foreground_r;
  block_scale_t scale_r[SCALE_SLOTS][MAX_BLOCKS_X];

  // Tile walk
  logic [BLOCK_ROW_WIDTH-1:0] walk_row_r;
  logic [COL_WORD_WIDTH-1:0] walk_word_r;
  logic walk_last;
  logic rows_ready;
  logic reached;
  logic port_free;
  logic walk_step;
  logic read_go;

  // Tile read, response and buffer
  logic request_r;
  logic [TILE_LATENCY-1:0] response_r;
  logic read_accept;
  tile_request_t tile_request_r;
  block_scale_t tile_scale_r;
  logic [BLOCK_ROW_WIDTH-1:0] tile_row_r;
  logic [COL_WORD_WIDTH-1:0] tile_word_r;
  logic buffer_enable;
  logic buffer_clk;
  logic [FBUF_BANKS-1:0][FBUF_DATA_WIDTH-1:0] buffer_r;
  logic data_active_r;
  logic [TILE_ROW_INDEX_WIDTH-1:0] data_row_r;

  // Pipeline, held in every cycle that reads a tile
  logic advance;
  logic take;
  logic difference_enable;
  logic product_enable;
  logic difference_clk;
  logic product_clk;
  logic difference_valid_r;
  logic product_valid_r;
  logic signed [DIFF_WIDTH-1:0] difference[PIXELS_PER_WORD];
  logic signed [DIFF_WIDTH-1:0] difference_r[PIXELS_PER_WORD];
  logic [GAIN_WIDTH-1:0] gain_r;
  logic [ROW_WIDTH-1:0] difference_row_r;
  logic [COL_WORD_WIDTH-1:0] difference_word_r;
  logic signed [NORM_WIDTH-1:0] normalized[PIXELS_PER_WORD];
  logic [FBUF_DATA_WIDTH-1:0] product_data_r;
  logic [ROW_WIDTH-1:0] product_row_r;
  logic [COL_WORD_WIDTH-1:0] product_word_r;

  assign blocks_wide = i_width[SIZE_WIDTH-1:BLOCK_SHIFT];
  assign blocks_high = ROW_COUNT_WIDTH'(i_height[SIZE_WIDTH-1:BLOCK_SHIFT]);
  assign words_wide = i_width[SIZE_WIDTH-1:PIXEL_INDEX_WIDTH];

  //---------------------------------------------------------------------------
  // Record fetch, raster order, at most one block row ahead of the walk
  //---------------------------------------------------------------------------
  assign fetch_active = walking_r && (fetch_row_r < blocks_high) &&
      (fetch_row_r <= ROW_COUNT_WIDTH'(walk_row_r) + ROW_COUNT_WIDTH'(1));
  assign fetch_row_last = ({1'b0, fetch_col_r} == blocks_wide - 1'b1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || i_abort) begin
      fetch_row_r   <= '0;
      fetch_col_r   <= '0;
      fetch_index_r <= '0;
    end else if (fetch_active && i_bmap_grant) begin
      fetch_index_r <= fetch_index_r + 1'b1;
      if (fetch_row_last) begin
        fetch_col_r <= '0;
        fetch_row_r <= fetch_row_r + 1'b1;
      end else begin
        fetch_col_r <= fetch_col_r + 1'b1;
      end
    end
  end

  assign o_bmap_valid = fetch_active;
  always_comb begin
    o_bmap_request            = '0;
    o_bmap_request.write      = 1'b0;
    o_bmap_request.address    = fetch_index_r;
    o_bmap_request.write_data = '0;
    o_bmap_request.write_mask = '0;
  end

  // Remember where the granted read goes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || i_abort) begin
      flight_valid_r <= 1'b0;
    end else begin
      flight_valid_r <= fetch_active && i_bmap_grant;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fetch_active && i_bmap_grant) begin
      flight_slot_r <= fetch_row_r[FOREGROUND_SLOT_WIDTH-1:0];
      flight_col_r  <= fetch_col_r;
      flight_last_r <= fetch_row_last;
    end
  end

  // Store foreground bit, mean and gain
  assign read_record = block_record_t'(i_bmap_read_data);

  always_ff @(posedge i_clk) begin
    if (flight_valid_r && i_bmap_read_valid) begin
      foreground_r[flight_slot_r][flight_col_r] <= read_record.foreground;
      scale_r[flight_slot_r[0]][flight_col_r]   <= {read_record.mean, read_record.gain};
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || i_abort) begin
      fetched_rows_r <= '0;
    end else if (flight_valid_r && i_bmap_read_valid && flight_last_r) begin
      fetched_rows_r <= fetched_rows_r + 1'b1;
    end
  end

  //---------------------------------------------------------------------------
  // Tile walk, raster order, one tile decided per cycle
  //---------------------------------------------------------------------------

  // Find foreground blocks within the reach of the tile
  always_comb begin
    logic [FOREGROUND_SLOT_WIDTH-1:0] slot;
    logic [      BLOCK_COL_WIDTH-1:0] own_col;
    logic [      BLOCK_COL_WIDTH-1:0] side_col;
    logic                             side_valid;
    logic [      ROW_COUNT_WIDTH-1:0] next_row;
    slot = walk_row_r[FOREGROUND_SLOT_WIDTH-1:0];
    own_col = walk_word_r[COL_WORD_WIDTH-1:1];
    if (walk_word_r[0]) begin
      side_col   = own_col + 1'b1;
      side_valid = ({1'b0, own_col} + 1'b1 < blocks_wide);
    end else begin
      side_col   = own_col - 1'b1;
      side_valid = (own_col != '0);
    end
    next_row = {1'b0, walk_row_r} + 1'b1;
    reached  = foreground_r[slot][own_col] || (side_valid && foreground_r[slot][side_col]);
    if (walk_row_r != '0) begin
      reached |= foreground_r[slot - 1'b1][own_col] ||
          (side_valid && foreground_r[slot - 1'b1][side_col]);
    end
    if (next_row < blocks_high) begin
      reached |= foreground_r[slot + 1'b1][own_col] ||
          (side_valid && foreground_r[slot + 1'b1][side_col]);
    end
  end

  assign walk_last = ({1'b0, walk_word_r} == words_wide - 1'b1) &&
      ({1'b0, walk_row_r} == blocks_high - 1'b1);
  assign rows_ready = (fetched_rows_r == blocks_high) ||
      (fetched_rows_r >= ROW_COUNT_WIDTH'(walk_row_r) + ROW_COUNT_WIDTH'(2));

  // Read a tile once the buffer has handed on its last row
  assign port_free = !request_r && (response_r == '0) &&
      (!data_active_r || ((data_row_r == '1) && advance));
  assign walk_step = walking_r && rows_ready && (!reached || port_free);
  assign read_go = walk_step && reached;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      busy_r      <= 1'b0;
      walking_r   <= 1'b0;
      walk_row_r  <= '0;
      walk_word_r <= '0;
    end else if (i_start) begin
      busy_r      <= 1'b1;
      walking_r   <= 1'b1;
      walk_row_r  <= '0;
      walk_word_r <= '0;
    end else begin
      if (walk_step) begin
        if (walk_last) begin
          walking_r <= 1'b0;
        end else if ({1'b0, walk_word_r} == words_wide - 1'b1) begin
          walk_word_r <= '0;
          walk_row_r  <= walk_row_r + 1'b1;
        end else begin
          walk_word_r <= walk_word_r + 1'b1;
        end
      end
      if (busy_r && !walking_r && !request_r && (response_r == '0) && !data_active_r &&
          !difference_valid_r && !product_valid_r) begin
        busy_r <= 1'b0;
      end
    end
  end

  assign o_busy = busy_r;

  //---------------------------------------------------------------------------
  // Block rows written back
  //---------------------------------------------------------------------------

  // Take the block row of the oldest word in flight, the pipeline keeps order
  always_comb begin
    if (product_valid_r) begin
      rows_done_nxt = ROW_COUNT_WIDTH'(product_row_r[ROW_WIDTH-1:BLOCK_SHIFT]);
    end else if (difference_valid_r) begin
      rows_done_nxt = ROW_COUNT_WIDTH'(difference_row_r[ROW_WIDTH-1:BLOCK_SHIFT]);
    end else if (request_r || (response_r != '0) || data_active_r) begin
      rows_done_nxt = ROW_COUNT_WIDTH'(tile_row_r);
    end else if (walking_r) begin
      rows_done_nxt = ROW_COUNT_WIDTH'(walk_row_r);
    end else begin
      rows_done_nxt = blocks_high;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || i_abort) begin
      rows_done_r <= '0;
    end else if (busy_r) begin
      rows_done_r <= rows_done_nxt;
    end
  end

  assign o_rows_done = rows_done_r;

  //---------------------------------------------------------------------------
  // Tile read, once per tile, in a cycle the strips leave free
  //---------------------------------------------------------------------------

  // Retry the request while the strips read
  assign read_accept = request_r && !i_strips_reading;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || i_abort) begin
      request_r  <= 1'b0;
      response_r <= '0;
    end else begin
      request_r  <= read_go || (request_r && i_strips_reading);
      response_r <= TILE_LATENCY'({response_r, read_accept});
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_go) begin
      tile_request_r.first_row <= TILE_ROW_WIDTH'({walk_row_r, {TILE_ROW_INDEX_WIDTH{1'b0}}});
      tile_request_r.col_word  <= walk_word_r;
      tile_scale_r             <= scale_r[walk_row_r[0]][walk_word_r[COL_WORD_WIDTH-1:1]];
      tile_row_r               <= walk_row_r;
      tile_word_r              <= walk_word_r;
    end
  end

  assign o_tile_valid   = read_accept;
  assign o_tile_request = tile_request_r;

  // Keep the 16 rows, since the strips read the banks before they are used
  assign buffer_enable  = response_r[TILE_LATENCY-1];

  ngb_clock_gate u_buffer_gate (
      .i_clk        (i_clk),
      .i_enable     (buffer_enable || !i_rst_n),
      .i_test_enable(1'b0),
      .o_clk        (buffer_clk)
  );

  always_ff @(posedge buffer_clk) begin
    buffer_r <= i_tile_data;
  end

  // Hand on one row of the buffer per free bank cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || i_abort) begin
      data_active_r <= 1'b0;
      data_row_r    <= '0;
    end else if (response_r[TILE_LATENCY-1]) begin
      data_active_r <= 1'b1;
      data_row_r    <= '0;
    end else if (take) begin
      data_active_r <= (data_row_r != '1);
      data_row_r    <= data_row_r + 1'b1;
    end
  end

  //---------------------------------------------------------------------------
  // Normalize one word per cycle and write it back
  //---------------------------------------------------------------------------

  // A tile read uses every bank, so the write waits and the pipeline holds
  assign advance = !i_strips_reading && !request_r;
  assign take = data_active_r && advance;
  assign difference_enable = take;
  assign product_enable = advance && difference_valid_r;
  assign o_enable = difference_enable || product_enable;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || i_abort) begin
      difference_valid_r <= 1'b0;
      product_valid_r    <= 1'b0;
    end else if (advance) begin
      difference_valid_r <= take;
      product_valid_r    <= difference_valid_r;
    end
  end

  ngb_clock_gate u_difference_gate (
      .i_clk        (i_clk),
      .i_enable     (difference_enable || !i_rst_n),
      .i_test_enable(1'b0),
      .o_clk        (difference_clk)
  );

  ngb_clock_gate u_product_gate (
      .i_clk        (i_clk),
      .i_enable     (product_enable || !i_rst_n),
      .i_test_enable(1'b0),
      .o_clk        (product_clk)
  );

  // Subtract the block mean
  always_comb begin
    for (int pixel = 0; pixel < PIXELS_PER_WORD; pixel++) begin
      logic [PIXEL_WIDTH-1:0] value;
      value = buffer_r[data_row_r][PIXEL_WIDTH*pixel+:PIXEL_WIDTH];
      difference[pixel] = $signed({1'b0, value}) - $signed({1'b0, tile_scale_r.mean});
    end
  end

  always_ff @(posedge difference_clk) begin
    difference_r      <= difference;
    gain_r            <= tile_scale_r.gain;
    difference_row_r  <= {tile_row_r, data_row_r};
    difference_word_r <= tile_word_r;
  end

  // Multiply by the gain, round, shift and saturate
  always_comb begin
    for (int pixel = 0; pixel < PIXELS_PER_WORD; pixel++) begin
      logic signed [ SCALED_WIDTH-1:0] product;
      logic signed [ROUNDED_WIDTH-1:0] rounded;
      product = SCALED_WIDTH'(difference_r[pixel]) * SCALED_WIDTH'($signed({1'b0, gain_r}));
      rounded = ROUNDED_WIDTH'((product + SCALED_WIDTH'(NORM_ROUND)) >>> NORM_SHIFT);
      if (rounded > ROUNDED_WIDTH'(NORM_MAX)) begin
        normalized[pixel] = NORM_MAX;
      end else if (rounded < ROUNDED_WIDTH'(NORM_MIN)) begin
        normalized[pixel] = NORM_MIN;
      end else begin
        normalized[pixel] = NORM_WIDTH'(rounded);
      end
    end
  end

  always_ff @(posedge product_clk) begin
    for (int pixel = 0; pixel < PIXELS_PER_WORD; pixel++) begin
      product_data_r[PIXEL_WIDTH*pixel+:PIXEL_WIDTH] <= normalized[pixel];
    end
    product_row_r  <= difference_row_r;
    product_word_r <= difference_word_r;
  end

  // Write the normalized word over the raw one
  assign o_write_valid    = product_valid_r && advance;
  assign o_write_row      = product_row_r;
  assign o_write_col_word = product_word_r;
  assign o_write_data     = product_data_r;

`ifndef SYNTHESIS
  // Check tile data arrives TILE_LATENCY cycles after the accepted request
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   o_tile_valid |-> ##TILE_LATENCY i_tile_valid)
  else $error("ngb_gabor_prenorm: tile data missing after the request");

  // Check no read or write in a cycle the strips read
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_strips_reading |-> !o_tile_valid && !o_write_valid)
  else $error("ngb_gabor_prenorm: bank access in a strip read cycle");

  // Check no read and write in one cycle
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_tile_valid && o_write_valid))
  else $error("ngb_gabor_prenorm: tile read and write in one cycle");

  // Check a read that waits goes in the next cycle, since strips never read twice in a row
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start || i_abort)
                   request_r && i_strips_reading |=> read_accept)
  else $error("ngb_gabor_prenorm: tile read waited two cycles");

  // Check a tile never lands on rows still to be used
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   response_r[TILE_LATENCY-1] |-> !data_active_r)
  else $error("ngb_gabor_prenorm: tile arrives while the buffer is in use");

  // Check one tile in flight at a time
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   read_go |-> !request_r && (response_r == '0))
  else $error("ngb_gabor_prenorm: second tile requested before the first arrived");

  // Check pipeline never frozen with data inside
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   difference_valid_r && advance |-> product_enable)
  else $error("ngb_gabor_prenorm: product stage closed on a valid word");

  // Check block rows finish in order and never count back
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start || i_abort)
                   busy_r |-> rows_done_nxt >= rows_done_r && rows_done_nxt <= blocks_high)
  else
    $error(
        "ngb_gabor_prenorm: written-back row count went from %0d to %0d", rows_done_r, rows_done_nxt
    );

  // Check each write belongs to a block row not yet counted as written back
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   o_write_valid |-> ROW_COUNT_WIDTH'(o_write_row[ROW_WIDTH-1:BLOCK_SHIFT]) >=
                   rows_done_r)
  else $error("ngb_gabor_prenorm: write to row %0d after its block row was counted", o_write_row);

  // Check the walk uses fetched records only
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort) walk_step |-> !$isunknown(
      reached
  ))
  else $error("ngb_gabor_prenorm: reach decided on unknown records");

  // Check block-map request held until granted
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start || i_abort)
                   o_bmap_valid && !i_bmap_grant |=> o_bmap_valid && $stable(
      o_bmap_request
  ))
  else $error("ngb_gabor_prenorm: block-map request changed before grant");

  // Check read data only for a granted read
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   flight_valid_r |-> i_bmap_read_valid)
  else $error("ngb_gabor_prenorm: block-map read data missing");
`endif

endmodule
