// Gabor filter order proof harness

// The harness plays the frame buffer and the block map around the Gabor filter.
// Tile data, block-map records, coefficients, the kernel bank's ready and
// loaded flags and the write credits of both images are free in every cycle,
// and quad mode is free for each job, so the proof
// covers every block map, kernel load time and credit pattern, and more than
// the engine can produce. These values reach the order only through the steps
// the strips issue and the tiles the pre-pass visits, and the order is checked
// against whichever they choose. The tree is built with one pair, since only
// its empty flag reaches the order and its control does not depend on the pair
// count. The proof reads this file with FORMAL defined, which enables the two
// order assertions inside ngb_gabor, and adds the same write-after-read order
// seen at the ports and helper invariants that close the induction. Verilator
// reads it without FORMAL and runs the same properties as concurrent
// assertions.
module ngb_formal_gabor
  import ngb_pkg::*;
#(
    parameter int FRAME_WIDTH  = 64,
    parameter int FRAME_HEIGHT = 64,
    // The order does not depend on the tree size, only on its empty flag
    parameter int TREE_PAIRS   = 1
) (
    input  logic                                                     i_clk,
    input  logic                                                     i_rst_n,
    // Sequencer
    input  logic                                                     i_start,
    input  logic                                                     i_abort,
    // Frame buffer and block map data
    input  logic        [       FBUF_BANKS-1:0][FBUF_DATA_WIDTH-1:0] i_tile_data,
    input  logic                                                     i_bmap_grant,
    input  logic        [     RECORD_WIDTH-1:0]                      i_bmap_read_data,
    // Kernel bank
    input  logic                                                     i_next_ready,
    input  logic                                                     i_next_loaded,
    input  logic signed [       COEF_COUNT-1:0][     COEF_WIDTH-1:0] i_coefficients,
    // Quad mode of the next job, taken while the filter is idle
    input  logic                                                     i_quad,
    // Write master
    input  logic                                                     i_credit_return,
    input  logic                                                     i_odd_credit_return,
    // Coefficient-file pool, read in blend mode only
    input  logic                                                     i_assign_ready,
    input  logic        [ POOL_INDEX_WIDTH-1:0]                      i_assign_file,
    input  logic        [       POOL_FILES-1:0]                      i_file_valid,
    // Seen by the Verilator testbench
    output logic                                                     o_busy,
    output logic                                                     o_bmap_valid,
    output logic        [BLOCK_INDEX_WIDTH-1:0]                      o_bmap_address,
    output logic                                                     o_next_valid,
    output logic                                                     o_advance,
    output logic                                                     o_pixel_valid,
    output logic                                                     o_odd_valid
);

  localparam int BLOCK_SHIFT = $clog2(BLOCK_SIZE);
  localparam int BLOCK_ROW_COUNT_WIDTH = ngb_gabor_pkg::BLOCK_ROW_COUNT_WIDTH;
  localparam int READ_ROW_WIDTH = TILE_ROW_WIDTH + 1;

  typedef logic [BLOCK_ROW_COUNT_WIDTH-1:0] block_row_t;

  // Blend mode in the blend tasks only
  logic blend;

`ifdef NGB_FORMAL_BLEND
  assign blend = 1'b1;
`else
  assign blend = 1'b0;
