// Frequency signature and peak analysis
module ngb_freq_peaks
  import ngb_pkg::*;
  import ngb_freq_pkg::*;
(
    input  logic                                                i_clk,
    input  logic                                                i_rst_n,
    input  logic                                                i_clear,
    // Gather responses
    input  logic                                                i_response_valid,
    input  logic          [GATHER_SAMPLES-1:0][PIXEL_WIDTH-1:0] i_pixels,
    input  gather_tag_t                                         i_tag,
    // Block results
    output logic                                                o_result_valid,
    output block_result_t                                       o_result,
    output logic                                                o_idle
);

  localparam int LANE_SUM_WIDTH = PIXEL_WIDTH + 2;
  localparam int EDGE_PRODUCT_WIDTH = 10;
  localparam int EDGE_COUNT = 7;
  localparam int EDGE_LOW = 20;
  localparam int EDGE_HIGH = 60;
  localparam int EDGE_FIRST = 25;
  localparam int EDGE_STEP = 5;

  typedef logic [SIGNATURE_WIDTH-1:0] signature_t;
  typedef logic [SMOOTH_WIDTH-1:0] smooth_t;
  typedef logic [SIGNATURE_INDEX_WIDTH-1:0] index_t;
  typedef logic [EDGE_PRODUCT_WIDTH-1:0] product_t;

  // Sum the lanes of a response
  logic [LANE_SUM_WIDTH-1:0] lane_sum;

  always_comb begin
    lane_sum = '0;
    for (int lane = 0; lane < GATHER_SAMPLES; lane++) begin
      lane_sum = lane_sum + LANE_SUM_WIDTH'(i_pixels[lane]);
    end
  end

  // Accumulate the signature, clearing it behind a finished block
  signature_t [SIGNATURE_LENGTH-1:0] signature_r;
  logic                              finished_r;
  logic       [   BLOCK_Y_WIDTH-1:0] finished_row_r;
  logic       [   BLOCK_X_WIDTH-1:0] finished_col_r;

  // Route each lane to its signature entry
  signature_t [SIGNATURE_LENGTH-1:0] addend;

  always_comb begin
    for (int entry = 0; entry < SIGNATURE_LENGTH; entry++) begin
      index_t position;
      position = index_t'(entry);
      addend[entry] = '0;
      if (i_response_valid) begin
        if (i_tag.along) begin
          if (position == i_tag.base) begin
            addend[entry] = SIGNATURE_WIDTH'(lane_sum);
          end
        end else if (position[QUAD_WIDTH-1:0] == i_tag.base[QUAD_WIDTH-1:0] &&
                     position[SIGNATURE_INDEX_WIDTH-1] == i_tag.base[SIGNATURE_INDEX_WIDTH-1]) begin
          addend[entry] = SIGNATURE_WIDTH'(i_pixels[position[SIGNATURE_INDEX_WIDTH-2:QUAD_WIDTH]]);
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int entry = 0; entry < SIGNATURE_LENGTH; entry++) begin
      if (i_clear || finished_r) begin
        signature_r[entry] <= addend[entry];
      end else begin
        signature_r[entry] <= signature_r[entry] + addend[entry];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      finished_r <= 1'b0;
    end else begin
      finished_r <= i_response_valid && i_tag.last;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_response_valid && i_tag.last) begin
      finished_row_r <= i_tag.block_row;
      finished_col_r <= i_tag.block_col;
    end
  end

  // Smooth the signature
  logic                           smooth_valid_r;
  smooth_t [SIGNATURE_LENGTH-2:1] smooth_r;
  logic    [   BLOCK_Y_WIDTH-1:0] smooth_row_r;
  logic    [   BLOCK_X_WIDTH-1:0] smooth_col_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      smooth_valid_r <= 1'b0;
    end else begin
      smooth_valid_r <= finished_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (finished_r) begin
      for (int entry = 1; entry < SIGNATURE_LENGTH - 1; entry++) begin
        smooth_r[entry] <= SMOOTH_WIDTH'(signature_r[entry-1]) +
            (SMOOTH_WIDTH'(signature_r[entry]) << 1) + SMOOTH_WIDTH'(signature_r[entry+1]);
      end
      smooth_row_r <= finished_row_r;
      smooth_col_r <= finished_col_r;
    end
  end

  // Find peaks
  logic                        peaks_valid_r;
  logic [SIGNATURE_LENGTH-1:0] peaks_r;
  logic [SIGNATURE_LENGTH-1:0] peaks;
  logic [   BLOCK_Y_WIDTH-1:0] peaks_row_r;
  logic [   BLOCK_X_WIDTH-1:0] peaks_col_r;

  always_comb begin
    peaks = '0;
    for (int entry = PEAK_FIRST; entry <= PEAK_LAST; entry++) begin
      peaks[entry] = smooth_r[entry] > smooth_r[entry-1] && smooth_r[entry] >= smooth_r[entry+1];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      peaks_valid_r <= 1'b0;
    end else begin
      peaks_valid_r <= smooth_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (smooth_valid_r) begin
      peaks_r     <= peaks;
      peaks_row_r <= smooth_row_r;
      peaks_col_r <= smooth_col_r;
    end
  end

  // Count peaks and measure the span
  logic   [PEAK_COUNT_WIDTH-1:0] count;
  index_t                        first_peak;
  index_t                        last_peak;

  always_comb begin
    count      = '0;
    first_peak = '0;
    last_peak  = '0;
    for (int entry = PEAK_LAST; entry >= PEAK_FIRST; entry--) begin
      if (peaks_r[entry]) begin
        count      = count + 1'b1;
        first_peak = index_t'(entry);
      end
    end
    for (int entry = PEAK_FIRST; entry <= PEAK_LAST; entry++) begin
      if (peaks_r[entry]) begin
        last_peak = index_t'(entry);
      end
    end
  end

  logic                        span_valid_r;
  logic [PEAK_COUNT_WIDTH-1:0] count_r;
  logic [      SPAN_WIDTH-1:0] span_r;
  logic [   BLOCK_Y_WIDTH-1:0] span_row_r;
  logic [   BLOCK_X_WIDTH-1:0] span_col_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      span_valid_r <= 1'b0;
    end else begin
      span_valid_r <= peaks_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (peaks_valid_r) begin
      count_r    <= count;
      span_r     <= last_peak - first_peak;
      span_row_r <= peaks_row_r;
      span_col_r <= peaks_col_r;
    end
  end

  // Compare 4 span with each edge times n - 1
  logic     [PEAK_COUNT_WIDTH-1:0] gaps;
  product_t                        four_span;
  logic                            ok;
  logic     [  FREQ_BIN_WIDTH-1:0] bin;

  always_comb begin
    gaps = count_r - 1'b1;
    four_span = product_t'({span_r, 2'b00});
    ok = count_r >= 2 && four_span >= product_t'(EDGE_LOW) * product_t'(gaps) &&
        four_span <= product_t'(EDGE_HIGH) * product_t'(gaps);
    bin = '0;
    for (int edge_index = 0; edge_index < EDGE_COUNT; edge_index++) begin
      if (four_span >= product_t'(EDGE_FIRST + EDGE_STEP * edge_index) * product_t'(gaps)) begin
        bin = bin + 1'b1;
      end
    end
  end

  logic          result_valid_r;
  block_result_t result_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      result_valid_r <= 1'b0;
    end else begin
      result_valid_r <= span_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (span_valid_r) begin
      result_r.block_row <= span_row_r;
      result_r.block_col <= span_col_r;
      result_r.ok        <= ok;
      result_r.bin       <= ok ? bin : '0;
    end
  end

  assign o_result_valid = result_valid_r;
  assign o_result = result_r;
  assign o_idle = !finished_r && !smooth_valid_r && !peaks_valid_r && !span_valid_r &&
      !result_valid_r;

`ifndef SYNTHESIS
  // Check blocks at least a request count apart
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   finished_r |-> !smooth_valid_r && !peaks_valid_r && !span_valid_r)
  else $error("ngb_freq_peaks: block finished while the previous one is analysed");

  // Check signature entries never overflow
  for (genvar entry = 0; entry < SIGNATURE_LENGTH; entry++) begin : g_entry_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                     finished_r |-> signature_r[entry] <= 16 * 255)
    else $error("ngb_freq_peaks: signature entry %0d above 16 pixels", entry);
  end
`endif

endmodule
