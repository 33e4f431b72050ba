// Pass 3 Gabor filter
module ngb_gabor
  import ngb_pkg::*;
(
    input  logic                                                        i_clk,
    input  logic                                                        i_rst_n,
    input  logic                                                        i_start,
    input  logic                                                        i_abort,
    // Pass 3 uses only the size and output fields
    // verilator lint_off UNUSEDSIGNAL
    input  job_config_t                                                 i_config,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                                        o_busy,
    // Tile port
    output logic                                                        o_tile_valid,
    output tile_request_t                                               o_tile_request,
    input  logic                                                        i_tile_valid,
    input  logic          [        FBUF_BANKS-1:0][FBUF_DATA_WIDTH-1:0] i_tile_data,
    // Block map reads
    output logic                                                        o_bmap_valid,
    output bmap_request_t                                               o_bmap_request,
    input  logic                                                        i_bmap_grant,
    input  logic                                                        i_bmap_read_valid,
    input  logic          [      RECORD_WIDTH-1:0]                      i_bmap_read_data,
    // Kernel selection
    output logic                                                        o_next_valid,
    output logic          [KERNEL_INDEX_WIDTH-1:0]                      o_next_kernel,
    output logic          [   TRANSFORM_WIDTH-1:0]                      o_next_transform,
    input  logic                                                        i_next_ready,
    input  logic                                                        i_next_loaded,
    output logic                                                        o_advance,
    input  logic signed   [        COEF_COUNT-1:0][     COEF_WIDTH-1:0] i_coefficients,
    // Output bytes to the write master
    output logic                                                        o_pixel_valid,
    output logic          [       PIXEL_WIDTH-1:0]                      o_pixel,
    input  logic                                                        i_credit_return,
    // Inner clock enables, for the counters
    output logic                                                        o_tree_enable,
    output logic                                                        o_norm_enable
);

  import ngb_gabor_pkg::*;

  // Record lookups
  logic                                                                    strip_ready;
  logic         [    STRIP_WIDTH-1:0]                                      issue_strip;
  logic         [BLOCK_COL_WIDTH-1:0]                                      scale_block;
  block_scale_t                                                            scale_a;
  block_scale_t                                                            scale_b;
  logic         [        LOOKUPS-1:0][BLOCK_COL_WIDTH-1:0]                 lookup_block;
  logic         [        LOOKUPS-1:0]                                      lookup_foreground;
  logic                                                                    request_sent;

  // Pipeline
  norm_slot_t                                                              slot;
  logic                                                                    shift;
  logic                                                                    tree_valid;
  logic                                                                    tree_foreground;
  logic                                                                    tree_second;
  logic                                                                    tree_last;
  logic                                                                    pipeline_empty;
  logic signed  [     FBUF_BANKS-1:0][     NORM_WIDTH-1:0]                 column;
  logic signed  [    WINDOW_ROWS-1:0][    WINDOW_COLS-1:0][NORM_WIDTH-1:0] window;
  logic                                                                    column_enable;
  logic                                                                    window_enable;
  logic                                                                    pixel_last;

  ngb_gabor_records u_records (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_start            (i_start),
      .i_abort            (i_abort),
      .i_busy             (o_busy),
      .i_width            (i_config.width),
      .i_height           (i_config.height),
      .i_issue_strip      (issue_strip),
      .o_strip_ready      (strip_ready),
      .i_scale_block      (scale_block),
      .o_scale_a          (scale_a),
      .o_scale_b          (scale_b),
      .i_lookup_block     (lookup_block),
      .o_lookup_foreground(lookup_foreground),
      .o_bmap_valid       (o_bmap_valid),
      .o_bmap_request     (o_bmap_request),
      .i_bmap_grant       (i_bmap_grant),
      .i_bmap_read_valid  (i_bmap_read_valid),
      .i_bmap_read_data   (i_bmap_read_data),
      .o_next_valid       (o_next_valid),
      .o_next_kernel      (o_next_kernel),
      .o_next_transform   (o_next_transform),
      .i_next_ready       (i_next_ready),
      .o_request_sent     (request_sent)
  );

  ngb_gabor_issue u_issue (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_start            (i_start),
      .i_abort            (i_abort),
      .i_width            (i_config.width),
      .i_height           (i_config.height),
      .o_busy             (o_busy),
      .o_tile_valid       (o_tile_valid),
      .o_tile_request     (o_tile_request),
      .o_issue_strip      (issue_strip),
      .i_strip_ready      (strip_ready),
      .o_scale_block      (scale_block),
      .i_scale_a          (scale_a),
      .i_scale_b          (scale_b),
      .o_lookup_block     (lookup_block),
      .i_lookup_foreground(lookup_foreground),
      .i_request_sent     (request_sent),
      .i_next_loaded      (i_next_loaded),
      .i_credit_return    (i_credit_return),
      .i_pipeline_empty   (pipeline_empty),
      .o_slot             (slot),
      .o_shift            (shift),
      .o_tree_valid       (tree_valid),
      .o_tree_foreground  (tree_foreground),
      .o_tree_second      (tree_second),
      .o_tree_last        (tree_last),
      .o_advance          (o_advance)
  );

  ngb_gabor_norm u_norm (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_abort),
      .i_tile_valid(i_tile_valid),
      .i_tile_data (i_tile_data),
      .i_slot      (slot),
      .o_column    (column),
      .o_enable    (column_enable)
  );

  ngb_gabor_window u_window (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_shift (shift),
      .i_column(column),
      .o_window(window),
      .o_enable(window_enable)
  );

  ngb_gabor_tree u_tree (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_abort),
      .i_output_shift (i_config.output_shift),
      .i_output_offset(i_config.output_offset),
      .i_fill_value   (i_config.fill_value),
      .i_valid        (tree_valid),
      .i_foreground   (tree_foreground),
      .i_second       (tree_second),
      .i_last         (tree_last),
      .i_window       (window),
      .i_coefficients (i_coefficients),
      .o_pixel_valid  (o_pixel_valid),
      .o_pixel        (o_pixel),
      .o_pixel_last   (pixel_last),
      .o_enable       (o_tree_enable),
      .o_empty        (pipeline_empty)
  );

  assign o_norm_enable = column_enable || window_enable;

`ifndef SYNTHESIS
  // Count bytes of each strip
  logic [SIZE_WIDTH+1:0] strip_bytes_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      strip_bytes_r <= '0;
    end else if (o_pixel_valid) begin
      strip_bytes_r <= pixel_last ? '0 : strip_bytes_r + 1'b1;
    end
  end

  // Check 2W bytes per strip
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start || i_abort)
                   o_pixel_valid && pixel_last |->
                   (strip_bytes_r + 1'b1 == (SIZE_WIDTH + 2)'({i_config.width, 1'b0})))
  else $error("ngb_gabor: strip ended after %0d bytes", strip_bytes_r + 1'b1);

  // Check no byte after the job
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pixel_valid |-> o_busy)
  else $error("ngb_gabor: byte while not busy");

  // Check tile requests stay in range
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_tile_valid |-> (32'(o_tile_request.col_word) * PIXELS_PER_WORD <
                                     32'(i_config.width)))
  else $error("ngb_gabor: tile column word out of range");
`endif

endmodule
