// Pass 3 block records and kernel requests
module ngb_gabor_records
  import ngb_pkg::*;
  import ngb_gabor_pkg::*;
(
    input  logic                                                        i_clk,
    input  logic                                                        i_rst_n,
    input  logic                                                        i_start,
    input  logic                                                        i_abort,
    input  logic                                                        i_busy,
    input  logic                                                        i_blend,
    // Only the block count of the width and the strip count of the height are used
    // verilator lint_off UNUSEDSIGNAL
    input  logic          [        SIZE_WIDTH-1:0]                      i_width,
    input  logic          [        SIZE_WIDTH-1:0]                      i_height,
    // verilator lint_on UNUSEDSIGNAL
    // Lookups for the issue point
    input  logic          [       STRIP_WIDTH-1:0]                      i_issue_strip,
    output logic                                                        o_strip_ready,
    input  logic          [           LOOKUPS-1:0][BLOCK_COL_WIDTH-1:0] i_lookup_block,
    output logic          [           LOOKUPS-1:0]                      o_lookup_foreground,
    // Lookups of the four blocks around a half block, blend mode
    input  logic          [       STRIP_WIDTH-1:0]                      i_plan_strip,
    output logic                                                        o_plan_ready,
    input  logic          [   BLOCK_COL_WIDTH-1:0]                      i_plan_block,
    input  logic          [   BLOCK_COL_WIDTH-1:0]                      i_plan_side_block,
    input  logic                                                        i_plan_side_inside,
    output block_kernel_t [      BLEND_BLOCKS-1:0]                      o_plan_kernels,
    // Block map reads
    output logic                                                        o_bmap_valid,
    output bmap_request_t                                               o_bmap_request,
    input  logic                                                        i_bmap_grant,
    input  logic                                                        i_bmap_read_valid,
    input  logic          [      RECORD_WIDTH-1:0]                      i_bmap_read_data,
    // Kernel requests in visit order
    output logic                                                        o_next_valid,
    output logic          [KERNEL_INDEX_WIDTH-1:0]                      o_next_kernel,
    output logic          [   TRANSFORM_WIDTH-1:0]                      o_next_transform,
    input  logic                                                        i_next_ready,
    output logic                                                        o_request_sent
);

  localparam int BUFFERS = 2;

  typedef enum logic [1:0] {
    FETCH_IDLE,
    FETCH_REQUEST,
    FETCH_WAIT
  } fetch_state_e;

  // Choose the kernel of a record from the bin table
  function automatic block_kernel_t kernel_of(input logic foreground,
                                              input logic [ORIENT_BIN_WIDTH-1:0] orientation,
                                              input logic [FREQ_BIN_WIDTH-1:0] frequency);
    kernel_tag_t   tag;
    block_kernel_t choice;
    tag = kernel_of_bin(orientation, frequency);
    choice.foreground = foreground;
    choice.kernel = tag.kernel;
    choice.transform = tag.transform;
    return choice;
  endfunction

  // Job geometry
  logic          [    BLOCK_COL_WIDTH:0] blocks_wide;
  logic          [      STRIP_WIDTH-1:0] strips;

  // Fetch state
  fetch_state_e                          fetch_state_r;
  logic          [      STRIP_WIDTH-1:0] fetched_r;
  logic          [  BLOCK_COL_WIDTH-1:0] fetch_block_r;
  logic                                  fetch_neighbour_r;
  logic                                  fetch_start;
  logic          [    BLOCK_ROW_WIDTH:0] blocks_high;
  logic                                  neighbour_below;
  logic                                  neighbour_inside;
  logic          [  BLOCK_ROW_WIDTH-1:0] neighbour_row;
  logic          [  BLOCK_ROW_WIDTH-1:0] fetch_block_row;
  logic                                  fetch_last;
  logic          [       SIZE_WIDTH-1:0] fetch_row;
  logic          [  BLOCK_ROW_WIDTH-1:0] row_output;
  logic          [BLOCK_INDEX_WIDTH-1:0] fetch_index;
  logic                                  flight_last_r;
  logic          [  BLOCK_COL_WIDTH-1:0] flight_block_r;
  logic                                  flight_neighbour_r;
  // Coherence, mean and gain are not used here
  // verilator lint_off UNUSEDSIGNAL
  block_record_t                         read_record;
  // verilator lint_on UNUSEDSIGNAL

  // Record buffers, one per strip in flight
  block_kernel_t                         choice_r            [BUFFERS][MAX_BLOCKS_X];
  block_kernel_t                         neighbour_r         [BUFFERS][MAX_BLOCKS_X];
  logic          [          BUFFERS-1:0] neighbour_outside_r;
  block_kernel_t                         plan_own;
  block_kernel_t                         plan_horizontal;
  block_kernel_t                         plan_vertical;
  block_kernel_t                         plan_diagonal;

  // Kernel walker
  logic          [      STRIP_WIDTH-1:0] walk_strip_r;
  logic          [  BLOCK_COL_WIDTH-1:0] walk_block_r;
  logic                                  walk_active;
  logic                                  walk_step;
  block_kernel_t                         walk_choice;

  assign blocks_wide = i_width[SIZE_WIDTH-1:BLOCK_SHIFT];
  assign strips = i_height[SIZE_WIDTH-1:1];

  // Find the block row of the strip being fetched
  assign fetch_row = {fetched_r, 1'b0};
  assign row_output = BLOCK_ROW_WIDTH'(fetch_row >> BLOCK_SHIFT);

  // Find the neighbouring block row on the strip's side, blend mode
  assign blocks_high = (BLOCK_ROW_WIDTH + 1)'(i_height[SIZE_WIDTH-1:BLOCK_SHIFT]);
  assign neighbour_below = fetch_row[BLOCK_SHIFT-1];
  assign neighbour_row = neighbour_below ? row_output + 1'b1 : row_output - 1'b1;
  assign neighbour_inside = i_blend && (neighbour_below ?
      ({1'b0, row_output} + 1'b1 < blocks_high) : (row_output != '0));
  assign fetch_block_row = fetch_neighbour_r ? neighbour_row : row_output;

  assign fetch_start = i_busy && (fetch_state_r == FETCH_IDLE) && (fetched_r < strips) &&
      ({1'b0, fetched_r} <= {1'b0, i_issue_strip} + 1'b1) &&
      (i_blend || ({1'b0, fetched_r} <= {1'b0, walk_strip_r} + 1'b1));
  assign fetch_last = ({1'b0, fetch_block_r} == blocks_wide - 1'b1) &&
      (fetch_neighbour_r || !neighbour_inside);
  assign fetch_index = BLOCK_INDEX_WIDTH'(fetch_block_row) * BLOCK_INDEX_WIDTH'(blocks_wide) +
      BLOCK_INDEX_WIDTH'(fetch_block_r);

  // Request records of the output block row, block by block
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fetch_state_r     <= FETCH_IDLE;
      fetched_r         <= '0;
      fetch_block_r     <= '0;
      fetch_neighbour_r <= 1'b0;
    end else if (i_start || i_abort) begin
      fetch_state_r     <= FETCH_IDLE;
      fetched_r         <= '0;
      fetch_block_r     <= '0;
      fetch_neighbour_r <= 1'b0;
    end else begin
      case (fetch_state_r)
        FETCH_IDLE: begin
          if (fetch_start) begin
            fetch_state_r     <= FETCH_REQUEST;
            fetch_block_r     <= '0;
            fetch_neighbour_r <= 1'b0;
          end
        end
        FETCH_REQUEST: begin
          if (i_bmap_grant) begin
            if (fetch_last) begin
              fetch_state_r <= FETCH_WAIT;
            end else if ({1'b0, fetch_block_r} == blocks_wide - 1'b1) begin
              fetch_block_r     <= '0;
              fetch_neighbour_r <= 1'b1;
            end else begin
              fetch_block_r <= fetch_block_r + 1'b1;
            end
          end
        end
        FETCH_WAIT: begin
          if (i_bmap_read_valid && flight_last_r) begin
            fetch_state_r <= FETCH_IDLE;
            fetched_r     <= fetched_r + 1'b1;
          end
        end
        default: fetch_state_r <= FETCH_IDLE;
      endcase
    end
  end

  assign o_bmap_valid = (fetch_state_r == FETCH_REQUEST);
  always_comb begin
    o_bmap_request            = '0;
    o_bmap_request.write      = 1'b0;
    o_bmap_request.address    = fetch_index;
    o_bmap_request.write_data = '0;
    o_bmap_request.write_mask = '0;
  end

  // Remember where the granted read goes
  always_ff @(posedge i_clk) begin
    if (o_bmap_valid && i_bmap_grant) begin
      flight_last_r      <= fetch_last;
      flight_block_r     <= fetch_block_r;
      flight_neighbour_r <= fetch_neighbour_r;
    end
  end

  // Store the kernel choice
  assign read_record = block_record_t'(i_bmap_read_data);

  always_ff @(posedge i_clk) begin
    if (i_bmap_read_valid && !flight_neighbour_r) begin
      choice_r[fetched_r[0]][flight_block_r] <=
          kernel_of(read_record.foreground, read_record.orientation, read_record.frequency);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_bmap_read_valid && flight_neighbour_r) begin
      neighbour_r[fetched_r[0]][flight_block_r] <=
          kernel_of(read_record.foreground, read_record.orientation, read_record.frequency);
    end
  end

  // Mark a strip whose neighbouring block row lies outside the frame
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      neighbour_outside_r <= '1;
    end else if (fetch_start) begin
      neighbour_outside_r[fetched_r[0]] <= !neighbour_inside;
    end
  end

  // Look up records for the issue point
  assign o_strip_ready = i_busy && (fetched_r > i_issue_strip);
  for (genvar lookup = 0; lookup < LOOKUPS; lookup++) begin : g_lookup
    assign o_lookup_foreground[lookup] =
        choice_r[i_issue_strip[0]][i_lookup_block[lookup]].foreground;
  end

  // Look up the own, horizontal, vertical and diagonal blocks of a half block.
  // A neighbour outside the frame reads as background.
  assign o_plan_ready = i_busy && (fetched_r > i_plan_strip);
  assign plan_own = choice_r[i_plan_strip[0]][i_plan_block];
  assign plan_horizontal = choice_r[i_plan_strip[0]][i_plan_side_block];
  assign plan_vertical = neighbour_r[i_plan_strip[0]][i_plan_block];
  assign plan_diagonal = neighbour_r[i_plan_strip[0]][i_plan_side_block];

  always_comb begin
    o_plan_kernels[BLEND_OWN] = plan_own;
    o_plan_kernels[BLEND_HORIZONTAL] = plan_horizontal;
    o_plan_kernels[BLEND_VERTICAL] = plan_vertical;
    o_plan_kernels[BLEND_DIAGONAL] = plan_diagonal;
    o_plan_kernels[BLEND_HORIZONTAL].foreground = plan_horizontal.foreground && i_plan_side_inside;
    o_plan_kernels[BLEND_VERTICAL].foreground = plan_vertical.foreground &&
        !neighbour_outside_r[i_plan_strip[0]];
    o_plan_kernels[BLEND_DIAGONAL].foreground = plan_diagonal.foreground && i_plan_side_inside &&
        !neighbour_outside_r[i_plan_strip[0]];
  end

  // Walk foreground blocks in visit order
  assign walk_choice = choice_r[walk_strip_r[0]][walk_block_r];
  assign walk_active = i_busy && !i_blend && (walk_strip_r < strips) && (fetched_r > walk_strip_r);
  assign o_next_valid = walk_active && walk_choice.foreground;
  assign o_next_kernel = walk_choice.kernel;
  assign o_next_transform = walk_choice.transform;
  assign o_request_sent = o_next_valid && i_next_ready;
  assign walk_step = walk_active && (!walk_choice.foreground || i_next_ready);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      walk_strip_r <= '0;
      walk_block_r <= '0;
    end else if (i_start || i_abort) begin
      walk_strip_r <= '0;
      walk_block_r <= '0;
    end else if (walk_step) begin
      if ({1'b0, walk_block_r} == blocks_wide - 1'b1) begin
        walk_block_r <= '0;
        walk_strip_r <= walk_strip_r + 1'b1;
      end else begin
        walk_block_r <= walk_block_r + 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // Check request held until accepted
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start || i_abort)
                   o_next_valid && !i_next_ready |=>
                   o_next_valid && $stable(
      {o_next_kernel, o_next_transform}
  ))
  else $error("ngb_gabor_records: kernel request changed before it was accepted");

  // Check block-map request held until granted
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start || i_abort)
                   o_bmap_valid && !i_bmap_grant |=> o_bmap_valid && $stable(
      o_bmap_request
  ))
  else $error("ngb_gabor_records: block-map request changed before grant");

  // Check a fetch never writes the buffer of a strip the issue point or the planner reads
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start || i_abort)
                   (fetch_state_r != FETCH_IDLE) |->
                   ({1'b0, fetched_r} <= {1'b0, i_issue_strip} + 1'b1))
  else
    $error(
        "ngb_gabor_records: strip %0d fetched over the records of issued strip %0d",
        fetched_r,
        i_issue_strip
    );

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start || i_abort)
                   (fetch_state_r != FETCH_IDLE) && i_blend |->
                   ({1'b0, fetched_r} <= {1'b0, i_plan_strip} + 1'b1))
  else
    $error(
        "ngb_gabor_records: strip %0d fetched over the records of planned strip %0d",
        fetched_r,
        i_plan_strip
    );

  // Check read data only for a granted read. A read granted in the cycle of a
  // start or an abort returns in the cycle after it, and the next fetch writes
  // over its record.
  logic stopped_r;

  always_ff @(posedge i_clk) begin
    stopped_r <= i_start || i_abort;
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_bmap_read_valid |->
                   (fetch_state_r != FETCH_IDLE) || i_start || i_abort || stopped_r)
  else $error("ngb_gabor_records: block-map data without a request");
`endif

endmodule
