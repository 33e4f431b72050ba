// Orientation field
module ngb_orient
  import ngb_pkg::*;
(
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_start,
    input  logic                                i_abort,
    input  job_config_t                         i_config,
    output logic                                o_busy,
    // Block sums in
    input  logic                                i_sums_valid,
    input  block_sums_t                         i_sums,
    output logic                                o_sums_ready,
    // Coherence out, raster order
    output logic                                o_coherence_valid,
    output logic          [COHERENCE_WIDTH-1:0] o_coherence,
    input  logic                                i_coherence_ready,
    // Block-map writes
    output logic                                o_bmap_valid,
    output bmap_request_t                       o_bmap_request,
    input  logic                                i_bmap_grant
);

  // Block vector widths, bounded by a Sobel sum of at most 256 * 1020^2
  localparam int VX_WIDTH = 19;
  localparam int VY_WIDTH = 20;
  localparam int TRACE_WIDTH = 20;
  localparam int VECTOR_SHIFT = 10;
  localparam int COHERENCE_CORDIC_WIDTH = 22;
  localparam int PRODUCT_WIDTH = 28;
  localparam int REMAINDER_WIDTH = 30;
  localparam int QUOTIENT_STEPS = 9;
  localparam int DIVIDE_STEP_WIDTH = 4;
  localparam logic [COHERENCE_WIDTH-1:0] COHERENCE_MAX = 8'd255;

  // Smoothing widths, weights sum to 9 per column and 81 per block
  localparam int ROW_SLOTS = 5;
  localparam int SLOT_WIDTH = 3;
  localparam int TAPS = 5;
  localparam int TAP_WIDTH = 3;
  localparam int COLUMN_X_WIDTH = VX_WIDTH + 4;
  localparam int COLUMN_Y_WIDTH = VY_WIDTH + 4;
  localparam int SMOOTH_X_WIDTH = VX_WIDTH + 7;
  localparam int SMOOTH_Y_WIDTH = VY_WIDTH + 7;
  localparam int ORIENT_CORDIC_WIDTH = SMOOTH_Y_WIDTH + 2;
  localparam int PIPE_STAGES = 3;
  localparam logic [15:0] BIN_OFFSET = 16'd34816;

  localparam int BLOCK_ROW_WIDTH = BLOCK_Y_WIDTH + 1;
  localparam int BLOCK_COL_WIDTH = BLOCK_X_WIDTH + 1;

  typedef logic [BLOCK_ROW_WIDTH-1:0] block_row_t;
  typedef logic [BLOCK_COL_WIDTH-1:0] block_col_t;
  typedef logic [SLOT_WIDTH-1:0] slot_t;
  typedef logic signed [VX_WIDTH-1:0] vx_t;
  typedef logic signed [VY_WIDTH-1:0] vy_t;

  typedef enum logic [2:0] {
    COH_IDLE,
    COH_LOAD,
    COH_CORDIC,
    COH_PRODUCT,
    COH_DIVIDE,
    COH_SEND
  } coherence_state_e;

  typedef enum logic [2:0] {
    SMOOTH_IDLE,
    SMOOTH_WAIT,
    SMOOTH_READ,
    SMOOTH_DRAIN,
    SMOOTH_CORDIC,
    SMOOTH_WRITE
  } smooth_state_e;

  // Frame size in blocks
  block_row_t block_rows;
  block_col_t block_cols;
  assign block_rows = block_row_t'(i_config.height[SIZE_WIDTH-1:4]);
  assign block_cols = block_col_t'(i_config.width[SIZE_WIDTH-1:4]);

  // Next slot of the row ring
  function automatic slot_t next_slot(input slot_t slot);
    next_slot = (slot == slot_t'(ROW_SLOTS - 1)) ? '0 : slot + 1'b1;
  endfunction

  // Slot of row r + tap - 2 for row r in slot
  function automatic slot_t tap_slot(input slot_t slot, input int tap);
    int sum;
    sum = int'(slot) + tap + ROW_SLOTS - 2;
    if (sum >= 2 * ROW_SLOTS) begin
      sum -= 2 * ROW_SLOTS;
    end else if (sum >= ROW_SLOTS) begin
      sum -= ROW_SLOTS;
    end
    tap_slot = slot_t'(sum);
  endfunction

  // Block position a is before position b in raster order
  function automatic logic raster_before(input block_row_t a_row, input block_col_t a_col,
                                         input block_row_t b_row, input block_col_t b_col);
    raster_before = (a_row < b_row) || ((a_row == b_row) && (a_col < b_col));
  endfunction

  // Job state
  logic busy_r;
  logic busy_nxt;

  // Coherence state
  coherence_state_e coherence_state_r;
  coherence_state_e coherence_state_nxt;
  block_row_t accept_row_r;
  block_row_t accept_row_nxt;
  block_col_t accept_col_r;
  block_col_t accept_col_nxt;
  logic accept_done_r;
  logic accept_done_nxt;
  slot_t accept_slot_r;
  slot_t accept_slot_nxt;
  block_row_t store_row_r;
  block_row_t store_row_nxt;
  block_col_t store_col_r;
  block_col_t store_col_nxt;
  slot_t store_slot_r;
  slot_t store_slot_nxt;
  logic store_done_r;
  logic store_done_nxt;
  vx_t vx_r;
  vx_t vx_nxt;
  vy_t vy_r;
  vy_t vy_nxt;
  logic [TRACE_WIDTH-1:0] trace_r;
  logic [TRACE_WIDTH-1:0] trace_nxt;
  logic [PRODUCT_WIDTH-1:0] product_high_r;
  logic [PRODUCT_WIDTH-1:0] product_high_nxt;
  logic [PRODUCT_WIDTH-1:0] product_low_r;
  logic [PRODUCT_WIDTH-1:0] product_low_nxt;
  logic [REMAINDER_WIDTH-1:0] remainder_r;
  logic [REMAINDER_WIDTH-1:0] remainder_nxt;
  logic [DIVIDE_STEP_WIDTH-1:0] divide_step_r;
  logic [DIVIDE_STEP_WIDTH-1:0] divide_step_nxt;
  logic [COHERENCE_WIDTH-1:0] quotient_r;
  logic [COHERENCE_WIDTH-1:0] quotient_nxt;
  logic [COHERENCE_WIDTH-1:0] coherence_r;
  logic [COHERENCE_WIDTH-1:0] coherence_nxt;
  logic store_write;
  logic sums_ready;
  logic sums_accept;
  logic slot_free;
  block_row_t reader_row;
  block_col_t reader_col;

  // Coherence CORDIC
  logic coherence_cordic_start;
  logic coherence_cordic_done;
  logic signed [COHERENCE_CORDIC_WIDTH-1:0] coherence_magnitude;
  logic [COHERENCE_CORDIC_WIDTH-2:0] magnitude;
  logic unused_coherence_busy;
  logic [15:0] unused_coherence_angle;
  logic [REMAINDER_WIDTH-1:0] divisor_shifted;
  logic [REMAINDER_WIDTH:0] trial;

  // Row ring of block vectors and coherences
  vx_t vx_store_r[ROW_SLOTS][MAX_BLOCKS_X];
  vy_t vy_store_r[ROW_SLOTS][MAX_BLOCKS_X];
  logic [COHERENCE_WIDTH-1:0] coherence_store_r[ROW_SLOTS][MAX_BLOCKS_X];

  // Smoothing state
  smooth_state_e smooth_state_r;
  smooth_state_e smooth_state_nxt;
  block_row_t smooth_row_r;
  block_row_t smooth_row_nxt;
  block_col_t smooth_col_r;
  block_col_t smooth_col_nxt;
  slot_t smooth_slot_r;
  slot_t smooth_slot_nxt;
  logic [BLOCK_INDEX_WIDTH-1:0] smooth_index_r;
  logic [BLOCK_INDEX_WIDTH-1:0] smooth_index_nxt;
  logic smooth_done_r;
  logic smooth_done_nxt;
  logic [TAP_WIDTH-1:0] read_tap_r;
  logic [TAP_WIDTH-1:0] read_tap_nxt;
  logic smooth_ready;
  block_row_t last_needed_row;
  block_col_t last_needed_col;
  logic read_issue;

  // Smoothing pipeline
  logic [PIPE_STAGES-1:0] pipe_valid_r;
  logic [TAP_WIDTH-1:0] read_weight_tap_r;
  logic [TAP_WIDTH-1:0] outer_weight_tap_r;
  logic [TAP_WIDTH-1:0] column_weight_tap_r;
  logic signed [COLUMN_X_WIDTH-1:0] outer_x_r;
  logic signed [COLUMN_X_WIDTH-1:0] inner_x_r;
  logic signed [COLUMN_Y_WIDTH-1:0] outer_y_r;
  logic signed [COLUMN_Y_WIDTH-1:0] inner_y_r;
  vx_t tap_vx_r[TAPS];
  vy_t tap_vy_r[TAPS];
  logic signed [COLUMN_X_WIDTH-1:0] column_x_r;
  logic signed [COLUMN_Y_WIDTH-1:0] column_y_r;
  logic signed [SMOOTH_X_WIDTH-1:0] smooth_x_r;
  logic signed [SMOOTH_Y_WIDTH-1:0] smooth_y_r;
  logic [COHERENCE_WIDTH-1:0] center_coherence_r;
  logic signed [BLOCK_COL_WIDTH+1:0] read_col;
  logic read_col_inside;

  // Read select copies, each driving one small multiplexer
  slot_t tap_slot_nxt[TAPS];
  slot_t [TAPS-1:0] tap_vx_slot_r;
  slot_t [TAPS-1:0] tap_vy_slot_r;
  slot_t center_slot_r;
  logic [ROW_SLOTS-1:0][BLOCK_X_WIDTH-1:0] center_col_r;

  // Column reads of each row slot, kept as nets so that synthesis selects the
  // column before the row slot and shares the column read between the taps
  (* keep *) vx_t slot_vx[ROW_SLOTS];
  (* keep *) vy_t slot_vy[ROW_SLOTS];
  (* keep *) logic [COHERENCE_WIDTH-1:0] slot_coherence[ROW_SLOTS];

  // Orientation CORDIC
  logic orient_cordic_start;
  logic orient_cordic_done;
  logic [15:0] orient_angle;
  logic [15:0] binned_angle;
  logic unused_orient_busy;
  logic signed [ORIENT_CORDIC_WIDTH-1:0] unused_orient_magnitude;
  logic smooth_zero;
  bmap_request_t request_r;
  bmap_request_t request_nxt;

  // Accept a block when the coherence unit is idle and its row slot is free
  assign last_needed_row = accept_row_r - block_row_t'(3);
  assign last_needed_col = (accept_col_r + block_col_t'(2) < block_cols) ?
      accept_col_r + block_col_t'(2) : block_cols - 1'b1;
  assign reader_row = smooth_row_r;
  assign reader_col = smooth_col_r;
  assign slot_free = (accept_row_r < block_row_t'(ROW_SLOTS)) || smooth_done_r || raster_before(
      last_needed_row, last_needed_col, reader_row, reader_col
  );
  assign sums_ready = busy_r && !accept_done_r && (coherence_state_r == COH_IDLE) && slot_free;
  assign sums_accept = sums_ready && i_sums_valid;
  assign o_sums_ready = sums_ready;

  assign magnitude = coherence_magnitude[COHERENCE_CORDIC_WIDTH-2:0];
  assign divisor_shifted = REMAINDER_WIDTH'(trace_r) << divide_step_r;
  assign trial = {1'b0, remainder_r} - {1'b0, divisor_shifted};
  assign coherence_cordic_start = (coherence_state_r == COH_LOAD);

  // Block vector, CORDIC magnitude and restoring division per block
  always_comb begin
    coherence_state_nxt = coherence_state_r;
    accept_row_nxt      = accept_row_r;
    accept_col_nxt      = accept_col_r;
    accept_slot_nxt     = accept_slot_r;
    accept_done_nxt     = accept_done_r;
    store_row_nxt       = store_row_r;
    store_col_nxt       = store_col_r;
    store_slot_nxt      = store_slot_r;
    store_done_nxt      = store_done_r;
    vx_nxt              = vx_r;
    vy_nxt              = vy_r;
    trace_nxt           = trace_r;
    product_high_nxt    = product_high_r;
    product_low_nxt     = product_low_r;
    remainder_nxt       = remainder_r;
    divide_step_nxt     = divide_step_r;
    quotient_nxt        = quotient_r;
    coherence_nxt       = coherence_r;
    store_write         = 1'b0;
    case (coherence_state_r)
      COH_IDLE: begin
        if (sums_accept) begin
          vx_nxt =
              vx_t'(($signed({2'b00, i_sums.gxx}) - $signed({2'b00, i_sums.gyy})) >>> VECTOR_SHIFT);
          vy_nxt = vy_t'(i_sums.gxy >>> (VECTOR_SHIFT - 1));
          trace_nxt = TRACE_WIDTH'((30'(i_sums.gxx) + 30'(i_sums.gyy)) >> VECTOR_SHIFT);
          coherence_state_nxt = COH_LOAD;
          if (accept_col_r == block_cols - 1'b1) begin
            accept_col_nxt  = '0;
            accept_row_nxt  = accept_row_r + 1'b1;
            accept_slot_nxt = next_slot(accept_slot_r);
            accept_done_nxt = (accept_row_r == block_rows - 1'b1);
          end else begin
            accept_col_nxt = accept_col_r + 1'b1;
          end
        end
      end
      COH_LOAD: begin
        coherence_state_nxt = COH_CORDIC;
      end
      COH_CORDIC: begin
        if (coherence_cordic_done) begin
          // Split 155 m into two partial sums to keep each adder short
          product_high_nxt = (PRODUCT_WIDTH'(magnitude) << 7) + (PRODUCT_WIDTH'(magnitude) << 4);
          product_low_nxt = (PRODUCT_WIDTH'(magnitude) << 3) + (PRODUCT_WIDTH'(magnitude) << 1) +
              PRODUCT_WIDTH'(magnitude);
          if (trace_r == '0) begin
            coherence_nxt = '0;
            coherence_state_nxt = COH_SEND;
            store_write = 1'b1;
          end else begin
            coherence_state_nxt = COH_PRODUCT;
          end
        end
      end
      COH_PRODUCT: begin
        remainder_nxt = REMAINDER_WIDTH'(product_high_r) + REMAINDER_WIDTH'(product_low_r);
        divide_step_nxt = DIVIDE_STEP_WIDTH'(QUOTIENT_STEPS - 1);
        quotient_nxt = '0;
        coherence_state_nxt = COH_DIVIDE;
      end
      COH_DIVIDE: begin
        // Step 8 only detects a quotient of 256 or more, which saturates
        if (!trial[REMAINDER_WIDTH]) begin
          remainder_nxt = trial[REMAINDER_WIDTH-1:0];
        end
        quotient_nxt = {quotient_r[COHERENCE_WIDTH-2:0], !trial[REMAINDER_WIDTH]};
        divide_step_nxt = divide_step_r - 1'b1;
        if (divide_step_r == DIVIDE_STEP_WIDTH'(QUOTIENT_STEPS - 1) &&
            !trial[REMAINDER_WIDTH]) begin
          coherence_nxt = COHERENCE_MAX;
          coherence_state_nxt = COH_SEND;
          store_write = 1'b1;
        end else if (divide_step_r == '0) begin
          coherence_nxt = quotient_nxt;
          coherence_state_nxt = COH_SEND;
          store_write = 1'b1;
        end
      end
      COH_SEND: begin
        if (i_coherence_ready) begin
          coherence_state_nxt = COH_IDLE;
        end
      end
      default: begin
        coherence_state_nxt = COH_IDLE;
      end
    endcase
    if (store_write) begin
      if (store_col_r == block_cols - 1'b1) begin
        store_col_nxt  = '0;
        store_row_nxt  = store_row_r + 1'b1;
        store_slot_nxt = next_slot(store_slot_r);
        store_done_nxt = (store_row_r == block_rows - 1'b1);
      end else begin
        store_col_nxt = store_col_r + 1'b1;
      end
    end
  end

  ngb_cordic #(
      .WIDTH(COHERENCE_CORDIC_WIDTH)
  ) u_coherence_cordic (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_abort    (i_abort),
      .i_start    (coherence_cordic_start),
      .i_x        (COHERENCE_CORDIC_WIDTH'(vx_r)),
      .i_y        (COHERENCE_CORDIC_WIDTH'(vy_r)),
      .o_busy     (unused_coherence_busy),
      .o_done     (coherence_cordic_done),
      .o_magnitude(coherence_magnitude),
      .o_angle    (unused_coherence_angle)
  );

  // Store vector and coherence in the row ring
  always_ff @(posedge i_clk) begin
    if (store_write) begin
      vx_store_r[store_slot_r][store_col_r[BLOCK_X_WIDTH-1:0]] <= vx_r;
      vy_store_r[store_slot_r][store_col_r[BLOCK_X_WIDTH-1:0]] <= vy_r;
      coherence_store_r[store_slot_r][store_col_r[BLOCK_X_WIDTH-1:0]] <= coherence_nxt;
    end
  end

  // Smooth a block once its 5 x 5 neighbourhood is stored
  block_row_t needed_row;
  block_col_t needed_col;
  assign needed_row = (smooth_row_r + block_row_t'(2) < block_rows) ?
      smooth_row_r + block_row_t'(2) : block_rows - 1'b1;
  assign needed_col = (smooth_col_r + block_col_t'(2) < block_cols) ?
      smooth_col_r + block_col_t'(2) : block_cols - 1'b1;
  assign smooth_ready = store_done_r || raster_before(
      needed_row, needed_col, store_row_r, store_col_r
  );
  assign read_issue = (smooth_state_r == SMOOTH_READ);
  assign read_col = $signed({2'b00, smooth_col_r}) + $signed({4'b0000, read_tap_r}) - 7'sd2;
  assign read_col_inside = (read_col >= 0) && (read_col < $signed({2'b00, block_cols}));
  assign orient_cordic_start = (smooth_state_r == SMOOTH_DRAIN) && (pipe_valid_r == '0);
  assign binned_angle = orient_angle + BIN_OFFSET;
  assign smooth_zero = (smooth_x_r == '0) && (smooth_y_r == '0);

  always_comb begin
    smooth_state_nxt = smooth_state_r;
    smooth_row_nxt   = smooth_row_r;
    smooth_col_nxt   = smooth_col_r;
    smooth_slot_nxt  = smooth_slot_r;
    smooth_index_nxt = smooth_index_r;
    smooth_done_nxt  = smooth_done_r;
    read_tap_nxt     = read_tap_r;
    request_nxt      = request_r;
    case (smooth_state_r)
      SMOOTH_WAIT: begin
        if (smooth_done_r) begin
          smooth_state_nxt = SMOOTH_IDLE;
        end else if (smooth_ready) begin
          smooth_state_nxt = SMOOTH_READ;
          read_tap_nxt = '0;
        end
      end
      SMOOTH_READ: begin
        read_tap_nxt = read_tap_r + 1'b1;
        if (read_tap_r == TAP_WIDTH'(TAPS - 1)) begin
          smooth_state_nxt = SMOOTH_DRAIN;
        end
      end
      SMOOTH_DRAIN: begin
        if (pipe_valid_r == '0) begin
          smooth_state_nxt = SMOOTH_CORDIC;
        end
      end
      SMOOTH_CORDIC: begin
        if (orient_cordic_done) begin
          request_nxt.write = 1'b1;
          request_nxt.address = smooth_index_r;
          request_nxt.write_data = '0;
          request_nxt.write_data[ORIENT_BIN_WIDTH-1:0] =
              smooth_zero ? '0 : binned_angle[15:16-ORIENT_BIN_WIDTH];
          request_nxt.write_data[15:8] = center_coherence_r;
          request_nxt.write_mask = MASK_ORIENTATION | MASK_COHERENCE;
          smooth_state_nxt = SMOOTH_WRITE;
        end
      end
      SMOOTH_WRITE: begin
        if (i_bmap_grant) begin
          smooth_state_nxt = SMOOTH_WAIT;
          smooth_index_nxt = smooth_index_r + 1'b1;
          if (smooth_col_r == block_cols - 1'b1) begin
            smooth_col_nxt  = '0;
            smooth_row_nxt  = smooth_row_r + 1'b1;
            smooth_slot_nxt = next_slot(smooth_slot_r);
            smooth_done_nxt = (smooth_row_r == block_rows - 1'b1);
          end else begin
            smooth_col_nxt = smooth_col_r + 1'b1;
          end
        end
      end
      default: begin
        smooth_state_nxt = SMOOTH_IDLE;
      end
    endcase
  end

  // Select the row slot of each tap and leave out rows and columns outside the frame
  logic [TAPS-1:0] tap_inside;
  always_comb begin
    for (int tap = 0; tap < TAPS; tap++) begin
      logic signed [BLOCK_ROW_WIDTH+1:0] tap_row;
      tap_row = $signed({2'b00, smooth_row_r}) + $signed(8'(tap)) - 8'sd2;
      tap_slot_nxt[tap] = tap_slot(smooth_slot_nxt, tap);
      tap_inside[tap] = read_col_inside && tap_row >= 0 && tap_row < $signed({2'b00, block_rows});
    end
  end

  // Copy the slot and column selects one cycle early.
  // A single register would drive the multiplexers of all five taps, and the
  // flow does not buffer a register output before placement. The keep
  // attribute stops Yosys from merging the copies back into one register.
  (* keep *)
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      for (int tap = 0; tap < TAPS; tap++) begin
        tap_vx_slot_r[tap] <= tap_slot('0, tap);
        tap_vy_slot_r[tap] <= tap_slot('0, tap);
      end
      center_slot_r <= '0;
      for (int slot = 0; slot < ROW_SLOTS; slot++) begin
        center_col_r[slot] <= '0;
      end
    end else begin
      for (int tap = 0; tap < TAPS; tap++) begin
        tap_vx_slot_r[tap] <= tap_slot_nxt[tap];
        tap_vy_slot_r[tap] <= tap_slot_nxt[tap];
      end
      center_slot_r <= smooth_slot_nxt;
      for (int slot = 0; slot < ROW_SLOTS; slot++) begin
        center_col_r[slot] <= smooth_col_nxt[BLOCK_X_WIDTH-1:0];
      end
    end
  end

  // Read the tap column and the center coherence of each row slot
  always_comb begin
    for (int slot = 0; slot < ROW_SLOTS; slot++) begin
      slot_vx[slot] = vx_store_r[slot][read_col[BLOCK_X_WIDTH-1:0]];
      slot_vy[slot] = vy_store_r[slot][read_col[BLOCK_X_WIDTH-1:0]];
      slot_coherence[slot] = coherence_store_r[slot][center_col_r[slot]];
    end
  end

  // Read one column of five taps per cycle
  always_ff @(posedge i_clk) begin
    read_weight_tap_r <= read_tap_r;
    for (int tap = 0; tap < TAPS; tap++) begin
      if (tap_inside[tap]) begin
        tap_vx_r[tap] <= slot_vx[tap_vx_slot_r[tap]];
        tap_vy_r[tap] <= slot_vy[tap_vy_slot_r[tap]];
      end else begin
        tap_vx_r[tap] <= '0;
        tap_vy_r[tap] <= '0;
      end
    end
    if (read_issue && read_tap_r == TAP_WIDTH'(2)) begin
      center_coherence_r <= slot_coherence[center_slot_r];
    end
  end

  // Weight the column with 1, 2, 3, 2, 1 as outer taps plus twice the inner taps
  always_ff @(posedge i_clk) begin
    outer_weight_tap_r <= read_weight_tap_r;
    outer_x_r <= COLUMN_X_WIDTH'(tap_vx_r[0]) + COLUMN_X_WIDTH'(tap_vx_r[2]) +
        COLUMN_X_WIDTH'(tap_vx_r[4]);
    inner_x_r <= COLUMN_X_WIDTH'(tap_vx_r[1]) + COLUMN_X_WIDTH'(tap_vx_r[2]) +
        COLUMN_X_WIDTH'(tap_vx_r[3]);
    outer_y_r <= COLUMN_Y_WIDTH'(tap_vy_r[0]) + COLUMN_Y_WIDTH'(tap_vy_r[2]) +
        COLUMN_Y_WIDTH'(tap_vy_r[4]);
    inner_y_r <= COLUMN_Y_WIDTH'(tap_vy_r[1]) + COLUMN_Y_WIDTH'(tap_vy_r[2]) +
        COLUMN_Y_WIDTH'(tap_vy_r[3]);
  end

  always_ff @(posedge i_clk) begin
    column_weight_tap_r <= outer_weight_tap_r;
    column_x_r <= outer_x_r + (inner_x_r <<< 1);
    column_y_r <= outer_y_r + (inner_y_r <<< 1);
  end

  // Accumulate the columns with 1, 2, 3, 2, 1
  logic signed [SMOOTH_X_WIDTH-1:0] weighted_x;
  logic signed [SMOOTH_Y_WIDTH-1:0] weighted_y;
  always_comb begin
    case (column_weight_tap_r)
      3'd1, 3'd3: begin
        weighted_x = SMOOTH_X_WIDTH'(column_x_r) <<< 1;
        weighted_y = SMOOTH_Y_WIDTH'(column_y_r) <<< 1;
      end
      3'd2: begin
        weighted_x = (SMOOTH_X_WIDTH'(column_x_r) <<< 1) + SMOOTH_X_WIDTH'(column_x_r);
        weighted_y = (SMOOTH_Y_WIDTH'(column_y_r) <<< 1) + SMOOTH_Y_WIDTH'(column_y_r);
      end
      default: begin
        weighted_x = SMOOTH_X_WIDTH'(column_x_r);
        weighted_y = SMOOTH_Y_WIDTH'(column_y_r);
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (pipe_valid_r[PIPE_STAGES-1]) begin
      smooth_x_r <= (column_weight_tap_r == '0 ? '0 : smooth_x_r) + weighted_x;
      smooth_y_r <= (column_weight_tap_r == '0 ? '0 : smooth_y_r) + weighted_y;
    end
  end

  // Track taps through the pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      pipe_valid_r <= '0;
    end else begin
      pipe_valid_r <= {pipe_valid_r[PIPE_STAGES-2:0], read_issue};
    end
  end

  ngb_cordic #(
      .WIDTH(ORIENT_CORDIC_WIDTH)
  ) u_orient_cordic (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_abort    (i_abort),
      .i_start    (orient_cordic_start),
      .i_x        (ORIENT_CORDIC_WIDTH'(smooth_x_r)),
      .i_y        (ORIENT_CORDIC_WIDTH'(smooth_y_r)),
      .o_busy     (unused_orient_busy),
      .o_done     (orient_cordic_done),
      .o_magnitude(unused_orient_magnitude),
      .o_angle    (orient_angle)
  );

  // Job control
  always_comb begin
    busy_nxt = busy_r;
    if (i_abort) begin
      busy_nxt = 1'b0;
    end else if (i_start) begin
      busy_nxt = 1'b1;
    end else if (busy_r && smooth_done_r && smooth_state_r == SMOOTH_IDLE &&
                 coherence_state_r == COH_IDLE) begin
      busy_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      busy_r            <= 1'b0;
      coherence_state_r <= COH_IDLE;
      smooth_state_r    <= SMOOTH_IDLE;
    end else if (i_start) begin
      busy_r            <= 1'b1;
      coherence_state_r <= COH_IDLE;
      smooth_state_r    <= SMOOTH_WAIT;
    end else begin
      busy_r            <= busy_nxt;
      coherence_state_r <= coherence_state_nxt;
      smooth_state_r    <= smooth_state_nxt;
    end
  end

  // Positions and counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      accept_row_r   <= '0;
      accept_col_r   <= '0;
      accept_slot_r  <= '0;
      accept_done_r  <= 1'b0;
      store_row_r    <= '0;
      store_col_r    <= '0;
      store_slot_r   <= '0;
      store_done_r   <= 1'b0;
      smooth_row_r   <= '0;
      smooth_col_r   <= '0;
      smooth_slot_r  <= '0;
      smooth_index_r <= '0;
      smooth_done_r  <= 1'b0;
      read_tap_r     <= '0;
    end else begin
      accept_row_r   <= accept_row_nxt;
      accept_col_r   <= accept_col_nxt;
      accept_slot_r  <= accept_slot_nxt;
      accept_done_r  <= accept_done_nxt;
      store_row_r    <= store_row_nxt;
      store_col_r    <= store_col_nxt;
      store_slot_r   <= store_slot_nxt;
      store_done_r   <= store_done_nxt;
      smooth_row_r   <= smooth_row_nxt;
      smooth_col_r   <= smooth_col_nxt;
      smooth_slot_r  <= smooth_slot_nxt;
      smooth_index_r <= smooth_index_nxt;
      smooth_done_r  <= smooth_done_nxt;
      read_tap_r     <= read_tap_nxt;
    end
  end

  // Datapath registers
  always_ff @(posedge i_clk) begin
    vx_r           <= vx_nxt;
    vy_r           <= vy_nxt;
    trace_r        <= trace_nxt;
    product_high_r <= product_high_nxt;
    product_low_r  <= product_low_nxt;
    remainder_r    <= remainder_nxt;
    divide_step_r  <= divide_step_nxt;
    quotient_r     <= quotient_nxt;
    coherence_r    <= coherence_nxt;
    request_r      <= request_nxt;
  end

  assign o_busy = busy_r;

  // Inputs used by other units, the sign of a magnitude and the angle below the bin
  logic unused_inputs;
  assign unused_inputs = ^{i_config.thin, i_config.thin_threshold, i_config.thin_polarity,
                           i_config.thin_max_iterations, i_config.bin_base, i_config.skel_base,
                           i_config.blend, i_config.quad, i_config.odd_shift, i_config.odd_base,
                           i_config.width[3:0], i_config.height[3:0], i_config.variance_threshold,
                           i_config.coherence_threshold, i_config.target_deviation,
                           i_config.default_frequency, i_config.output_shift,
                           i_config.output_offset, i_config.fill_value, i_config.frame_base,
                           i_config.image_base, i_config.map_base, i_sums.pixel_sum,
                           i_sums.square_sum, coherence_magnitude[COHERENCE_CORDIC_WIDTH-1],
                           binned_angle[15-ORIENT_BIN_WIDTH:0]};
  assign o_coherence_valid = (coherence_state_r == COH_SEND);
  assign o_coherence = coherence_r;
  assign o_bmap_valid = (smooth_state_r == SMOOTH_WRITE);
  assign o_bmap_request = request_r;

`ifndef SYNTHESIS
  // Count transfers of the job
  int unsigned sums_count;
  int unsigned coherence_count;
  int unsigned write_count;
  int unsigned block_count;
  assign block_count = int'(block_rows) * int'(block_cols);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      sums_count      <= 0;
      coherence_count <= 0;
      write_count     <= 0;
    end else begin
      if (sums_accept) begin
        sums_count <= sums_count + 1;
      end
      if (o_coherence_valid && i_coherence_ready) begin
        coherence_count <= coherence_count + 1;
      end
      if (o_bmap_valid && i_bmap_grant) begin
        write_count <= write_count + 1;
      end
    end
  end

  // Hold coherence and request until taken
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   o_coherence_valid && !i_coherence_ready |=>
                   o_coherence_valid && $stable(
      o_coherence
  ))
  else $error("ngb_orient: coherence dropped or changed before ready");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   o_bmap_valid && !i_bmap_grant |=> o_bmap_valid && $stable(
      o_bmap_request
  ))
  else $error("ngb_orient: block-map request dropped or changed before grant");

  // Request only while busy and only the own fields
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_bmap_valid |-> busy_r && o_bmap_request.write &&
                   o_bmap_request.write_mask == (MASK_ORIENTATION | MASK_COHERENCE) &&
                   32'(o_bmap_request.address) < block_count)
  else $error("ngb_orient: block-map request outside the smoothing phase");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_coherence_valid |-> busy_r)
  else $error("ngb_orient: coherence valid while idle");

  // Read select copies agree with the smoothing position
  slot_t expected_tap_slots[TAPS];
  always_comb begin
    for (int tap = 0; tap < TAPS; tap++) begin
      expected_tap_slots[tap] = tap_slot(smooth_slot_r, tap);
    end
  end

  for (genvar tap = 0; tap < TAPS; tap++) begin : g_tap_select
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     tap_vx_slot_r[tap] == expected_tap_slots[tap] &&
                     tap_vy_slot_r[tap] == expected_tap_slots[tap])
    else $error("ngb_orient: slot select copy of tap %0d differs", tap);
  end

  for (genvar slot = 0; slot < ROW_SLOTS; slot++) begin : g_center_select
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     center_col_r[slot] == smooth_col_r[BLOCK_X_WIDTH-1:0])
    else $error("ngb_orient: center column copy of slot %0d differs", slot);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) center_slot_r == smooth_slot_r)
  else $error("ngb_orient: center slot copy differs");

  // One transfer of each kind per block
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   busy_r |-> sums_count <= block_count && coherence_count <= block_count &&
                   write_count <= block_count)
  else $error("ngb_orient: more transfers than blocks");

  // Written counts at the end
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   busy_r && !busy_nxt && !i_abort && !i_start |->
                   coherence_count == block_count && write_count == block_count)
  else
    $error(
        "ngb_orient: %0d coherences and %0d writes of %0d blocks",
        coherence_count,
        write_count,
        block_count
    );
`endif

endmodule
