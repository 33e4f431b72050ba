// Segmentation and gain
module ngb_segm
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
    // Coherence in, raster order
    input  logic                                i_coherence_valid,
    input  logic          [COHERENCE_WIDTH-1:0] i_coherence,
    output logic                                o_coherence_ready,
    // Block-map writes
    output logic                                o_bmap_valid,
    output bmap_request_t                       o_bmap_request,
    input  logic                                i_bmap_grant
);

  localparam int MULTIPLY_WIDTH = 34;
  localparam int MULTIPLIER_WIDTH = 16;
  localparam int MULTIPLY_COUNT_WIDTH = 4;
  localparam int VARIANCE_WIDTH = 16;
  localparam int SCALED_WIDTH = 10;
  localparam int ESTIMATE_WIDTH = 12;
  localparam int SQUARE_WIDTH = 24;
  localparam int CORRECTION_WIDTH = 18;
  localparam int REFINED_WIDTH = 13;
  localparam int SHIFT_WIDTH = 4;
  localparam int MORPH_STEPS = 4;
  localparam int MORPH_STEP_WIDTH = 2;
  localparam logic [CORRECTION_WIDTH-1:0] NEWTON_THREE = 18'd196608;
  localparam logic [7:0] GAIN_MAX = 8'd255;

  localparam int BLOCK_ROW_WIDTH = BLOCK_Y_WIDTH + 1;
  localparam int BLOCK_COL_WIDTH = BLOCK_X_WIDTH + 1;

  typedef logic [BLOCK_ROW_WIDTH-1:0] block_row_t;
  typedef logic [BLOCK_COL_WIDTH-1:0] block_col_t;
  typedef logic [MAX_BLOCKS_Y-1:0][MAX_BLOCKS_X-1:0] block_mask_t;

  typedef enum logic [3:0] {
    SEGM_IDLE,
    SEGM_ACCEPT,
    SEGM_SQUARE,
    SEGM_VARIANCE,
    SEGM_ESTIMATE,
    SEGM_SCALE,
    SEGM_NEWTON,
    SEGM_GAIN,
    SEGM_ROUND,
    SEGM_WRITE,
    SEGM_COHERENCE,
    SEGM_MORPH,
    SEGM_FINAL
  } segm_state_e;

  // Reciprocal square root seeds, round(65536 / sqrt(16 i + 8)) for i = 16 to 63
  function automatic logic [ESTIMATE_WIDTH-1:0] seed(input logic [5:0] index);
    case (index)
      6'd0: seed = 12'd4033;
      6'd1: seed = 12'd3917;
      6'd2: seed = 12'd3809;
      6'd3: seed = 12'd3710;
      6'd4: seed = 12'd3619;
      6'd5: seed = 12'd3533;
      6'd6: seed = 12'd3454;
      6'd7: seed = 12'd3380;
      6'd8: seed = 12'd3310;
      6'd9: seed = 12'd3245;
      6'd10: seed = 12'd3183;
      6'd11: seed = 12'd3124;
      6'd12: seed = 12'd3069;
      6'd13: seed = 12'd3017;
      6'd14: seed = 12'd2967;
      6'd15: seed = 12'd2919;
      6'd16: seed = 12'd2874;
      6'd17: seed = 12'd2831;
      6'd18: seed = 12'd2789;
      6'd19: seed = 12'd2750;
      6'd20: seed = 12'd2712;
      6'd21: seed = 12'd2675;
      6'd22: seed = 12'd2641;
      6'd23: seed = 12'd2607;
      6'd24: seed = 12'd2574;
      6'd25: seed = 12'd2543;
      6'd26: seed = 12'd2513;
      6'd27: seed = 12'd2484;
      6'd28: seed = 12'd2456;
      6'd29: seed = 12'd2429;
      6'd30: seed = 12'd2403;
      6'd31: seed = 12'd2377;
      6'd32: seed = 12'd2353;
      6'd33: seed = 12'd2329;
      6'd34: seed = 12'd2306;
      6'd35: seed = 12'd2283;
      6'd36: seed = 12'd2261;
      6'd37: seed = 12'd2240;
      6'd38: seed = 12'd2219;
      6'd39: seed = 12'd2199;
      6'd40: seed = 12'd2180;
      6'd41: seed = 12'd2161;
      6'd42: seed = 12'd2142;
      6'd43: seed = 12'd2124;
      6'd44: seed = 12'd2106;
      6'd45: seed = 12'd2089;
      6'd46: seed = 12'd2072;
      default: seed = 12'd2056;
    endcase
  endfunction

  // Frame size in blocks
  block_row_t block_rows;
  block_col_t block_cols;
  assign block_rows = block_row_t'(i_config.height[SIZE_WIDTH-1:4]);
  assign block_cols = block_col_t'(i_config.width[SIZE_WIDTH-1:4]);

  segm_state_e state_r;
  segm_state_e state_nxt;
  logic busy_r;
  logic busy_nxt;

  // Block position
  block_row_t row_r;
  block_row_t row_nxt;
  block_col_t col_r;
  block_col_t col_nxt;
  logic [BLOCK_INDEX_WIDTH-1:0] index_r;
  logic [BLOCK_INDEX_WIDTH-1:0] index_nxt;
  logic last_block;

  // Block values
  logic [PIXEL_SUM_WIDTH-1:0] pixel_sum_r;
  logic [PIXEL_SUM_WIDTH-1:0] pixel_sum_nxt;
  logic [SQUARE_SUM_WIDTH-1:0] square_sum_r;
  logic [SQUARE_SUM_WIDTH-1:0] square_sum_nxt;
  logic [7:0] mean_r;
  logic [7:0] mean_nxt;
  logic [VARIANCE_WIDTH-1:0] variance_r;
  logic [VARIANCE_WIDTH-1:0] variance_nxt;
  logic [SCALED_WIDTH-1:0] scaled_r;
  logic [SCALED_WIDTH-1:0] scaled_nxt;
  logic [SHIFT_WIDTH-1:0] round_shift_r;
  logic [SHIFT_WIDTH-1:0] round_shift_nxt;
  logic [ESTIMATE_WIDTH-1:0] estimate_r;
  logic [ESTIMATE_WIDTH-1:0] estimate_nxt;
  logic [7:0] gain_r;
  logic [7:0] gain_nxt;
  logic [COHERENCE_WIDTH-1:0] coherence_r;
  logic [COHERENCE_WIDTH-1:0] coherence_nxt;
  logic coherence_wanted_r;
  logic coherence_wanted_nxt;
  logic [VARIANCE_WIDTH-1:0] variance;
  logic [SCALED_WIDTH-1:0] scaled;
  logic [SHIFT_WIDTH-1:0] round_shift;
  logic [MULTIPLY_WIDTH-1:0] rounded;
  logic [CORRECTION_WIDTH-1:0] correction;

  // Serial multiplier, two multiplier bits per cycle
  logic [MULTIPLY_WIDTH-1:0] multiplicand_r;
  logic [MULTIPLY_WIDTH-1:0] multiplicand_nxt;
  logic [MULTIPLIER_WIDTH-1:0] multiplier_r;
  logic [MULTIPLIER_WIDTH-1:0] multiplier_nxt;
  logic [MULTIPLY_WIDTH-1:0] product_r;
  logic [MULTIPLY_WIDTH-1:0] product_nxt;
  logic [MULTIPLY_COUNT_WIDTH-1:0] multiply_count_r;
  logic [MULTIPLY_COUNT_WIDTH-1:0] multiply_count_nxt;
  logic multiply_done;
  logic [MULTIPLY_WIDTH-1:0] partial_low;
  logic [MULTIPLY_WIDTH-1:0] partial_high;

  // Block mask
  block_mask_t mask_r;
  block_mask_t mask_nxt;
  block_mask_t morph_mask;
  logic [MORPH_STEP_WIDTH-1:0] morph_step_r;
  logic [MORPH_STEP_WIDTH-1:0] morph_step_nxt;
  logic morph_erode;
  bmap_request_t request_r;
  bmap_request_t request_nxt;
  logic sums_accept;
  logic coherence_accept;

  assign last_block = (row_r == block_rows - 1'b1) && (col_r == block_cols - 1'b1);
  assign sums_accept = (state_r == SEGM_ACCEPT) && i_sums_valid;
  assign coherence_accept = coherence_wanted_r && i_coherence_valid;
  assign multiply_done = (multiply_count_r == '0);
  assign partial_low = multiplier_r[0] ? multiplicand_r : '0;
  assign partial_high = multiplier_r[1] ? multiplicand_r << 1 : '0;

  // Variance of the block
  logic [31:0] variance_numerator;
  assign variance_numerator = {square_sum_r, 8'd0} - product_r[31:0];
  assign variance = variance_numerator[31:16];

  // Scale the variance into 256 to 1023, shift 11 + e
  always_comb begin
    if (variance_r < 16'd4) begin
      scaled = SCALED_WIDTH'(variance_r << 8);
      round_shift = 4'd7;
    end else if (variance_r < 16'd16) begin
      scaled = SCALED_WIDTH'(variance_r << 6);
      round_shift = 4'd8;
    end else if (variance_r < 16'd64) begin
      scaled = SCALED_WIDTH'(variance_r << 4);
      round_shift = 4'd9;
    end else if (variance_r < 16'd256) begin
      scaled = SCALED_WIDTH'(variance_r << 2);
      round_shift = 4'd10;
    end else if (variance_r < 16'd1024) begin
      scaled = SCALED_WIDTH'(variance_r);
      round_shift = 4'd11;
    end else if (variance_r < 16'd4096) begin
      scaled = SCALED_WIDTH'(variance_r >> 2);
      round_shift = 4'd12;
    end else begin
      scaled = SCALED_WIDTH'(variance_r >> 4);
      round_shift = 4'd13;
    end
  end

  assign correction = NEWTON_THREE - CORRECTION_WIDTH'(product_r >> 16);
  assign rounded = (product_r + (MULTIPLY_WIDTH'(1) << (round_shift_r - 1'b1))) >> round_shift_r;

  // Block sequence
  always_comb begin
    state_nxt            = state_r;
    row_nxt              = row_r;
    col_nxt              = col_r;
    index_nxt            = index_r;
    pixel_sum_nxt        = pixel_sum_r;
    square_sum_nxt       = square_sum_r;
    mean_nxt             = mean_r;
    variance_nxt         = variance_r;
    scaled_nxt           = scaled_r;
    round_shift_nxt      = round_shift_r;
    estimate_nxt         = estimate_r;
    gain_nxt             = gain_r;
    coherence_nxt        = coherence_r;
    coherence_wanted_nxt = coherence_wanted_r;
    multiplicand_nxt     = multiplicand_r << 2;
    multiplier_nxt       = multiplier_r >> 2;
    product_nxt          = product_r + partial_low + partial_high;
    multiply_count_nxt   = multiply_done ? '0 : multiply_count_r - 1'b1;
    mask_nxt             = mask_r;
    morph_step_nxt       = morph_step_r;
    request_nxt          = request_r;

    if (coherence_accept) begin
      coherence_nxt        = i_coherence;
      coherence_wanted_nxt = 1'b0;
    end

    case (state_r)
      SEGM_ACCEPT: begin
        if (sums_accept) begin
          pixel_sum_nxt        = i_sums.pixel_sum;
          square_sum_nxt       = i_sums.square_sum;
          mean_nxt             = 8'((17'(i_sums.pixel_sum) + 17'd128) >> 8);
          coherence_wanted_nxt = 1'b1;
          multiplicand_nxt     = MULTIPLY_WIDTH'(i_sums.pixel_sum);
          multiplier_nxt       = i_sums.pixel_sum;
          product_nxt          = '0;
          multiply_count_nxt   = MULTIPLY_COUNT_WIDTH'(PIXEL_SUM_WIDTH / 2);
          state_nxt            = SEGM_SQUARE;
        end
      end
      SEGM_SQUARE: begin
        if (multiply_done) begin
          variance_nxt = variance;
          state_nxt = SEGM_VARIANCE;
        end
      end
      SEGM_VARIANCE: begin
        scaled_nxt = scaled;
        round_shift_nxt = round_shift;
        estimate_nxt = seed(scaled[SCALED_WIDTH-1:4] - 6'd16);
        multiplicand_nxt = MULTIPLY_WIDTH'(seed(scaled[SCALED_WIDTH-1:4] - 6'd16));
        multiplier_nxt = MULTIPLIER_WIDTH'(seed(scaled[SCALED_WIDTH-1:4] - 6'd16));
        product_nxt = '0;
        multiply_count_nxt = MULTIPLY_COUNT_WIDTH'(ESTIMATE_WIDTH / 2);
        if (variance_r == '0) begin
          gain_nxt  = GAIN_MAX;
          state_nxt = SEGM_ROUND;
        end else begin
          state_nxt = SEGM_ESTIMATE;
        end
      end
      SEGM_ESTIMATE: begin
        // Square of the seed, then times the scaled variance
        if (multiply_done) begin
          multiplicand_nxt = MULTIPLY_WIDTH'(product_r[SQUARE_WIDTH-1:0]);
          multiplier_nxt = MULTIPLIER_WIDTH'(scaled_r);
          product_nxt = '0;
          multiply_count_nxt = MULTIPLY_COUNT_WIDTH'(SCALED_WIDTH / 2);
          state_nxt = SEGM_SCALE;
        end
      end
      SEGM_SCALE: begin
        // Newton step on the reciprocal square root
        if (multiply_done) begin
          multiplicand_nxt = MULTIPLY_WIDTH'(correction);
          multiplier_nxt = MULTIPLIER_WIDTH'(estimate_r);
          product_nxt = '0;
          multiply_count_nxt = MULTIPLY_COUNT_WIDTH'(ESTIMATE_WIDTH / 2);
          state_nxt = SEGM_NEWTON;
        end
      end
      SEGM_NEWTON: begin
        if (multiply_done) begin
          multiplicand_nxt = MULTIPLY_WIDTH'(product_r[REFINED_WIDTH+16:17]);
          multiplier_nxt = MULTIPLIER_WIDTH'(i_config.target_deviation);
          product_nxt = '0;
          multiply_count_nxt = MULTIPLY_COUNT_WIDTH'(4);
          state_nxt = SEGM_GAIN;
        end
      end
      SEGM_GAIN: begin
        if (multiply_done) begin
          gain_nxt  = (rounded > MULTIPLY_WIDTH'(GAIN_MAX)) ? GAIN_MAX : rounded[7:0];
          state_nxt = SEGM_ROUND;
        end
      end
      SEGM_ROUND: begin
        request_nxt.write = 1'b1;
        request_nxt.address = index_r;
        request_nxt.write_data = {gain_r, mean_r, 16'd0};
        request_nxt.write_mask = MASK_GAIN | MASK_MEAN;
        state_nxt = SEGM_WRITE;
      end
      SEGM_WRITE: begin
        if (i_bmap_grant) begin
          state_nxt = SEGM_COHERENCE;
        end
      end
      SEGM_COHERENCE: begin
        // Raw mask bit once the coherence is in
        if (!coherence_wanted_r) begin
          mask_nxt[row_r][col_r[BLOCK_X_WIDTH-1:0]] =
              (variance_r >= i_config.variance_threshold) &&
              (coherence_r >= i_config.coherence_threshold);
          index_nxt = index_r + 1'b1;
          if (col_r == block_cols - 1'b1) begin
            col_nxt = '0;
            row_nxt = row_r + 1'b1;
          end else begin
            col_nxt = col_r + 1'b1;
          end
          if (last_block) begin
            morph_step_nxt = '0;
            state_nxt = SEGM_MORPH;
          end else begin
            state_nxt = SEGM_ACCEPT;
          end
        end
      end
      SEGM_MORPH: begin
        // Close then open, D E E D
        mask_nxt = morph_mask;
        morph_step_nxt = morph_step_r + 1'b1;
        if (morph_step_r == MORPH_STEP_WIDTH'(MORPH_STEPS - 1)) begin
          row_nxt   = '0;
          col_nxt   = '0;
          index_nxt = '0;
          state_nxt = SEGM_FINAL;
        end
      end
      SEGM_FINAL: begin
        if (i_bmap_grant) begin
          index_nxt = index_r + 1'b1;
          if (col_r == block_cols - 1'b1) begin
            col_nxt = '0;
            row_nxt = row_r + 1'b1;
          end else begin
            col_nxt = col_r + 1'b1;
          end
          if (last_block) begin
            state_nxt = SEGM_IDLE;
          end
        end
      end
      default: begin
        state_nxt = SEGM_IDLE;
      end
    endcase
  end

  assign morph_erode = (morph_step_r == 2'd1) || (morph_step_r == 2'd2);

  ngb_morph u_morph (
      .i_mask      (mask_r),
      .i_block_rows(block_rows),
      .i_block_cols(block_cols),
      .i_erode     (morph_erode),
      .o_mask      (morph_mask)
  );

  // Job control
  always_comb begin
    busy_nxt = busy_r;
    if (state_r == SEGM_FINAL && i_bmap_grant && last_block) begin
      busy_nxt = 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      busy_r             <= 1'b0;
      state_r            <= SEGM_IDLE;
      coherence_wanted_r <= 1'b0;
    end else if (i_start) begin
      busy_r             <= 1'b1;
      state_r            <= SEGM_ACCEPT;
      coherence_wanted_r <= 1'b0;
    end else begin
      busy_r             <= busy_nxt;
      state_r            <= state_nxt;
      coherence_wanted_r <= coherence_wanted_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      row_r            <= '0;
      col_r            <= '0;
      index_r          <= '0;
      morph_step_r     <= '0;
      multiply_count_r <= '0;
    end else begin
      row_r            <= row_nxt;
      col_r            <= col_nxt;
      index_r          <= index_nxt;
      morph_step_r     <= morph_step_nxt;
      multiply_count_r <= multiply_count_nxt;
    end
  end

  // Datapath registers
  always_ff @(posedge i_clk) begin
    pixel_sum_r    <= pixel_sum_nxt;
    square_sum_r   <= square_sum_nxt;
    mean_r         <= mean_nxt;
    variance_r     <= variance_nxt;
    scaled_r       <= scaled_nxt;
    round_shift_r  <= round_shift_nxt;
    estimate_r     <= estimate_nxt;
    gain_r         <= gain_nxt;
    coherence_r    <= coherence_nxt;
    multiplicand_r <= multiplicand_nxt;
    multiplier_r   <= multiplier_nxt;
    product_r      <= product_nxt;
    mask_r         <= mask_nxt;
    request_r      <= request_nxt;
  end

  // Final foreground bit of the current block
  bmap_request_t final_request;
  always_comb begin
    final_request            = '0;
    final_request.write      = 1'b1;
    final_request.address    = index_r;
    final_request.write_data = {24'd0, mask_r[row_r][col_r[BLOCK_X_WIDTH-1:0]], 7'd0};
    final_request.write_mask = MASK_FOREGROUND;
  end

  assign o_busy = busy_r;

  // Inputs used by other units and the fraction of the variance
  logic unused_inputs;
  assign unused_inputs = ^{i_config.thin, i_config.thin_threshold, i_config.thin_polarity,
                           i_config.thin_max_iterations, i_config.bin_base, i_config.skel_base,
                           i_config.blend, i_config.quad, i_config.odd_shift, i_config.odd_base,
                           i_config.width[3:0], i_config.height[3:0], i_config.default_frequency,
                           i_config.output_shift, i_config.output_offset, i_config.fill_value,
                           i_config.frame_base, i_config.image_base, i_config.map_base,
                           i_sums.gxx, i_sums.gyy, i_sums.gxy, variance_numerator[15:0]};
  assign o_sums_ready = (state_r == SEGM_ACCEPT);
  assign o_coherence_ready = coherence_wanted_r;
  assign o_bmap_valid = (state_r == SEGM_WRITE) || (state_r == SEGM_FINAL);
  assign o_bmap_request = (state_r == SEGM_FINAL) ? final_request : request_r;

`ifndef SYNTHESIS
  // Count transfers of the job
  int unsigned sums_count;
  int unsigned coherence_count;
  int unsigned value_write_count;
  int unsigned mask_write_count;
  int unsigned block_count;
  assign block_count = int'(block_rows) * int'(block_cols);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      sums_count        <= 0;
      coherence_count   <= 0;
      value_write_count <= 0;
      mask_write_count  <= 0;
    end else begin
      if (sums_accept) begin
        sums_count <= sums_count + 1;
      end
      if (coherence_accept) begin
        coherence_count <= coherence_count + 1;
      end
      if (o_bmap_valid && i_bmap_grant && state_r == SEGM_WRITE) begin
        value_write_count <= value_write_count + 1;
      end
      if (o_bmap_valid && i_bmap_grant && state_r == SEGM_FINAL) begin
        mask_write_count <= mask_write_count + 1;
      end
    end
  end

  // Hold the request until granted
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   o_bmap_valid && !i_bmap_grant |=> o_bmap_valid && $stable(
      o_bmap_request
  ))
  else $error("ngb_segm: block-map request dropped or changed before grant");

  // Request only in the own phases and fields
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_bmap_valid |-> busy_r && o_bmap_request.write &&
                   32'(o_bmap_request.address) < block_count &&
                   (state_r == SEGM_WRITE ?
                    o_bmap_request.write_mask == (MASK_GAIN | MASK_MEAN) :
                    o_bmap_request.write_mask == MASK_FOREGROUND && sums_count == block_count))
  else $error("ngb_segm: block-map request outside its phase");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_coherence_ready |-> busy_r)
  else $error("ngb_segm: coherence ready while idle");

  // Scaled variance stays inside the seed table
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   state_r == SEGM_VARIANCE && variance_r != '0 |->
                   variance_r < 16'd16384)
  else $error("ngb_segm: variance %0d beyond any frame of 8-bit pixels", variance_r);

  // One transfer of each kind per block
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   busy_r |-> sums_count <= block_count && coherence_count <= block_count &&
                   value_write_count <= block_count && mask_write_count <= block_count)
  else $error("ngb_segm: more transfers than blocks");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   busy_r && !busy_nxt && !i_abort && !i_start |->
                   sums_count == block_count && coherence_count == block_count &&
                   value_write_count == block_count && mask_write_count + 1 == block_count)
  else
    $error(
        "ngb_segm: finished with %0d sums, %0d coherences, %0d and %0d writes of %0d blocks",
        sums_count,
        coherence_count,
        value_write_count,
        mask_write_count,
        block_count
    );
`endif

endmodule
