// Pass 3 Gabor filter
module ngb_gabor
  import ngb_pkg::*;
#(
    // Symmetric pairs in the multiply and add tree, fewer only for a layout trial
    parameter int TREE_PAIRS = ngb_gabor_pkg::FULL_PAIRS
) (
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
    // Coefficient-file pool, blend mode
    output logic                                                        o_assign_valid,
    output kernel_tag_t                                                 o_assign_tag,
    input  logic                                                        i_assign_ready,
    input  logic          [  POOL_INDEX_WIDTH-1:0]                      i_assign_file,
    output logic          [        POOL_FILES-1:0]                      o_release,
    input  logic          [        POOL_FILES-1:0]                      i_file_valid,
    output logic          [  POOL_INDEX_WIDTH-1:0]                      o_read_file,
    output logic                                                        o_read_odd,
    output logic                                                        o_load_wait,
    // Output bytes to the write master
    output logic                                                        o_pixel_valid,
    output logic          [       PIXEL_WIDTH-1:0]                      o_pixel,
    output logic                                                        o_pixel_foreground,
    input  logic                                                        i_credit_return,
    // Odd bytes to the write master
    output logic                                                        o_odd_valid,
    output logic          [       PIXEL_WIDTH-1:0]                      o_odd_pixel,
    input  logic                                                        i_odd_credit_return,
    // Inner clock enables, for the counters
    output logic                                                        o_tree_enable,
    output logic                                                        o_norm_enable
);

  import ngb_gabor_pkg::*;

  // Normalization pre-pass
  logic prenorm_busy;
  logic [BLOCK_ROW_COUNT_WIDTH-1:0] prenorm_rows_done;
  logic prenorm_tile_valid;
  tile_request_t prenorm_tile_request;
  logic prenorm_bmap_valid;
  bmap_request_t prenorm_bmap_request;
  logic prenorm_bmap_grant;

  // Strips
  logic strips_busy;
  logic strips_tile_valid;
  tile_request_t strips_tile_request;
  logic [TILE_LATENCY-1:0] strips_response_r;
  logic records_bmap_valid;
  bmap_request_t records_bmap_request;
  logic records_bmap_grant;

  // Block-map client choice, held while a request waits
  logic bmap_select_prenorm;
  logic bmap_waiting_r;
  logic bmap_waiting_prenorm_r;
  logic bmap_read_prenorm_r;

  // Record lookups and the normalized-row gate
  logic records_strip_ready;
  logic strip_ready;
  logic strip_normalized;
  // Only the block part of the row is used
  // verilator lint_off UNUSEDSIGNAL
  logic [ROW_WIDTH:0] strip_last_row;
  // verilator lint_on UNUSEDSIGNAL
  logic [BLOCK_ROW_COUNT_WIDTH-1:0] strip_block_row;
  logic [BLOCK_ROW_COUNT_WIDTH-1:0] blocks_high;
  logic [STRIP_WIDTH-1:0] issue_strip;
  logic [LOOKUPS-1:0][BLOCK_COL_WIDTH-1:0] lookup_block;
  logic [LOOKUPS-1:0] lookup_foreground;
  logic request_sent;

  // Pipeline
  column_slot_t slot;
  logic shift;
  logic tree_valid;
  logic tree_foreground;
  logic [SELECT_COPIES-1:0] tree_second;
  logic [SELECT_COPIES-1:0] tree_odd;
  logic tree_last;
  logic pipeline_empty;
  logic signed [FBUF_BANKS-1:0][NORM_WIDTH-1:0] column;
  logic signed [WINDOW_ROWS-1:0][WINDOW_COLS-1:0][NORM_WIDTH-1:0] window;
  logic pixel_last;
  logic tree_pixel_valid;
  logic [PIXEL_WIDTH-1:0] tree_pixel;
  logic tree_pixel_last;
  logic [TREE_STAGES:0] tree_foreground_r;
  logic tree_odd_valid;
  logic [PIXEL_WIDTH-1:0] tree_odd_pixel;
  logic tree_empty;
  // Only the accumulator of the tree's last stage is blended
  logic signed [ngb_gabor_pkg::ACC_WIDTH-1:0] tree_acc;

  // Blend mode
  logic plan_ready;
  logic [STRIP_WIDTH-1:0] plan_strip;
  logic [BLOCK_COL_WIDTH-1:0] plan_block;
  logic [BLOCK_COL_WIDTH-1:0] plan_side_block;
  logic plan_side_inside;
  block_kernel_t [BLEND_BLOCKS-1:0] plan_kernels;
  logic group_valid;
  group_plan_t group;
  logic group_take;
  blend_pass_t blend_pass;
  logic blend_pixel_valid;
  logic [PIXEL_WIDTH-1:0] blend_pixel;
  logic blend_pixel_foreground;
  logic blend_pixel_last;
  logic blend_odd_valid;
  logic [PIXEL_WIDTH-1:0] blend_odd_pixel;
  logic blend_empty;
  // The weight stage's enable is not counted
  // verilator lint_off UNUSEDSIGNAL
  logic blend_enable;
  // verilator lint_on UNUSEDSIGNAL

  // Normalize every pixel a foreground output reads, once, beside the strips
  ngb_gabor_prenorm u_prenorm (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_start          (i_start),
      .i_abort          (i_abort),
      .i_width          (i_config.width),
      .i_height         (i_config.height),
      .o_busy           (prenorm_busy),
      .o_rows_done      (prenorm_rows_done),
      .i_strips_reading (strips_tile_valid),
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
      .i_bmap_grant     (prenorm_bmap_grant),
      .i_bmap_read_valid(i_bmap_read_valid && bmap_read_prenorm_r),
      .i_bmap_read_data (i_bmap_read_data),
      .o_enable         (o_norm_enable)
  );

  // Share the tile port, the strips first
  assign o_tile_valid   = strips_tile_valid || prenorm_tile_valid;
  assign o_tile_request = strips_tile_valid ? strips_tile_request : prenorm_tile_request;
  assign o_busy         = prenorm_busy || strips_busy;

  // Route tile data to the strips only for their own reads
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || i_abort) begin
      strips_response_r <= '0;
    end else begin
      strips_response_r <= TILE_LATENCY'({strips_response_r, strips_tile_valid});
    end
  end

  // Share the block map, the pre-pass first until block row 0 is written back
  always_comb begin
    if (bmap_waiting_r) begin
      bmap_select_prenorm = bmap_waiting_prenorm_r;
    end else if (prenorm_rows_done == '0) begin
      bmap_select_prenorm = prenorm_bmap_valid;
    end else begin
      bmap_select_prenorm = !records_bmap_valid;
    end
  end

  assign o_bmap_valid = prenorm_bmap_valid || records_bmap_valid;
  assign o_bmap_request = bmap_select_prenorm ? prenorm_bmap_request : records_bmap_request;
  assign prenorm_bmap_grant = i_bmap_grant && bmap_select_prenorm;
  assign records_bmap_grant = i_bmap_grant && !bmap_select_prenorm;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || i_abort) begin
      bmap_waiting_r         <= 1'b0;
      bmap_waiting_prenorm_r <= 1'b0;
      bmap_read_prenorm_r    <= 1'b0;
    end else begin
      bmap_waiting_r         <= o_bmap_valid && !i_bmap_grant;
      bmap_waiting_prenorm_r <= bmap_select_prenorm;
      bmap_read_prenorm_r    <= prenorm_bmap_grant;
    end
  end

  // Hold each strip until the block row of its last row is written back
  assign blocks_high = BLOCK_ROW_COUNT_WIDTH'(i_config.height[SIZE_WIDTH-1:BLOCK_SHIFT]);
  assign strip_last_row = (ROW_WIDTH + 1)'({issue_strip, 1'b0}) +
      (ROW_WIDTH + 1)'(KERNEL_RADIUS + 1);
  assign strip_block_row = BLOCK_ROW_COUNT_WIDTH'(strip_last_row[ROW_WIDTH:BLOCK_SHIFT]);
  assign strip_normalized = (prenorm_rows_done == blocks_high) ||
      (prenorm_rows_done > strip_block_row);
  assign strip_ready = records_strip_ready && strip_normalized;

  ngb_gabor_records u_records (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_start            (i_start),
      .i_abort            (i_abort),
      .i_busy             (strips_busy),
      .i_blend            (i_config.blend),
      .i_width            (i_config.width),
      .i_height           (i_config.height),
      .i_issue_strip      (issue_strip),
      .o_strip_ready      (records_strip_ready),
      .i_lookup_block     (lookup_block),
      .o_lookup_foreground(lookup_foreground),
      .i_plan_strip       (plan_strip),
      .o_plan_ready       (plan_ready),
      .i_plan_block       (plan_block),
      .i_plan_side_block  (plan_side_block),
      .i_plan_side_inside (plan_side_inside),
      .o_plan_kernels     (plan_kernels),
      .o_bmap_valid       (records_bmap_valid),
      .o_bmap_request     (records_bmap_request),
      .i_bmap_grant       (records_bmap_grant),
      .i_bmap_read_valid  (i_bmap_read_valid && !bmap_read_prenorm_r),
      .i_bmap_read_data   (i_bmap_read_data),
      .o_next_valid       (o_next_valid),
      .o_next_kernel      (o_next_kernel),
      .o_next_transform   (o_next_transform),
      .i_next_ready       (i_next_ready),
      .o_request_sent     (request_sent)
  );

  // Plan the kernels of each half block and claim their files, blend mode
  ngb_gabor_plan u_plan (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_start           (i_start),
      .i_abort           (i_abort),
      .i_blend           (i_config.blend),
      .i_busy            (strips_busy),
      .i_width           (i_config.width),
      .i_height          (i_config.height),
      .o_plan_strip      (plan_strip),
      .i_plan_ready      (plan_ready),
      .o_plan_block      (plan_block),
      .o_plan_side_block (plan_side_block),
      .o_plan_side_inside(plan_side_inside),
      .i_plan_kernels    (plan_kernels),
      .o_assign_valid    (o_assign_valid),
      .o_assign_tag      (o_assign_tag),
      .i_assign_ready    (i_assign_ready),
      .i_assign_file     (i_assign_file),
      .o_group_valid     (group_valid),
      .o_group           (group),
      .i_group_take      (group_take)
  );

  ngb_gabor_issue u_issue (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_start            (i_start),
      .i_abort            (i_abort),
      .i_blend            (i_config.blend),
      .i_quad             (i_config.quad),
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
      .i_group_valid      (group_valid),
      .i_group            (group),
      .o_group_take       (group_take),
      .i_file_valid       (i_file_valid),
      .o_read_file        (o_read_file),
      .o_read_odd         (o_read_odd),
      .o_release          (o_release),
      .o_load_wait        (o_load_wait),
      .i_credit_return    (i_credit_return),
      .i_odd_credit_return(i_odd_credit_return),
      .i_pipeline_empty   (pipeline_empty),
      .o_slot             (slot),
      .o_shift            (shift),
      .o_tree_valid       (tree_valid),
      .o_tree_foreground  (tree_foreground),
      .o_tree_second      (tree_second),
      .o_tree_odd         (tree_odd),
      .o_tree_last        (tree_last),
      .o_advance          (o_advance),
      .o_blend_pass       (blend_pass)
  );

  ngb_gabor_column u_column (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_flush     (i_abort),
      .i_tile_valid(i_tile_valid && strips_response_r[TILE_LATENCY-1]),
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

  ngb_gabor_tree #(
      .PAIRS(TREE_PAIRS)
  ) u_tree (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_flush        (i_abort),
      .i_quad         (i_config.quad),
      .i_output_shift (i_config.output_shift),
      .i_output_offset(i_config.output_offset),
      .i_fill_value   (i_config.fill_value),
      .i_odd_shift    (i_config.odd_shift),
      .i_valid        (tree_valid),
      .i_foreground   (tree_foreground),
      .i_second       (tree_second),
      .i_odd          (tree_odd),
      .i_last         (tree_last),
      .i_window       (window),
      .i_coefficients (i_coefficients),
      .o_pixel_valid  (tree_pixel_valid),
      .o_pixel        (tree_pixel),
      .o_pixel_last   (tree_pixel_last),
      .o_odd_valid    (tree_odd_valid),
      .o_odd_pixel    (tree_odd_pixel),
      .o_acc          (tree_acc),
      .o_enable       (o_tree_enable),
      .o_empty        (tree_empty)
  );

  // Weight and sum the kernels of each output, blend mode
  ngb_gabor_blend u_blend (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_flush           (i_abort),
      .i_quad            (i_config.quad),
      .i_output_shift    (i_config.output_shift),
      .i_output_offset   (i_config.output_offset),
      .i_fill_value      (i_config.fill_value),
      .i_odd_shift       (i_config.odd_shift),
      .i_pass            (blend_pass),
      .i_acc             (tree_acc),
      .o_pixel_valid     (blend_pixel_valid),
      .o_pixel           (blend_pixel),
      .o_pixel_foreground(blend_pixel_foreground),
      .o_pixel_last      (blend_pixel_last),
      .o_odd_valid       (blend_odd_valid),
      .o_odd_pixel       (blend_odd_pixel),
      .o_enable          (blend_enable),
      .o_empty           (blend_empty)
  );

  // Delay each tree pass's foreground bit to its byte, as the tree does
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      tree_foreground_r <= '0;
    end else begin
      tree_foreground_r <= {tree_foreground_r[TREE_STAGES-1:0], tree_foreground};
    end
  end

  // Take bytes of both lanes from the tree in plain mode and from the weight
  // stage in blend mode
  assign o_pixel_valid = i_config.blend ? blend_pixel_valid : tree_pixel_valid;
  assign o_pixel = i_config.blend ? blend_pixel : tree_pixel;
  assign o_pixel_foreground = i_config.blend ? blend_pixel_foreground :
      tree_foreground_r[TREE_STAGES];
  assign o_odd_valid = i_config.blend ? blend_odd_valid : tree_odd_valid;
  assign o_odd_pixel = i_config.blend ? blend_odd_pixel : tree_odd_pixel;
  assign pixel_last = i_config.blend ? blend_pixel_last : tree_pixel_last;
  assign pipeline_empty = tree_empty && blend_empty;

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

  // Check a plain-mode background byte is the fill value
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   tree_pixel_valid && !tree_foreground_r[TREE_STAGES] |->
                   tree_pixel == i_config.fill_value)
  else $error("ngb_gabor: background byte 0x%02h differs from the fill value", tree_pixel);

  // Check no byte after the job
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pixel_valid |-> o_busy)
  else $error("ngb_gabor: byte while not busy");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_odd_valid |-> o_busy)
  else $error("ngb_gabor: odd byte while not busy");

  // Check no odd byte without quad mode
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !i_config.quad |-> !o_odd_valid)
  else $error("ngb_gabor: odd byte with quad mode clear");

  // Count the bytes of each lane while a job runs, since the mode may change between jobs
  localparam int LANE_COUNT_WIDTH = 2 * SIZE_WIDTH;

  logic [LANE_COUNT_WIDTH-1:0] even_bytes_r;
  logic [LANE_COUNT_WIDTH-1:0] odd_bytes_r;
  logic                        busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || i_abort || !o_busy) begin
      even_bytes_r <= '0;
      odd_bytes_r  <= '0;
    end else begin
      even_bytes_r <= even_bytes_r + LANE_COUNT_WIDTH'(o_pixel_valid);
      odd_bytes_r  <= odd_bytes_r + LANE_COUNT_WIDTH'(o_odd_valid);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      busy_r <= 1'b0;
    end else begin
      busy_r <= o_busy;
    end
  end

  // Check the odd lane in plain mode never leads the even lane and trails it
  // by at most the two bytes of one step
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start || i_abort)
                   o_busy && i_config.quad && !i_config.blend |->
                   (odd_bytes_r <= even_bytes_r) && (even_bytes_r - odd_bytes_r <=
                                                     LANE_COUNT_WIDTH'(BYTES_PER_STEP)))
  else $error("ngb_gabor: odd lane at %0d bytes, even lane at %0d", odd_bytes_r, even_bytes_r);

  // Check a quad job ends with as many odd bytes as even bytes
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start || i_abort)
                   busy_r && !o_busy && i_config.quad |-> (odd_bytes_r == even_bytes_r))
  else $error("ngb_gabor: job ended with %0d odd and %0d even bytes", odd_bytes_r, even_bytes_r);

  // Find the last block row that a strip tile reads
  logic signed [TILE_ROW_WIDTH:0] strips_tile_last_row;
  logic [BLOCK_ROW_COUNT_WIDTH-1:0] strips_tile_block_row;
  logic [BLOCK_ROW_COUNT_WIDTH-1:0] strips_read_rows_r;
  logic [BLOCK_ROW_COUNT_WIDTH-1:0] write_block_row;

  always_comb begin
    strips_tile_last_row = (TILE_ROW_WIDTH + 1)'(strips_tile_request.first_row) +
        (TILE_ROW_WIDTH + 1)'(FBUF_BANKS - 1);
    if (strips_tile_last_row > (TILE_ROW_WIDTH + 1)'(i_config.height) - 1'b1) begin
      strips_tile_last_row = (TILE_ROW_WIDTH + 1)'(i_config.height) - 1'b1;
    end
    strips_tile_block_row = BLOCK_ROW_COUNT_WIDTH'(strips_tile_last_row >>> BLOCK_SHIFT);
  end

  assign write_block_row = BLOCK_ROW_COUNT_WIDTH'(o_fbuf_write_row[ROW_WIDTH-1:BLOCK_SHIFT]);

  // Count block rows that the strips have read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || i_abort) begin
      strips_read_rows_r <= '0;
    end else if (strips_tile_valid && (strips_tile_block_row >= strips_read_rows_r)) begin
      strips_read_rows_r <= strips_tile_block_row + 1'b1;
    end
  end

  // Check every strip tile reads written-back block rows only
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   strips_tile_valid |-> strips_tile_block_row < prenorm_rows_done)
  else
    $error("ngb_gabor: strip reads block row %0d before it is written back", strips_tile_block_row);

  // Check no write-back to a block row that a strip has read
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_fbuf_write_valid |-> write_block_row >= strips_read_rows_r)
  else $error("ngb_gabor: write-back to row %0d after a strip read it", o_fbuf_write_row);

  // Check one bank access per cycle
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {strips_tile_valid, prenorm_tile_valid, o_fbuf_write_valid}
  ))
  else $error("ngb_gabor: two frame-buffer accesses in one cycle");

  // Check strip tiles arrive TILE_LATENCY cycles after the request
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   strips_tile_valid |-> ##TILE_LATENCY i_tile_valid)
  else $error("ngb_gabor: strip tile missing %0d cycles after the request", TILE_LATENCY);

  // Check frame-buffer writes only from the pre-pass
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_fbuf_write_valid |-> prenorm_busy)
  else $error("ngb_gabor: frame-buffer write outside the pre-pass");

  // Check the pre-pass gets the data of its granted reads
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   bmap_read_prenorm_r |-> i_bmap_read_valid)
  else $error("ngb_gabor: block-map read data missing for the pre-pass");

  // Check tile requests stay in range
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_tile_valid |-> (32'(o_tile_request.col_word) * PIXELS_PER_WORD <
                                     32'(i_config.width)))
  else $error("ngb_gabor: tile column word out of range");
`endif

`ifdef FORMAL
  // Proof helpers, one expression each. Yosys reads this file with SYNTHESIS
  // defined, so the helpers above are repeated here.
  logic signed [TILE_ROW_WIDTH:0] formal_tile_last_row;
  logic [BLOCK_ROW_COUNT_WIDTH-1:0] formal_tile_block_row;
  logic [BLOCK_ROW_COUNT_WIDTH-1:0] formal_write_block_row;
  logic [BLOCK_ROW_COUNT_WIDTH-1:0] formal_read_rows_r;
  logic strip_read_early;
  logic write_after_read;

  always_comb begin
    formal_tile_last_row = (TILE_ROW_WIDTH + 1)'(strips_tile_request.first_row) +
        (TILE_ROW_WIDTH + 1)'(FBUF_BANKS - 1);
    if (formal_tile_last_row > (TILE_ROW_WIDTH + 1)'(i_config.height) - 1'b1) begin
      formal_tile_last_row = (TILE_ROW_WIDTH + 1)'(i_config.height) - 1'b1;
    end
    formal_tile_block_row = BLOCK_ROW_COUNT_WIDTH'(formal_tile_last_row >>> BLOCK_SHIFT);
  end

  assign formal_write_block_row = BLOCK_ROW_COUNT_WIDTH'(o_fbuf_write_row[ROW_WIDTH-1:BLOCK_SHIFT]);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || i_abort) begin
      formal_read_rows_r <= '0;
    end else if (strips_tile_valid && (formal_tile_block_row >= formal_read_rows_r)) begin
      formal_read_rows_r <= formal_tile_block_row + 1'b1;
    end
  end

  assign strip_read_early = i_rst_n && strips_tile_valid &&
      (formal_tile_block_row >= prenorm_rows_done);
  assign write_after_read = i_rst_n && o_fbuf_write_valid &&
      (formal_write_block_row < formal_read_rows_r);

  // Prove strips read written-back block rows only
  assert property (@(posedge i_clk) !strip_read_early);

  // Prove no write-back after a strip read the block row
  assert property (@(posedge i_clk) !write_after_read);
`endif

endmodule
