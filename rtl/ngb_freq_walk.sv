// Frequency sample walk
module ngb_freq_walk
  import ngb_pkg::*;
  import ngb_freq_pkg::*;
(
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_clear,
    input  logic           [      SIZE_WIDTH-1:0] i_width,
    input  logic           [      SIZE_WIDTH-1:0] i_height,
    // Next foreground block
    input  logic                                  i_block_valid,
    input  logic           [   BLOCK_Y_WIDTH-1:0] i_block_row,
    input  logic           [   BLOCK_X_WIDTH-1:0] i_block_col,
    input  logic           [ORIENT_BIN_WIDTH-1:0] i_block_bin,
    output logic                                  o_block_ready,
    // Gather requests
    output logic                                  o_gather_valid,
    output gather_sample_t [  GATHER_SAMPLES-1:0] o_gather_samples,
    output gather_tag_t                           o_gather_tag,
    input  logic                                  i_gather_ready,
    output logic                                  o_idle
);

  localparam int PIXEL_SHIFT = 8;
  localparam int SHIFTED_WIDTH = COORD_WIDTH - PIXEL_SHIFT;
  localparam int BLOCK_ORIGIN_SHIFT = 12;
  localparam coord_t CENTRE_OFFSET = coord_t'(2176);

  typedef logic signed [SHIFTED_WIDTH-1:0] shifted_t;

  // Walk constants of one block
  typedef struct packed {
    logic [BLOCK_Y_WIDTH-1:0] block_row;
    logic [BLOCK_X_WIDTH-1:0] block_col;
    logic                     along;
    point_t                   start;
    point_t                   inner;
    point_t                   row;
    point_t                   half;
    point_t                   lane;
    point_t                   lane3;
  } walk_setup_t;

  function automatic point_t scale_point(input point_t point, input int shift);
    scale_point.x = point.x <<< shift;
    scale_point.y = point.y <<< shift;
  endfunction

  function automatic point_t add_point(input point_t first, input point_t second);
    add_point.x = first.x + second.x;
    add_point.y = first.y + second.y;
  endfunction

  function automatic point_t sub_point(input point_t first, input point_t second);
    sub_point.x = first.x - second.x;
    sub_point.y = first.y - second.y;
  endfunction

  // Derive walk constants from the block and its bin
  walk_setup_t setup;
  point_t      across_step;
  point_t      along_step;
  trig_t       cosine;
  trig_t       sine;

  always_comb begin
    cosine = COS_TABLE[i_block_bin];
    sine = SIN_TABLE[i_block_bin];
    across_step.x = coord_t'(sine);
    across_step.y = -coord_t'(cosine);
    along_step.x = coord_t'(cosine);
    along_step.y = coord_t'(sine);

    setup.block_row = i_block_row;
    setup.block_col = i_block_col;
    // Put the 4 samples of a request along the axis that moves Y most
    setup.along = sine > (cosine < 0 ? -cosine : cosine);
    setup.inner = setup.along ? along_step : across_step;
    setup.row = setup.along ? across_step : along_step;
    setup.half = scale_point(across_step, 4);
    setup.lane = scale_point(setup.inner, 2);
    setup.lane3 = add_point(scale_point(setup.inner, 3), scale_point(setup.inner, 2));
    setup.start.x = (coord_t'(i_block_col) <<< BLOCK_ORIGIN_SHIFT) + CENTRE_OFFSET;
    setup.start.y = (coord_t'(i_block_row) <<< BLOCK_ORIGIN_SHIFT) + CENTRE_OFFSET;
    setup.start = sub_point(setup.start, scale_point(across_step, 4));
    setup.start = sub_point(setup.start, scale_point(along_step, 3));
  end

  // Hold the next block
  logic        next_valid_r;
  walk_setup_t next_r;
  logic        next_take;

  assign o_block_ready = !next_valid_r || next_take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      next_valid_r <= 1'b0;
    end else if (i_block_valid && o_block_ready) begin
      next_valid_r <= 1'b1;
    end else if (next_take) begin
      next_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_block_valid && o_block_ready) begin
      next_r <= setup;
    end
  end

  // Walk state
  logic                             active_r;
  walk_setup_t                      block_r;
  point_t                           point_r;
  point_t                           row_start_r;
  point_t                           half_start_r;
  logic                             half_r;
  logic        [ROW_STEP_WIDTH-1:0] row_step_r;
  logic        [    QUAD_WIDTH-1:0] quad_r;
  logic                             out_valid_r;
  logic                             advance;
  logic                             block_end;

  assign advance   = active_r && (!out_valid_r || i_gather_ready);
  assign block_end = half_r && &row_step_r && &quad_r;
  assign next_take = next_valid_r && (!active_r || (advance && block_end));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      active_r <= 1'b0;
    end else if (next_take) begin
      active_r <= 1'b1;
    end else if (advance && block_end) begin
      active_r <= 1'b0;
    end
  end

  // Step the grid position
  always_ff @(posedge i_clk) begin
    if (next_take) begin
      block_r      <= next_r;
      point_r      <= next_r.start;
      row_start_r  <= next_r.start;
      half_start_r <= next_r.start;
      half_r       <= 1'b0;
      row_step_r   <= '0;
      quad_r       <= '0;
    end else if (advance) begin
      if (!(&quad_r)) begin
        point_r <= add_point(point_r, block_r.inner);
        quad_r  <= quad_r + 1'b1;
      end else if (!(&row_step_r)) begin
        point_r     <= add_point(row_start_r, block_r.row);
        row_start_r <= add_point(row_start_r, block_r.row);
        row_step_r  <= row_step_r + 1'b1;
        quad_r      <= '0;
      end else begin
        point_r      <= add_point(half_start_r, block_r.half);
        row_start_r  <= add_point(half_start_r, block_r.half);
        half_start_r <= add_point(half_start_r, block_r.half);
        half_r       <= 1'b1;
        row_step_r   <= '0;
        quad_r       <= '0;
      end
    end
  end

  // Round and clamp one coordinate
  function automatic logic [ROW_WIDTH-1:0] to_pixel(input coord_t value,
                                                    input logic [SIZE_WIDTH-1:0] size);
    shifted_t pixel;
    shifted_t last;
    pixel = shifted_t'(value >>> PIXEL_SHIFT);
    last  = shifted_t'({1'b0, size}) - shifted_t'(1);
    if (pixel < 0) begin
      return '0;
    end else if (pixel > last) begin
      return ROW_WIDTH'(last);
    end else begin
      return ROW_WIDTH'(pixel);
    end
  endfunction

  // Form the 4 samples of a request
  gather_sample_t [GATHER_SAMPLES-1:0]                samples;
  gather_tag_t                                        tag;
  point_t         [GATHER_SAMPLES-1:0]                lane_offset;
  logic           [GATHER_SAMPLES-1:0][ROW_WIDTH-1:0] columns;

  always_comb begin
    lane_offset[0] = '0;
    lane_offset[1] = block_r.lane;
    lane_offset[2] = scale_point(block_r.lane, 1);
    lane_offset[3] = block_r.lane3;
    for (int lane = 0; lane < GATHER_SAMPLES; lane++) begin
      point_t point;
      point = add_point(point_r, lane_offset[lane]);
      columns[lane] = to_pixel(point.x, i_width);
      samples[lane].row = to_pixel(point.y, i_height);
      samples[lane].col = columns[lane][COL_WIDTH-1:0];
    end
    tag.block_row = block_r.block_row;
    tag.block_col = block_r.block_col;
    tag.last = block_end;
    tag.along = block_r.along;
    tag.base = block_r.along ? {half_r, row_step_r} : {half_r, 2'b00, quad_r};
  end

  // Hold the request until the frame buffer takes it
  gather_sample_t [GATHER_SAMPLES-1:0] out_samples_r;
  gather_tag_t                         out_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      out_valid_r <= 1'b0;
    end else if (advance) begin
      out_valid_r <= 1'b1;
    end else if (i_gather_ready) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (advance) begin
      out_samples_r <= samples;
      out_tag_r     <= tag;
    end
  end

  assign o_gather_valid   = out_valid_r;
  assign o_gather_samples = out_samples_r;
  assign o_gather_tag     = out_tag_r;
  assign o_idle           = !next_valid_r && !active_r && !out_valid_r;

  // Ignore the start point after loading and the top column bit
  logic unused_walk_bits;
  assign unused_walk_bits = ^{block_r.start, columns[0][ROW_WIDTH-1], columns[1][ROW_WIDTH-1],
                              columns[2][ROW_WIDTH-1], columns[3][ROW_WIDTH-1]};

`ifndef SYNTHESIS
  // Check request held until taken
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   o_gather_valid && !i_gather_ready |=> o_gather_valid &&
                   $stable(
      o_gather_samples
  ) && $stable(
      o_gather_tag
  ))
  else $error("ngb_freq_walk: gather request changed before it was taken");

  // Check samples inside the frame
  for (genvar lane = 0; lane < GATHER_SAMPLES; lane++) begin : g_lane_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     o_gather_valid |-> o_gather_samples[lane].row < i_height &&
                     {1'b0, o_gather_samples[lane].col} < i_width)
    else $error("ngb_freq_walk: sample outside the frame");
  end
`endif

endmodule
