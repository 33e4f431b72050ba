// Pass 1 gradient sums
module ngb_grad
  import ngb_pkg::*;
(
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    input  logic                                                i_start,
    input  logic                                                i_abort,
    input  job_config_t                                         i_config,
    output logic                                                o_busy,
    // Tile port
    output logic                                                o_tile_valid,
    output tile_request_t                                       o_tile_request,
    input  logic                                                i_tile_valid,
    input  logic          [FBUF_BANKS-1:0][FBUF_DATA_WIDTH-1:0] i_tile_data,
    // Block sums, raster order
    output logic                                                o_sums_valid,
    output block_sums_t                                         o_sums,
    input  logic                                                i_sums_ready
);

  // Window of one column word, rows 16 br - 1 to 16 br + 16
  localparam int WINDOW_ROWS = BLOCK_SIZE + 2;
  localparam int WINDOW_COLS = PIXELS_PER_WORD + 2;
  localparam int LANES = 4;
  localparam int NEIGHBOUR_ROWS = LANES + 2;
  localparam int STEPS_PER_WORD = BLOCK_SIZE * PIXELS_PER_WORD / LANES;
  localparam int STEP_WIDTH = $clog2(STEPS_PER_WORD);
  // Request both tiles of the first word, then wait for the lower one to land
  localparam int PROLOGUE_CYCLES = TILE_LATENCY + 4;
  localparam int PROLOGUE_WIDTH = 3;

  // Datapath widths, a Sobel term is at most 4 * 255
  localparam int GRADIENT_WIDTH = 11;
  localparam int SQUARE_WIDTH = 20;
  localparam int CROSS_WIDTH = 21;
  localparam int PIXEL_SQUARE_WIDTH = 16;
  localparam int LANE_SUM_EXTRA = 2;

  localparam int WORD_WIDTH = COL_WORD_WIDTH + 1;
  localparam int BLOCK_ROW_WIDTH = BLOCK_Y_WIDTH + 1;

  typedef logic [PIXEL_WIDTH-1:0] pixel_t;
  typedef logic signed [GRADIENT_WIDTH-1:0] gradient_t;
  typedef logic [WORD_WIDTH-1:0] word_t;
  typedef logic [BLOCK_ROW_WIDTH-1:0] block_row_t;
  typedef logic [SQUARE_WIDTH+LANE_SUM_EXTRA-1:0] lane_square_t;
  typedef logic signed [CROSS_WIDTH+LANE_SUM_EXTRA-1:0] lane_cross_t;
  typedef logic [PIXEL_WIDTH+LANE_SUM_EXTRA-1:0] lane_pixel_t;
  typedef logic [PIXEL_SQUARE_WIDTH+LANE_SUM_EXTRA-1:0] lane_pixel_square_t;

  typedef enum logic [1:0] {
    GRAD_IDLE,
    GRAD_PROLOGUE,
    GRAD_RUN,
    GRAD_FLUSH
  } grad_state_e;

  // Frame size
  word_t word_count;
  block_row_t block_rows;
  logic [BLOCK_INDEX_WIDTH-1:0] block_count;
  assign word_count = word_t'(i_config.width[SIZE_WIDTH-1:3]);
  assign block_rows = block_row_t'(i_config.height[SIZE_WIDTH-1:4]);
  assign block_count = BLOCK_INDEX_WIDTH'(i_config.height[SIZE_WIDTH-1:4]) *
      BLOCK_INDEX_WIDTH'(i_config.width[SIZE_WIDTH-1:4]);

  grad_state_e state_r;
  grad_state_e state_nxt;
  logic busy_r;
  logic busy_nxt;
  logic advance;

  // Issue position
  block_row_t block_row_r;
  block_row_t block_row_nxt;
  word_t word_r;
  word_t word_nxt;
  logic [STEP_WIDTH-1:0] step_r;
  logic [STEP_WIDTH-1:0] step_nxt;
  logic [PROLOGUE_WIDTH-1:0] prologue_r;
  logic [PROLOGUE_WIDTH-1:0] prologue_nxt;
  logic last_word;
  logic has_next;
  block_row_t next_block_row;
  word_t next_word;
  logic issue;
  logic word_end;

  // Tile requests
  logic tile_valid_r;
  logic tile_valid_nxt;
  tile_request_t tile_request_r;
  tile_request_t tile_request_nxt;
  logic tile_lower_r;
  logic tile_lower_nxt;
  logic [TILE_LATENCY-1:0] tile_lower_pending_r;

  // Column words
  logic [WINDOW_ROWS-1:0][PIXELS_PER_WORD-1:0][PIXEL_WIDTH-1:0] current_r;
  logic [WINDOW_ROWS-1:0][PIXELS_PER_WORD-1:0][PIXEL_WIDTH-1:0] next_r;
  logic [WINDOW_ROWS-1:0][PIXEL_WIDTH-1:0] left_r;
  logic [WINDOW_ROWS-1:0][WINDOW_COLS-1:0][PIXEL_WIDTH-1:0] window;
  logic load_current;

  // Pipeline
  logic [NEIGHBOUR_ROWS-1:0][2:0][PIXEL_WIDTH-1:0] neighbour_r;
  logic [4:1] stage_valid_r;
  logic [4:1] stage_first_r;
  logic [4:1] stage_last_r;
  gradient_t gx_r[LANES];
  gradient_t gy_r[LANES];
  pixel_t pixel_r[LANES];
  logic [SQUARE_WIDTH-1:0] gxx_r[LANES];
  logic [SQUARE_WIDTH-1:0] gyy_r[LANES];
  logic signed [CROSS_WIDTH-1:0] gxy_r[LANES];
  pixel_t pixel_copy_r[LANES];
  logic [PIXEL_SQUARE_WIDTH-1:0] pixel_square_r[LANES];
  lane_square_t lane_gxx_r;
  lane_square_t lane_gyy_r;
  lane_cross_t lane_gxy_r;
  lane_pixel_t lane_pixel_r;
  lane_pixel_square_t lane_square_r;
  block_sums_t total_r;
  block_sums_t total;

  // Output
  logic sums_valid_r;
  block_sums_t sums_r;
  logic [BLOCK_INDEX_WIDTH-1:0] sent_r;
  logic sums_transfer;
  logic sums_load;

  assign last_word = (word_r == word_count - 1'b1);
  assign has_next = !(last_word && block_row_r == block_rows - 1'b1);
  assign next_block_row = last_word ? block_row_r + 1'b1 : block_row_r;
  assign next_word = last_word ? '0 : word_r + 1'b1;
  assign sums_transfer = sums_valid_r && i_sums_ready;

  // Stall only when a finished block meets a full output register
  assign advance = !(stage_valid_r[4] && stage_last_r[4] && sums_valid_r);
  assign issue = (state_r == GRAD_RUN) && advance;
  assign word_end = issue && (step_r == STEP_WIDTH'(STEPS_PER_WORD - 1));
  assign load_current = word_end ||
      (state_r == GRAD_PROLOGUE && prologue_r == PROLOGUE_WIDTH'(PROLOGUE_CYCLES - 1));
  assign sums_load = advance && stage_valid_r[4] && stage_last_r[4];

  // Sequence the column words
  always_comb begin
    state_nxt        = state_r;
    block_row_nxt    = block_row_r;
    word_nxt         = word_r;
    step_nxt         = step_r;
    prologue_nxt     = prologue_r;
    tile_valid_nxt   = 1'b0;
    tile_request_nxt = tile_request_r;
    tile_lower_nxt   = 1'b0;
    case (state_r)
      GRAD_PROLOGUE: begin
        // Read the first word, then start
        prologue_nxt = prologue_r + 1'b1;
        if (prologue_r == '0) begin
          tile_valid_nxt             = 1'b1;
          tile_request_nxt.first_row = -TILE_ROW_WIDTH'(1);
          tile_request_nxt.col_word  = '0;
        end else if (prologue_r == PROLOGUE_WIDTH'(1)) begin
          tile_valid_nxt             = 1'b1;
          tile_lower_nxt             = 1'b1;
          tile_request_nxt.first_row = TILE_ROW_WIDTH'(1);
          tile_request_nxt.col_word  = '0;
        end else if (prologue_r == PROLOGUE_WIDTH'(PROLOGUE_CYCLES - 1)) begin
          step_nxt  = '0;
          state_nxt = GRAD_RUN;
        end
      end
      GRAD_RUN: begin
        if (issue) begin
          // Read the next word while this one is processed
          if (has_next && step_r == '0) begin
            tile_valid_nxt             = 1'b1;
            tile_request_nxt.first_row = {next_block_row, 4'd0} - 1'b1;
            tile_request_nxt.col_word  = COL_WORD_WIDTH'(next_word);
          end else if (has_next && step_r == STEP_WIDTH'(1)) begin
            tile_valid_nxt             = 1'b1;
            tile_lower_nxt             = 1'b1;
            tile_request_nxt.first_row = {next_block_row, 4'd0} + 1'b1;
            tile_request_nxt.col_word  = COL_WORD_WIDTH'(next_word);
          end
          step_nxt = step_r + 1'b1;
          if (word_end) begin
            block_row_nxt = next_block_row;
            word_nxt = next_word;
            if (!has_next) begin
              state_nxt = GRAD_FLUSH;
            end
          end
        end
      end
      default: begin
      end
    endcase
  end

  // Finish when the last block is taken
  always_comb begin
    busy_nxt = busy_r;
    if (sums_transfer && sent_r == block_count - 1'b1) begin
      busy_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      state_r      <= GRAD_IDLE;
      busy_r       <= 1'b0;
      tile_valid_r <= 1'b0;
    end else if (i_start) begin
      state_r      <= GRAD_PROLOGUE;
      busy_r       <= 1'b1;
      tile_valid_r <= 1'b0;
    end else begin
      state_r      <= busy_nxt ? state_nxt : GRAD_IDLE;
      busy_r       <= busy_nxt;
      tile_valid_r <= tile_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      block_row_r <= '0;
      word_r      <= '0;
      step_r      <= '0;
      prologue_r  <= '0;
    end else begin
      block_row_r <= block_row_nxt;
      word_r      <= word_nxt;
      step_r      <= step_nxt;
      prologue_r  <= prologue_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    tile_request_r       <= tile_request_nxt;
    tile_lower_r         <= tile_lower_nxt;
    tile_lower_pending_r <= TILE_LATENCY'({tile_lower_pending_r, tile_lower_r});
  end

  // Capture tile responses, upper tile rows -1 to 14, lower tile rows 15 and 16
  always_ff @(posedge i_clk) begin
    if (i_tile_valid) begin
      if (tile_lower_pending_r[TILE_LATENCY-1]) begin
        for (int col = 0; col < PIXELS_PER_WORD; col++) begin
          next_r[BLOCK_SIZE][col]   <= i_tile_data[BLOCK_SIZE-2][PIXEL_WIDTH*col+:PIXEL_WIDTH];
          next_r[BLOCK_SIZE+1][col] <= i_tile_data[BLOCK_SIZE-1][PIXEL_WIDTH*col+:PIXEL_WIDTH];
        end
      end else begin
        for (int row = 0; row < BLOCK_SIZE; row++) begin
          for (int col = 0; col < PIXELS_PER_WORD; col++) begin
            next_r[row][col] <= i_tile_data[row][PIXEL_WIDTH*col+:PIXEL_WIDTH];
          end
        end
      end
    end
  end

  // Move the next word in and keep the last column of the current one
  always_ff @(posedge i_clk) begin
    if (load_current) begin
      current_r <= next_r;
      for (int row = 0; row < WINDOW_ROWS; row++) begin
        left_r[row] <= current_r[row][PIXELS_PER_WORD-1];
      end
    end
  end

  // Extend the word by one column on each side, replicated at the frame edges
  always_comb begin
    for (int row = 0; row < WINDOW_ROWS; row++) begin
      window[row][0] = (word_r == '0) ? current_r[row][0] : left_r[row];
      for (int col = 0; col < PIXELS_PER_WORD; col++) begin
        window[row][col+1] = current_r[row][col];
      end
      window[row][WINDOW_COLS-1] = last_word ? current_r[row][PIXELS_PER_WORD-1] : next_r[row][0];
    end
  end

  // Select six rows by three columns around four pixels of one column
  logic [STEP_WIDTH-3:0] select_col;
  logic [1:0] select_group;
  assign select_col   = step_r[STEP_WIDTH-1:2];
  assign select_group = step_r[1:0];

  always_ff @(posedge i_clk) begin
    if (advance) begin
      for (int row = 0; row < NEIGHBOUR_ROWS; row++) begin
        for (int col = 0; col < 3; col++) begin
          neighbour_r[row][col] <= window[LANES*int'(select_group)+row][int'(select_col)+col];
        end
      end
    end
  end

  // Sobel gradients
  always_ff @(posedge i_clk) begin
    if (advance) begin
      for (int lane = 0; lane < LANES; lane++) begin
        gx_r[lane] <= gradient_t'({3'b000, neighbour_r[lane][2]}) +
            gradient_t'({2'b00, neighbour_r[lane+1][2], 1'b0}) +
            gradient_t'({3'b000, neighbour_r[lane+2][2]}) -
            gradient_t'({3'b000, neighbour_r[lane][0]}) -
            gradient_t'({2'b00, neighbour_r[lane+1][0], 1'b0}) -
            gradient_t'({3'b000, neighbour_r[lane+2][0]});
        gy_r[lane] <= gradient_t'({3'b000, neighbour_r[lane+2][0]}) +
            gradient_t'({2'b00, neighbour_r[lane+2][1], 1'b0}) +
            gradient_t'({3'b000, neighbour_r[lane+2][2]}) -
            gradient_t'({3'b000, neighbour_r[lane][0]}) -
            gradient_t'({2'b00, neighbour_r[lane][1], 1'b0}) -
            gradient_t'({3'b000, neighbour_r[lane][2]});
        pixel_r[lane] <= neighbour_r[lane+1][1];
      end
    end
  end

  // Products of each lane
  always_ff @(posedge i_clk) begin
    if (advance) begin
      for (int lane = 0; lane < LANES; lane++) begin
        gxx_r[lane] <= SQUARE_WIDTH'(gx_r[lane] * gx_r[lane]);
        gyy_r[lane] <= SQUARE_WIDTH'(gy_r[lane] * gy_r[lane]);
        gxy_r[lane] <= CROSS_WIDTH'(gx_r[lane] * gy_r[lane]);
        pixel_square_r[lane] <= pixel_r[lane] * pixel_r[lane];
        pixel_copy_r[lane] <= pixel_r[lane];
      end
    end
  end

  // Sum the four lanes
  always_ff @(posedge i_clk) begin
    if (advance) begin
      lane_gxx_r <= lane_square_t'(gxx_r[0]) + lane_square_t'(gxx_r[1]) +
          lane_square_t'(gxx_r[2]) + lane_square_t'(gxx_r[3]);
      lane_gyy_r <= lane_square_t'(gyy_r[0]) + lane_square_t'(gyy_r[1]) +
          lane_square_t'(gyy_r[2]) + lane_square_t'(gyy_r[3]);
      lane_gxy_r <= lane_cross_t'(gxy_r[0]) + lane_cross_t'(gxy_r[1]) + lane_cross_t'(gxy_r[2]) +
          lane_cross_t'(gxy_r[3]);
      lane_pixel_r <= lane_pixel_t'(pixel_copy_r[0]) + lane_pixel_t'(pixel_copy_r[1]) +
          lane_pixel_t'(pixel_copy_r[2]) + lane_pixel_t'(pixel_copy_r[3]);
      lane_square_r <= lane_pixel_square_t'(pixel_square_r[0]) +
          lane_pixel_square_t'(pixel_square_r[1]) + lane_pixel_square_t'(pixel_square_r[2]) +
          lane_pixel_square_t'(pixel_square_r[3]);
    end
  end

  // Accumulate the block
  always_comb begin
    total = stage_first_r[4] ? '0 : total_r;
    total.gxx = total.gxx + GRAD_SUM_WIDTH'(lane_gxx_r);
    total.gyy = total.gyy + GRAD_SUM_WIDTH'(lane_gyy_r);
    total.gxy = total.gxy + GRAD_SUM_WIDTH'(lane_gxy_r);
    total.pixel_sum = total.pixel_sum + PIXEL_SUM_WIDTH'(lane_pixel_r);
    total.square_sum = total.square_sum + SQUARE_SUM_WIDTH'(lane_square_r);
  end

  always_ff @(posedge i_clk) begin
    if (advance && stage_valid_r[4]) begin
      total_r <= total;
    end
    if (sums_load) begin
      sums_r <= total;
    end
  end

  // Track pixel groups through the pipeline
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || i_start) begin
      stage_valid_r <= '0;
    end else if (advance) begin
      stage_valid_r <= {stage_valid_r[3:1], issue};
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      stage_first_r <= {stage_first_r[3:1], step_r == '0 && !word_r[0]};
      stage_last_r  <= {stage_last_r[3:1], step_r == STEP_WIDTH'(STEPS_PER_WORD - 1) && word_r[0]};
    end
  end

  // Hand each block to orient and segm
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort || i_start) begin
      sums_valid_r <= 1'b0;
      sent_r       <= '0;
    end else begin
      if (sums_transfer) begin
        sent_r <= sent_r + 1'b1;
      end
      if (sums_load) begin
        sums_valid_r <= 1'b1;
      end else if (sums_transfer) begin
        sums_valid_r <= 1'b0;
      end
    end
  end

  assign o_busy = busy_r;

  // Configuration fields used by other units
  logic unused_inputs;
  assign unused_inputs = ^{i_config.width[2:0], i_config.height[3:0], i_config.variance_threshold,
                           i_config.coherence_threshold, i_config.target_deviation,
                           i_config.default_frequency, i_config.output_shift,
                           i_config.output_offset, i_config.fill_value, i_config.frame_base,
                           i_config.image_base, i_config.map_base};
  assign o_tile_valid = tile_valid_r;
  assign o_tile_request = tile_request_r;
  assign o_sums_valid = sums_valid_r;
  assign o_sums = sums_r;

`ifndef SYNTHESIS
  // Hold the sums until taken
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   o_sums_valid && !i_sums_ready |=> o_sums_valid && $stable(
      o_sums
  ))
  else $error("ngb_grad: sums dropped or changed before ready");

  // Never load a block over one not yet taken
  assert property (@(posedge i_clk) disable iff (!i_rst_n) sums_load |-> !sums_valid_r)
  else $error("ngb_grad: block sums overwritten");

  // Request and hand over only while busy
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tile_valid |-> busy_r)
  else $error("ngb_grad: tile request while idle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_sums_valid |-> busy_r)
  else $error("ngb_grad: sums valid while idle");

  // One transfer per block
  assert property (@(posedge i_clk) disable iff (!i_rst_n) busy_r |-> sent_r <= block_count)
  else $error("ngb_grad: more blocks than the frame holds");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   busy_r && !busy_nxt && !i_abort |-> state_r == GRAD_FLUSH &&
                   stage_valid_r == '0)
  else $error("ngb_grad: finished with pixels in flight");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   busy_r && !busy_nxt && !i_abort |-> sent_r + 1'b1 == block_count)
  else $error("ngb_grad: finished after %0d of %0d blocks", sent_r + 1'b1, block_count);

  // Expect each tile TILE_LATENCY cycles after its request
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   o_tile_valid |-> ##TILE_LATENCY i_tile_valid)
  else $error("ngb_grad: tile response missing");
`endif

endmodule