`endif

  // Gabor filter
  job_config_t                            frame_config;
  job_config_t                            job_config;
  logic                                   quad_r;
  logic                                   tile_valid;
  tile_request_t                          tile_request;
  logic                                   tile_response;
  logic                                   write_valid;
  logic          [         ROW_WIDTH-1:0] write_row;
  logic          [    COL_WORD_WIDTH-1:0] write_col_word;
  logic          [   FBUF_DATA_WIDTH-1:0] write_data;
  bmap_request_t                          bmap_request;
  logic                                   bmap_read_valid;
  logic          [KERNEL_INDEX_WIDTH-1:0] next_kernel;
  logic          [   TRANSFORM_WIDTH-1:0] next_transform;
  logic          [       PIXEL_WIDTH-1:0] pixel;
  logic                                   pixel_foreground;
  logic          [       PIXEL_WIDTH-1:0] odd_pixel;
  logic                                   read_odd;
  logic                                   tree_enable;
  logic                                   norm_enable;
  logic                                   assign_valid;
  kernel_tag_t                            assign_tag;
  logic          [        POOL_FILES-1:0] release_files;
  logic          [  POOL_INDEX_WIDTH-1:0] read_file;
  logic                                   load_wait;

  ngb_gabor #(
      .TREE_PAIRS(TREE_PAIRS)
  ) u_gabor (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_start              (i_start),
      .i_abort              (i_abort),
      .i_config             (job_config),
      .o_busy               (o_busy),
      .o_tile_valid         (tile_valid),
      .o_tile_request       (tile_request),
      .i_tile_valid         (tile_response),
      .i_tile_data          (i_tile_data),
      .o_fbuf_write_valid   (write_valid),
      .o_fbuf_write_row     (write_row),
      .o_fbuf_write_col_word(write_col_word),
      .o_fbuf_write_data    (write_data),
      .o_bmap_valid         (o_bmap_valid),
      .o_bmap_request       (bmap_request),
      .i_bmap_grant         (i_bmap_grant),
      .i_bmap_read_valid    (bmap_read_valid),
      .i_bmap_read_data     (i_bmap_read_data),
      .o_next_valid         (o_next_valid),
      .o_next_kernel        (next_kernel),
      .o_next_transform     (next_transform),
      .i_next_ready         (i_next_ready),
      .i_next_loaded        (i_next_loaded),
      .o_advance            (o_advance),
      .i_coefficients       (i_coefficients),
      .o_assign_valid       (assign_valid),
      .o_assign_tag         (assign_tag),
      .i_assign_ready       (blend && i_assign_ready),
      .i_assign_file        (i_assign_file),
      .o_release            (release_files),
      .i_file_valid         (blend ? i_file_valid : '0),
      .o_read_file          (read_file),
      .o_read_odd           (read_odd),
      .o_load_wait          (load_wait),
      .o_pixel_valid        (o_pixel_valid),
      .o_pixel              (pixel),
      .o_pixel_foreground   (pixel_foreground),
      .i_credit_return      (i_credit_return),
      .o_odd_valid          (o_odd_valid),
      .o_odd_pixel          (odd_pixel),
      .i_odd_credit_return  (i_odd_credit_return),
      .o_tree_enable        (tree_enable),
      .o_norm_enable        (norm_enable)
  );

  assign o_bmap_address = bmap_request.address;

  // Outputs the properties do not read
  logic unused_signals;
  assign unused_signals = ^{ pixel_foreground,tile_request.col_word, write_col_word, write_data, bmap_request.write,
                            bmap_request.write_data, bmap_request.write_mask, next_kernel,
                            next_transform, pixel, odd_pixel, read_odd, tree_enable,
                            norm_enable, assign_valid, assign_tag, release_files, read_file,
                            load_wait};

  // Frame buffer and block map, fixed or free frame size
  logic       [SIZE_WIDTH-1:0] frame_height;
  block_row_t                  block_rows;

  ngb_formal_gabor_frame #(
      .FRAME_WIDTH (FRAME_WIDTH),
      .FRAME_HEIGHT(FRAME_HEIGHT)
  ) u_frame (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_start             (i_start),
      .i_abort             (i_abort),
      .i_blend             (blend),
      .i_busy              (o_busy),
      .i_tile_request_valid(tile_valid),
      .i_bmap_valid        (o_bmap_valid),
      .i_bmap_grant        (i_bmap_grant),
      .i_bmap_write        (bmap_request.write),
      .o_config            (frame_config),
      .o_tile_valid        (tile_response),
      .o_bmap_read_valid   (bmap_read_valid)
  );

  // Take quad mode while the filter is idle, so that it holds for each job
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      quad_r <= 1'b0;
    end else if (!o_busy && !i_start) begin
      quad_r <= i_quad;
    end
  end

  always_comb begin
    job_config      = frame_config;
    job_config.quad = quad_r;
  end

  assign frame_height = job_config.height;
  assign block_rows   = block_row_t'(frame_height >> BLOCK_SHIFT);

  // Tell strip reads from pre-pass reads at the port. A strip tile starts on
  // row 2s - 7, which is odd, and a pre-pass tile on a block edge.
  logic                             port_strip_read;
  logic                             port_prenorm_read;
  logic signed [READ_ROW_WIDTH-1:0] port_read_last_row;
  block_row_t                       port_read_block_row;
  block_row_t                       port_write_block_row;
  block_row_t                       port_read_rows_r;

  assign port_strip_read = tile_valid && tile_request.first_row[0];
  assign port_prenorm_read = tile_valid && (tile_request.first_row[BLOCK_SHIFT-1:0] == '0) &&
      (tile_request.first_row >= 0);

  // Find the last block row of a strip tile, clamped to the frame
  always_comb begin
    port_read_last_row = READ_ROW_WIDTH'(tile_request.first_row) + READ_ROW_WIDTH'(FBUF_BANKS - 1);
    if (port_read_last_row > READ_ROW_WIDTH'(frame_height) - 1'b1) begin
      port_read_last_row = READ_ROW_WIDTH'(frame_height) - 1'b1;
    end
    port_read_block_row = block_row_t'(port_read_last_row >>> BLOCK_SHIFT);
  end

  assign port_write_block_row = block_row_t'(write_row >> BLOCK_SHIFT);

  // Count block rows that strip reads have reached, from the port
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || i_abort) begin
      port_read_rows_r <= '0;
    end else if (port_strip_read && (port_read_block_row >= port_read_rows_r)) begin
      port_read_rows_r <= port_read_block_row + 1'b1;
    end
  end

  // Count the cycles each column step holds the issue point, two per kernel of its half
  // block in blend mode and two in plain mode, and twice that for a foreground step in
  // quad mode. The count wraps as the issue point's pass index does, so a kernel count
  // outside 1 to 4, which the plan never gives, is not flagged here.
  localparam int PASS_COUNT_WIDTH = ngb_gabor_pkg::BLEND_INDEX_WIDTH + 2;

  logic [PASS_COUNT_WIDTH-1:0] step_passes;
  logic [PASS_COUNT_WIDTH-1:0] passes_left_r;
  logic                        step_foreground_quad;
  logic                        step_held_wrong;

  assign step_foreground_quad = quad_r && u_gabor.u_issue.output_foreground;

  always_comb begin
    if (u_gabor.u_issue.blend_step && step_foreground_quad) begin
      step_passes = PASS_COUNT_WIDTH'({u_gabor.u_issue.step_group.kernels, 2'b00});
    end else if (u_gabor.u_issue.blend_step) begin
      step_passes = PASS_COUNT_WIDTH'({u_gabor.u_issue.step_group.kernels, 1'b0});
    end else if (step_foreground_quad) begin
      step_passes = PASS_COUNT_WIDTH'(ngb_gabor_pkg::QUAD_PASSES);
    end else begin
      step_passes = PASS_COUNT_WIDTH'(ngb_gabor_pkg::PLAIN_PASSES);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || i_abort) begin
      passes_left_r <= '0;
    end else if (u_gabor.u_issue.go) begin
      passes_left_r <= step_passes - 1'b1;
    end else if (passes_left_r != '0) begin
      passes_left_r <= passes_left_r - 1'b1;
    end
  end

  assign step_held_wrong = u_gabor.u_issue.holding != (passes_left_r != '0);

  // Property terms, true when a property fails
  logic read_unknown_kind;
  logic strip_kind_wrong;
  logic port_write_after_read;
  logic rows_done_past_frame;

  assign read_unknown_kind = tile_valid && !port_strip_read && !port_prenorm_read;
  assign strip_kind_wrong = port_strip_read != u_gabor.strips_tile_valid;
  assign port_write_after_read = write_valid && (port_write_block_row < port_read_rows_r);
  assign rows_done_past_frame = u_gabor.prenorm_rows_done > block_rows;

  // Helper invariants, one bit each, true when one fails. The pre-pass
  // pipeline keeps raster order, so every stage holds a block row at or past
  // the written-back count and at or past every older stage.
  localparam int HELPERS = 11;

  logic        [       HELPERS-1:0] helper_failures;
  block_row_t                       rows_done;
  block_row_t                       product_block;
  block_row_t                       difference_block;
  block_row_t                       tile_block;
  block_row_t                       walk_block;
  logic                             product_valid;
  logic                             difference_valid;
  logic                             tile_busy;
  logic                             walking;
  logic                             prenorm_busy;
  logic signed [TILE_ROW_WIDTH-1:0] strip_first_row;

  assign rows_done = u_gabor.prenorm_rows_done;
  assign product_block = block_row_t'(u_gabor.u_prenorm.product_row_r >> BLOCK_SHIFT);
  assign difference_block = block_row_t'(u_gabor.u_prenorm.difference_row_r >> BLOCK_SHIFT);
  assign tile_block = block_row_t'(u_gabor.u_prenorm.tile_row_r);
  assign walk_block = block_row_t'(u_gabor.u_prenorm.walk_row_r);
  assign product_valid = u_gabor.u_prenorm.product_valid_r;
  assign difference_valid = u_gabor.u_prenorm.difference_valid_r;
  assign tile_busy = u_gabor.u_prenorm.request_r || (u_gabor.u_prenorm.response_r != '0) ||
      u_gabor.u_prenorm.data_active_r;
  assign walking = u_gabor.u_prenorm.walking_r;
  assign prenorm_busy = u_gabor.u_prenorm.busy_r;
  assign strip_first_row = TILE_ROW_WIDTH'({u_gabor.issue_strip, 1'b0}) -
      TILE_ROW_WIDTH'(ngb_gabor_pkg::KERNEL_RADIUS);

  always_comb begin
    helper_failures = '0;
    helper_failures[0] = (walking && walk_block >= block_rows) ||
        (tile_busy && tile_block >= block_rows) ||
        (difference_valid && difference_block >= block_rows) ||
        (product_valid && product_block >= block_rows);
    helper_failures[1] = !prenorm_busy && (walking || tile_busy || difference_valid ||
                                           product_valid);
    helper_failures[2] = product_valid && (product_block < rows_done);
    helper_failures[3] = difference_valid && ((difference_block < rows_done) ||
                                              (product_valid && difference_block < product_block));
    helper_failures[4] = tile_busy && ((tile_block < rows_done) ||
                                       (difference_valid && tile_block < difference_block) ||
                                       (product_valid && tile_block < product_block));
    helper_failures[5] = walking && ((walk_block < rows_done) ||
                                     (tile_busy && walk_block < tile_block) ||
                                     (difference_valid && walk_block < difference_block) ||
                                     (product_valid && walk_block < product_block));
    helper_failures[6] = u_gabor.u_prenorm.request_r &&
        (u_gabor.u_prenorm.tile_request_r.first_row !=
         TILE_ROW_WIDTH'({u_gabor.u_prenorm.tile_row_r, BLOCK_SHIFT'(0)}));
    helper_failures[7] = u_gabor.strips_tile_valid &&
        (u_gabor.strips_tile_request.first_row != strip_first_row);
    helper_failures[8] = port_read_rows_r > rows_done;
    helper_failures[9] = !u_gabor.strips_busy && u_gabor.strips_tile_valid;
    helper_failures[10] = u_gabor.u_issue.holding &&
        ((u_gabor.u_issue.pass_r > u_gabor.u_issue.final_pass_r) ||
         (passes_left_r != PASS_COUNT_WIDTH'(u_gabor.u_issue.final_pass_r - u_gabor.u_issue.pass_r) +
          1'b1));
  end

`ifdef FORMAL
  // Start in reset
  ngb_formal_reset u_reset (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  // Prove every tile read is a strip read or a pre-pass read, told apart by row
  assert property (@(posedge i_clk) !i_rst_n || !read_unknown_kind);
  assert property (@(posedge i_clk) !i_rst_n || !strip_kind_wrong);

  // Prove no write-back to a block row after a strip read it, seen at the ports
  assert property (@(posedge i_clk) !i_rst_n || !port_write_after_read);

  // Prove the written-back count stays inside the frame
  assert property (@(posedge i_clk) !i_rst_n || !rows_done_past_frame);

`ifndef NGB_FORMAL_NO_HELPERS
  // Prove the helper invariants, which close the induction
  for (genvar helper = 0; helper < HELPERS; helper++) begin : g_helper
    assert property (@(posedge i_clk) !i_rst_n || !helper_failures[helper]);
  end

  // Relate the port count to the count inside the filter
  assert property (@(posedge i_clk) !i_rst_n || (port_read_rows_r == u_gabor.formal_read_rows_r));

  // Prove each column step holds the issue point two cycles per kernel, four in quad mode
  assert property (@(posedge i_clk) !i_rst_n || !step_held_wrong);
`endif

  // Show that strips read and that the pre-pass writes back beside them
  cover property (@(posedge i_clk) i_rst_n && u_gabor.strips_tile_valid);
  cover property (@(posedge i_clk) i_rst_n && write_valid && (port_read_rows_r != '0));
  cover property (@(posedge i_clk) i_rst_n && u_gabor.strips_tile_valid &&
                 (frame_height == SIZE_WIDTH'(MAX_FRAME_HEIGHT)));
  // Show a step issued in a quad job
  cover property (@(posedge i_clk) i_rst_n && quad_r && u_gabor.u_issue.go);
`ifdef NGB_FORMAL_BLEND
  // Show a step issued in blend mode and a half block given a file
  cover property (@(posedge i_clk) i_rst_n && u_gabor.u_issue.go && u_gabor.u_issue.i_blend);
  cover property (@(posedge i_clk) i_rst_n && assign_valid && i_assign_ready);
`endif
`else
  // Count property failures and the cycles that exercise each property
  `include "ngb_formal_checks.svh"
  `NGB_FORMAL_CHECK_COUNTER(7)

  initial begin
    u_checks.name[0] = "strip reads written-back block rows only";
    u_checks.name[1] = "no write-back after a strip read";
    u_checks.name[2] = "no write-back after a strip read, at the ports";
    u_checks.name[3] = "every tile read told apart by its first row";
    u_checks.name[4] = "written-back count inside the frame";
    u_checks.name[5] = "helper invariants";
    u_checks.name[6] = "column step held two or four cycles per kernel";
  end

  // Mark the cycles in which each antecedent holds
  assign check_triggered[0] = u_gabor.strips_tile_valid;
  assign check_triggered[1] = write_valid && u_gabor.strips_read_rows_r != '0;
  assign check_triggered[2] = write_valid && port_read_rows_r != '0;
  assign check_triggered[3] = tile_valid;
  assign check_triggered[4] = u_gabor.prenorm_busy;
  assign check_triggered[5] = prenorm_busy || u_gabor.strips_busy;
  assign check_triggered[6] = u_gabor.u_issue.go;

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   u_gabor.strips_tile_valid |->
                   u_gabor.strips_tile_block_row < u_gabor.prenorm_rows_done)
  else begin
    u_checks.count_failure(0);
    $display("ngb_formal_gabor: strip reads block row %0d before it is written back",
             u_gabor.strips_tile_block_row);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   write_valid |-> u_gabor.write_block_row >= u_gabor.strips_read_rows_r)
  else begin
    u_checks.count_failure(1);
    $display("ngb_formal_gabor: write-back to row %0d after a strip read it", write_row);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !port_write_after_read)
  else begin
    u_checks.count_failure(2);
    $display("ngb_formal_gabor: port write to row %0d after a strip read its block row", write_row);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !read_unknown_kind && !strip_kind_wrong)
  else begin
    u_checks.count_failure(3);
    $display("ngb_formal_gabor: tile read from row %0d not told apart", tile_request.first_row);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !rows_done_past_frame)
  else begin
    u_checks.count_failure(4);
    $display("ngb_formal_gabor: written-back count %0d past the frame", u_gabor.prenorm_rows_done);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) helper_failures == '0)
  else begin
    u_checks.count_failure(5);
    $display("ngb_formal_gabor: helper invariants %b fail", helper_failures);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !step_held_wrong)
  else begin
    u_checks.count_failure(6);
    $display("ngb_formal_gabor: column step held %0d cycles too long or short", passes_left_r);
  end
`endif

endmodule
