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
    // Frame-buffer write port, normalized pixels
    output logic                                                        o_fbuf_write_valid,
    output logic          [         ROW_WIDTH-1:0]                      o_fbuf_write_row,
    output logic          [    COL_WORD_WIDTH-1:0]                      o_fbuf_write_col_word,
    output logic          [   FBUF_DATA_WIDTH-1:0]                      o_fbuf_write_data,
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

  // Normalization pre-pass
  logic                                                                 prenorm_busy;
  logic                                                                 prenorm_done;
  logic                                                                 prenorm_tile_valid;
  tile_request_t                                                        prenorm_tile_request;
  logic                                                                 prenorm_bmap_valid;
  bmap_request_t                                                        prenorm_bmap_request;

  // Strips
  logic                                                                 strips_start;
  logic                                                                 strips_busy;
  logic                                                                 strips_tile_valid;
  tile_request_t                                                        strips_tile_request;
  logic                                                                 records_bmap_valid;
  bmap_request_t                                                        records_bmap_request;

  // Record lookups
  logic                                                                 strip_ready;
  logic          [STRIP_WIDTH-1:0]                                      issue_strip;
  logic          [    LOOKUPS-1:0][BLOCK_COL_WIDTH-1:0]                 lookup_block;
  logic          [    LOOKUPS-1:0]                                      lookup_foreground;
  logic                                                                 request_sent;

  // Pipeline
  column_slot_t                                                         slot;
  logic                                                                 shift;
  logic                                                                 tree_valid;
  logic                                                                 tree_foreground;
  logic                                                                 tree_second;
  logic                                                                 tree_last;
  logic                                                                 pipeline_empty;
  logic signed   [ FBUF_BANKS-1:0][     NORM_WIDTH-1:0]                 column;
  logic signed   [WINDOW_ROWS-1:0][    WINDOW_COLS-1:0][NORM_WIDTH-1:0] window;
  logic                                                                 pixel_last;

  // Normalize every pixel a foreground output reads, once
  ngb_gabor_prenorm u_prenorm (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (i_start),
      .i_abort          (i_abort),
      .i_width          (i_config.width),
      .i_height         (i_config.height),
      .o_busy           (prenorm_busy),
      .o_done           (prenorm_done),
      .o_tile_valid     (prenorm_tile_valid),
      .o_tile_request   (prenorm_tile_request),
      .i_tile_valid     (i_tile_valid),
      .i_tile_data      (i_tile_data),
      .o_write_valid    (o_fbuf_write_valid),
      .o_write_row      (o_fbuf_write_row),
      .o_write_col_word (o_fbuf_write_col_word),
      .o_write_data     (o_fbuf_write_data),
      .o_bmap_valid     (prenorm_bmap_valid),
      .o_bmap_request   (prenorm_bmap_request),
      .i_bmap_grant     (i_bmap_grant),
      .i_bmap_read_valid(i_bmap_read_valid && prenorm_busy),
      .i_bmap_read_data (i_bmap_read_data),
      .o_enable         (o_norm_enable)
  );

  // Share the tile port and the block map, the pre-pass first
  assign o_tile_valid   = prenorm_tile_valid || strips_tile_valid;
  assign o_tile_request = prenorm_busy ? prenorm_tile_request : strips_tile_request;
  assign o_bmap_valid   = prenorm_bmap_valid || records_bmap_valid;
  assign o_bmap_request = prenorm_busy ? prenorm_bmap_request : records_bmap_request;
  assign o_busy         = prenorm_busy || prenorm_done || strips_busy;

  // Start the strips when the pre-pass is done
  assign strips_start   = prenorm_done && !i_abort;

  ngb_gabor_records u_records (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_start            (strips_start),
      .i_abort            (i_abort),
      .i_busy             (strips_busy),
      .i_width            (i_config.width),
      .i_height           (i_config.height),
      .i_issue_strip      (issue_strip),
      .o_strip_ready      (strip_ready),
      .i_lookup_block     (lookup_block),
      .o_lookup_foreground(lookup_foreground),
      .o_bmap_valid       (records_bmap_valid),
      .o_bmap_request     (records_bmap_request),
      .i_bmap_grant       (i_bmap_grant && !prenorm_busy),
      .i_bmap_read_valid  (i_bmap_read_valid && !prenorm_busy),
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
      .i_start            (strips_start),
      .i_abort            (i_abort),
      .i_width            (i_config.width),
      .i_height           (i_config.height),
      .o_busy             (strips_busy),
      .o_tile_valid       (strips_tile_valid),
      .o_tile_request     (strips_tile_request),
      .o_issue_strip      (issue_strip),
      .i_strip_ready      (strip_ready),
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

  ngb_gabor_column u_column (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_abort),
      .i_tile_valid(i_tile_valid && !prenorm_busy),
      .i_tile_data (i_tile_data),
      .i_slot      (slot),
      .o_column    (column)
  );

  ngb_gabor_window u_window (
      .i_clk   (i_clk),
      .i_rst_n (i_rst_n),
      .i_shift (shift),
      .i_column(column),
      .o_window(window)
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

  // Check the pre-pass and the strips never overlap
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   prenorm_busy |-> !strips_busy && !records_bmap_valid && !strips_tile_valid)
  else $error("ngb_gabor: strips active during the pre-pass");

  // Check frame-buffer writes only during the pre-pass
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fbuf_write_valid |-> prenorm_busy)
  else $error("ngb_gabor: frame-buffer write outside the pre-pass");

  // Check tile requests stay in range
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_tile_valid |-> (32'(o_tile_request.col_word) * PIXELS_PER_WORD <
                                     32'(i_config.width)))
  else $error("ngb_gabor: tile column word out of range");
`endif

endmodule
