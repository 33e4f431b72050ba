// Gabor filter tag proof harness

// The filter half of the tag proof. The harness runs the Gabor filter in blend
// mode and plays the frame buffer, the block map and the write master as the
// order harness does. The pool ports of the kernel bank are free, bound only by
// the bank rules of ngb_formal_pool_contract, which the bank half proves. The
// harness carries the tag of each kernel beside the filter. A copy of the plan
// queue holds the tags of each planned foreground half block, a register holds
// the tags of the half block at the issue point, and a pipeline holds the tag of
// each tree pass up to the file select. The queue copy also holds the strip and
// half-block index of each planned foreground half block. The planner counts
// the background half blocks between them, and every half block between the
// issue point and the planner that the queue does not hold is background in the
// record buffers. A tree pass is used when it is valid and foreground. Quad
// mode is free for each job. The proof shows the filter rules of the contract,
// that the plan and the issue point agree on the foreground bit of every half
// block, that every used pass names a file whose last assignment was for the
// tag of the pass's kernel and reads the half of its own pass, odd or even,
// that each file's count equals the filter's claims, and that a half block's
// files are released a fixed number of cycles after its last pass. The block
// map stays free in every read. Verilator reads this file without FORMAL
// and runs the same properties as concurrent assertions, with the real kernel
// bank on the pool ports.
module ngb_formal_gabor_tag
  import ngb_pkg::*;
  import ngb_gabor_pkg::*;
#(
    parameter int FRAME_WIDTH  = 64,
    parameter int FRAME_HEIGHT = 64,
    // The tags do not depend on the tree size
    parameter int TREE_PAIRS   = 1
) (
    input  logic                                                     i_clk,
    input  logic                                                     i_rst_n,
    // Sequencer
    input  logic                                                     i_start,
    input  logic                                                     i_abort,
    input  logic                                                     i_quad,
    // Frame buffer and block map data
    input  logic        [       FBUF_BANKS-1:0][FBUF_DATA_WIDTH-1:0] i_tile_data,
    input  logic                                                     i_bmap_grant,
    input  logic        [     RECORD_WIDTH-1:0]                      i_bmap_read_data,
    // Kernel bank
    input  logic signed [       COEF_COUNT-1:0][     COEF_WIDTH-1:0] i_coefficients,
    input  logic                                                     i_assign_ready,
    input  logic        [ POOL_INDEX_WIDTH-1:0]                      i_assign_file,
    input  logic        [       POOL_FILES-1:0]                      i_file_valid,
    // Write master
    input  logic                                                     i_credit_return,
    input  logic                                                     i_odd_credit_return,
    // Seen by the Verilator testbench
    output logic                                                     o_busy,
    output logic                                                     o_bmap_valid,
    output logic        [BLOCK_INDEX_WIDTH-1:0]                      o_bmap_address,
    output logic                                                     o_pixel_valid,
    output logic                                                     o_odd_valid,
    output logic                                                     o_assign_valid,
    output kernel_tag_t                                              o_assign_tag,
    output logic        [       POOL_FILES-1:0]                      o_release,
    output logic        [ POOL_INDEX_WIDTH-1:0]                      o_read_file,
    output logic                                                     o_read_odd
);

  localparam int COUNT_WIDTH = 4;
  localparam int HOLDER_WIDTH = 5;
  localparam int TAGS_BITS = BLEND_KERNELS * $bits(kernel_tag_t);
  localparam int GROUP_WIDTH = BLOCK_COL_WIDTH + 1;
  // The planner's queue entry, a background count above a plan
  localparam int PLAN_BITS = $bits(group_plan_t);
  localparam int GAP_WIDTH = GROUP_WIDTH + 2;
  localparam int DISTANCE_WIDTH = GAP_WIDTH + 2;
  localparam int GROUP_SLOTS = 2 * MAX_BLOCKS_X;
  // The issue point releases a half block's files two cycles after its last select
  localparam int RELEASE_STAGES = ISSUE_TO_TREE + 2;
  // Width of the issue point's pass counters, four passes per kernel in quad mode
  localparam int PASS_WIDTH = BLEND_INDEX_WIDTH + 2;
  // State codes of the plan, the issue point and the record fetch, as their enums encode them
  localparam logic [1:0] PLAN_IDLE_STATE = 2'd0;
  localparam logic [1:0] PLAN_LOOKUP_STATE = 2'd1;
  localparam logic [1:0] PLAN_DONE_STATE = 2'd3;
  localparam logic [1:0] ISSUE_RUN_STATE = 2'd1;
  localparam logic [1:0] FETCH_IDLE_STATE = 2'd0;

  typedef kernel_tag_t [BLEND_KERNELS-1:0] group_tags_t;

  // Strip and half-block index of a half block
  typedef struct packed {
    logic [STRIP_WIDTH-1:0] strip;
    logic [GROUP_WIDTH-1:0] group;
  } position_t;

  typedef struct packed {
    position_t   position;
    group_tags_t tags;
  } queue_entry_t;

  localparam int ENTRY_BITS = $bits(queue_entry_t);

  // Step to the next half block in plan order
  function automatic position_t next_position(input position_t position,
                                              input logic [GROUP_WIDTH-1:0] groups);
    position_t next;
    if (position.group == groups - 1'b1) begin
      next.strip = position.strip + 1'b1;
      next.group = '0;
    end else begin
      next.strip = position.strip;
      next.group = position.group + 1'b1;
    end
    return next;
  endfunction

  // Count the half blocks from one position to a later one at most two strips on.
  // Any other pair, or a position past the last half block of a strip, gives -1.
  function automatic logic signed [DISTANCE_WIDTH-1:0] distance(
      input position_t from, input position_t to, input logic [GROUP_WIDTH:0] groups);
    logic [STRIP_WIDTH-1:0] strips;
    logic signed [DISTANCE_WIDTH-1:0] result;
    strips = to.strip - from.strip;
    result = $signed(DISTANCE_WIDTH'(to.group)) - $signed(DISTANCE_WIDTH'(from.group));
    if (strips == STRIP_WIDTH'(1)) begin
      result = result + $signed(DISTANCE_WIDTH'(groups));
    end else if (strips == STRIP_WIDTH'(2)) begin
      result = result + $signed(DISTANCE_WIDTH'({groups, 1'b0}));
    end else if (strips != '0) begin
      result = '1;
    end
    if ((result < 0) || ({1'b0, from.group} >= groups) || ({1'b0, to.group} >= groups)) begin
      result = '1;
    end
    return result;
  endfunction

  // Tell whether one position comes before another in plan order
  function automatic logic precedes(input position_t first, input position_t second);
    return (first.strip < second.strip) ||
        ((first.strip == second.strip) && (first.group < second.group));
  endfunction

  // Gabor filter
  job_config_t                            frame_config;
  job_config_t                            job_config;
  logic                                   tile_valid;
  tile_request_t                          tile_request;
  logic                                   tile_response;
  logic                                   write_valid;
  logic          [         ROW_WIDTH-1:0] write_row;
  logic          [    COL_WORD_WIDTH-1:0] write_col_word;
  logic          [   FBUF_DATA_WIDTH-1:0] write_data;
  bmap_request_t                          bmap_request;
  logic                                   bmap_read_valid;
  logic                                   next_valid;
  logic          [KERNEL_INDEX_WIDTH-1:0] next_kernel;
  logic          [   TRANSFORM_WIDTH-1:0] next_transform;
  logic                                   advance;
  logic          [       PIXEL_WIDTH-1:0] pixel;
  logic                                   pixel_foreground;
  logic                                   tree_enable;
  logic                                   norm_enable;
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
      .o_next_valid         (next_valid),
      .o_next_kernel        (next_kernel),
      .o_next_transform     (next_transform),
      .i_next_ready         (1'b0),
      .i_next_loaded        (1'b0),
      .o_advance            (advance),
      .i_coefficients       (i_coefficients),
      .o_assign_valid       (o_assign_valid),
      .o_assign_tag         (o_assign_tag),
      .i_assign_ready       (i_assign_ready),
      .i_assign_file        (i_assign_file),
      .o_release            (o_release),
      .i_file_valid         (i_file_valid),
      .o_read_file          (o_read_file),
      .o_read_odd           (o_read_odd),
      .o_load_wait          (load_wait),
      .o_pixel_valid        (o_pixel_valid),
      .o_pixel              (pixel),
      .o_pixel_foreground   (pixel_foreground),
      .i_credit_return      (i_credit_return),
      .o_odd_valid          (o_odd_valid),
      .o_odd_pixel          (),
      .i_odd_credit_return  (i_odd_credit_return),
      .o_tree_enable        (tree_enable),
      .o_norm_enable        (norm_enable)
  );

  assign o_bmap_address = bmap_request.address;

  // Outputs the properties do not read
  logic unused_signals;
  assign unused_signals = ^{ pixel_foreground,tile_request, write_valid, write_row, write_col_word, write_data,
                            bmap_request.write, bmap_request.write_data, bmap_request.write_mask,
                            next_valid, next_kernel, next_transform, advance, pixel, tree_enable,
                            norm_enable, load_wait};

  // Frame buffer and block map in blend mode, fixed or free frame size
  ngb_formal_gabor_frame #(
      .FRAME_WIDTH (FRAME_WIDTH),
      .FRAME_HEIGHT(FRAME_HEIGHT)
  ) u_frame (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_start             (i_start),
      .i_abort             (i_abort),
      .i_blend             (1'b1),
      .i_busy              (o_busy),
      .i_tile_request_valid(tile_valid),
      .i_bmap_valid        (o_bmap_valid),
      .i_bmap_grant        (i_bmap_grant),
      .i_bmap_write        (bmap_request.write),
      .o_config            (frame_config),
      .o_tile_valid        (tile_response),
      .o_bmap_read_valid   (bmap_read_valid)
  );

  // Take quad mode in reset and while the filter is idle, so that it holds for
  // each job and the first job may run in quad mode. The bounded tasks that
  // need no odd pass keep it clear.
  logic quad_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || (!o_busy && !i_start)) begin
`ifdef NGB_FORMAL_NO_QUAD
      quad_r <= 1'b0;
`else
      quad_r <= i_quad;
`endif
    end
  end

  always_comb begin
    job_config      = frame_config;
    job_config.quad = quad_r;
  end

  // Copy the plan queue with the position and the tags of each half block
  logic                                       plan_push;
  logic                                       plan_pop;
  logic                                       group_take;
  position_t                                  plan_position;
  queue_entry_t                               push_entry;
  logic         [             ENTRY_BITS-1:0] queue_head;
  logic         [$clog2(PLAN_GROUPS + 1)-1:0] queue_count;
  logic                                       queue_empty;
  logic                                       queue_full;
  queue_entry_t                               head_entry;
  group_tags_t                                head_tags;

  assign plan_push = u_gabor.u_plan.push;
  assign plan_pop = u_gabor.u_plan.pop;
  assign group_take = u_gabor.group_take;
  assign plan_position.strip = u_gabor.u_plan.strip_r;
  assign plan_position.group = u_gabor.u_plan.group_r;
  assign push_entry.position = plan_position;
  assign push_entry.tags = u_gabor.u_plan.pending_tags_r;

  ngb_fifo #(
      .WIDTH(ENTRY_BITS),
      .DEPTH(PLAN_GROUPS)
  ) u_tag_queue (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n && !i_start && !i_abort),
      .i_push     (plan_push),
      .i_push_data(push_entry),
      .i_pop      (plan_pop),
      .o_head     (queue_head),
      .o_count    (queue_count),
      .o_empty    (queue_empty),
      .o_full     (queue_full)
  );

  assign head_entry = queue_entry_t'(queue_head);
  assign head_tags  = head_entry.tags;

  // Hold the tags of the half block at the issue point, and whether it still
  // claims its files
  group_tags_t group_tags_r;
  logic        held_r;
  logic        release_now;

  assign release_now = u_gabor.u_issue.release_now != '0;

  always_ff @(posedge i_clk) begin
    if (group_take) begin
      group_tags_r <= head_tags;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || i_abort) begin
      held_r <= 1'b0;
    end else if (group_take) begin
      held_r <= u_gabor.group.foreground;
    end else if (release_now) begin
      held_r <= 1'b0;
    end
  end

  // Check the plan and the issue point agree on the foreground bit of a half block
  logic foreground_disagrees;
  logic pass_outside_group;

  assign foreground_disagrees = u_gabor.u_issue.go && u_gabor.u_issue.has_output &&
      (u_gabor.u_issue.step_group.foreground != u_gabor.u_issue.output_foreground);
  assign pass_outside_group = u_gabor.u_issue.blend_now.pass.valid &&
      u_gabor.u_issue.blend_now.pass.foreground && !u_gabor.u_issue.pass_group.foreground;

  // Carry the tag of each used tree pass to the file select
  logic                          pass_used;
  kernel_tag_t                   pass_tag;
  group_tags_t                   pass_tags;
  logic        [ISSUE_TO_TREE:1] used_r;
  kernel_tag_t                   tag_r     [1:ISSUE_TO_TREE];

  assign pass_used = u_gabor.u_issue.blend_now.pass.valid &&
      u_gabor.u_issue.blend_now.pass.foreground;
  assign pass_tags = (u_gabor.u_issue.go && u_gabor.u_issue.group_first) ? head_tags : group_tags_r;
  assign pass_tag = pass_tags[u_gabor.u_issue.pass_kernel];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      used_r <= '0;
    end else begin
      used_r[1] <= pass_used;
      for (int stage = 2; stage <= ISSUE_TO_TREE; stage++) begin
        used_r[stage] <= used_r[stage-1];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    tag_r[1] <= pass_tag;
    for (int stage = 2; stage <= ISSUE_TO_TREE; stage++) begin
      tag_r[stage] <= tag_r[stage-1];
    end
  end

  // Carry whether each tree pass is odd to the file select. A quad step runs
  // each kernel as even row r, even row r + 1, odd row r, odd row r + 1.
  logic                   pass_odd;
  logic [ISSUE_TO_TREE:1] odd_r;

  assign pass_odd = quad_r && u_gabor.u_issue.pass_index[1];

  always_ff @(posedge i_clk) begin
    odd_r[1] <= pass_odd;
    for (int stage = 2; stage <= ISSUE_TO_TREE; stage++) begin
      odd_r[stage] <= odd_r[stage-1];
    end
  end

  // Read the pool ports through the contract
  logic        [POOL_FILES-1:0][COUNT_WIDTH-1:0] count;
  kernel_tag_t [POOL_FILES-1:0]                  file_tag;
  logic        [POOL_FILES-1:0]                  loaded;
  logic                                          job_blend;
  logic                                          answer_unasked;
  logic                                          answer_outside;
  logic                                          answer_retagged;
  logic                                          answer_full;
  logic                                          assign_outside_job;
  logic                                          release_uncounted;
  logic                                          read_unloaded;
  logic                                          read_outside;
  logic                                          read_used;
  logic                                          read_tag_wrong;
  logic                                          read_half_wrong;

  assign read_used = used_r[ISSUE_TO_TREE];

  ngb_formal_pool_contract #(
      .COUNT_WIDTH(COUNT_WIDTH)
  ) u_contract (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_start             (i_start),
      .i_abort             (i_abort),
      .i_blend             (1'b1),
      .i_assign_valid      (o_assign_valid),
      .i_assign_tag        (o_assign_tag),
      .i_assign_ready      (i_assign_ready),
      .i_assign_file       (i_assign_file),
      .i_release           (o_release),
      .i_file_valid        (i_file_valid),
      .i_read_file         (o_read_file),
      .i_read_used         (read_used),
      .o_count             (count),
      .o_tag               (file_tag),
      .o_loaded            (loaded),
      .o_job_blend         (job_blend),
      .o_answer_unasked    (answer_unasked),
      .o_answer_outside    (answer_outside),
      .o_answer_retagged   (answer_retagged),
      .o_answer_full       (answer_full),
      .o_assign_outside_job(assign_outside_job),
      .o_release_uncounted (release_uncounted),
      .o_read_unloaded     (read_unloaded),
      .o_read_outside      (read_outside)
  );

  // Find the tag of the file the used pass names
  kernel_tag_t read_file_tag;

  always_comb begin
    read_file_tag = '0;
    for (int file = 0; file < POOL_FILES; file++) begin
      if (o_read_file == POOL_INDEX_WIDTH'(file)) begin
        read_file_tag = file_tag[file];
      end
    end
  end

  assign read_tag_wrong = read_used && (read_file_tag != tag_r[ISSUE_TO_TREE]);

  // Check a used pass reads the half of the file that the weight stage sums it in
  assign read_half_wrong = read_used && ((o_read_odd != odd_r[ISSUE_TO_TREE]) ||
                                         (u_gabor.u_issue.o_blend_pass.odd != odd_r[ISSUE_TO_TREE]));

  // Count the kernels below a limit that name a file
  function automatic logic [BLEND_COUNT_WIDTH-1:0] claims(input group_plan_t group,
                                                          input logic [BLEND_COUNT_WIDTH-1:0] limit,
                                                          input logic [POOL_INDEX_WIDTH-1:0] file);
    logic [BLEND_COUNT_WIDTH-1:0] found;
    found = '0;
    for (int kernel = 0; kernel < BLEND_KERNELS; kernel++) begin
      if ((BLEND_COUNT_WIDTH'(kernel) < limit) && (group.files[kernel] == file)) begin
        found = found + 1'b1;
      end
    end
    return found;
  endfunction

  // Check the kernels below a limit name distinct files, each last assigned for the kernel's tag
  function automatic logic group_tagged(input group_plan_t group, input group_tags_t tags,
                                        input logic [BLEND_COUNT_WIDTH-1:0] limit,
                                        input kernel_tag_t [POOL_FILES-1:0] file_tags);
    logic all_tagged;
    all_tagged = 1'b1;
    for (int kernel = 0; kernel < BLEND_KERNELS; kernel++) begin
      if (BLEND_COUNT_WIDTH'(kernel) < limit) begin
        all_tagged &= (group.files[kernel] < POOL_INDEX_WIDTH'(POOL_FILES)) &&
            (file_tags[group.files[kernel]] == tags[kernel]);
        for (int other = kernel + 1; other < BLEND_KERNELS; other++) begin
          if (BLEND_COUNT_WIDTH'(other) < limit) begin
            all_tagged &= group.files[kernel] != group.files[other];
          end
        end
      end
    end
    return all_tagged;
  endfunction

  // Check every file of a group lies in the pool and the kernel count is 1 to 4
  function automatic logic group_inside(input group_plan_t group);
    logic in_pool;
    in_pool = (group.kernels >= BLEND_COUNT_WIDTH'(1)) &&
        (group.kernels <= BLEND_COUNT_WIDTH'(BLEND_KERNELS));
    for (int kernel = 0; kernel < BLEND_KERNELS; kernel++) begin
      in_pool &= group.files[kernel] < POOL_INDEX_WIDTH'(POOL_FILES);
    end
    return in_pool;
  endfunction

  // Check the kernels below a limit are loaded
  function automatic logic group_loaded(input group_plan_t group,
                                        input logic [BLEND_COUNT_WIDTH-1:0] limit,
                                        input logic [POOL_FILES-1:0] files_loaded);
    logic all_loaded;
    all_loaded = 1'b1;
    for (int kernel = 0; kernel < BLEND_KERNELS; kernel++) begin
      if (BLEND_COUNT_WIDTH'(kernel) < limit) begin
        all_loaded &= files_loaded[group.files[kernel]];
      end
    end
    return all_loaded;
  endfunction

  // Check the tags below a limit are distinct
  function automatic logic tags_distinct(input group_tags_t tags,
                                         input logic [BLEND_COUNT_WIDTH-1:0] limit);
    logic distinct;
    distinct = 1'b1;
    for (int kernel = 0; kernel < BLEND_KERNELS; kernel++) begin
      for (int other = kernel + 1; other < BLEND_KERNELS; other++) begin
        if (BLEND_COUNT_WIDTH'(other) < limit) begin
          distinct &= tags[kernel] != tags[other];
        end
      end
    end
    return distinct;
  endfunction

  // Count the filter's claims on each file
  // A claim is a kernel assigned to the half block being planned, a kernel of a
  // foreground half block in the queue, a kernel of the held half block at the
  // issue point, or a release on its way to the bank.
  group_plan_t                                            pending;
  logic                                                   planning;
  logic         [BLEND_COUNT_WIDTH-1:0]                   assigned_kernels;
  group_plan_t                                            group;
  group_plan_t  [      PLAN_GROUPS-1:0]                   queued;
  logic         [      PLAN_GROUPS-1:0][   GAP_WIDTH-1:0] queued_gap;
  queue_entry_t [      PLAN_GROUPS-1:0]                   queued_entries;
  group_tags_t  [      PLAN_GROUPS-1:0]                   queued_tags;
  logic         [      PLAN_GROUPS-1:0]                   queued_valid;
  logic         [       POOL_FILES-1:0][HOLDER_WIDTH-1:0] holders;
  logic         [       POOL_FILES-1:0]                   in_group;
  logic         [      ISSUE_TO_TREE:1][  POOL_FILES-1:0] released_by;

  assign pending = u_gabor.u_plan.pending_r;
  assign planning = u_gabor.u_plan.o_assign_valid;
  assign assigned_kernels = BLEND_COUNT_WIDTH'(u_gabor.u_plan.assign_index_r);
  assign group = u_gabor.u_issue.group_r;

  for (genvar slot = 0; slot < PLAN_GROUPS; slot++) begin : g_queued
    assign queued[slot] = group_plan_t'(u_gabor.u_plan.u_groups.storage_r[slot][PLAN_BITS-1:0]);
    assign queued_gap[slot] = u_gabor.u_plan.u_groups.storage_r[slot][PLAN_BITS+:GAP_WIDTH];
    assign queued_entries[slot] = queue_entry_t'(u_tag_queue.storage_r[slot]);
    assign queued_tags[slot] = queued_entries[slot].tags;
    assign queued_valid[slot] = (32'(u_gabor.u_plan.u_groups.count_r) == PLAN_GROUPS) ||
        ((u_gabor.u_plan.u_groups.count_r != '0) &&
         (32'(u_gabor.u_plan.u_groups.read_pointer_r) == slot));
  end

  always_comb begin
    for (int file = 0; file < POOL_FILES; file++) begin
      holders[file] = '0;
      if (planning) begin
        holders[file] += HOLDER_WIDTH'(claims(pending, assigned_kernels, POOL_INDEX_WIDTH'(file)));
      end
      for (int slot = 0; slot < PLAN_GROUPS; slot++) begin
        if (queued_valid[slot] && queued[slot].foreground) begin
          holders[file] +=
              HOLDER_WIDTH'(claims(queued[slot], queued[slot].kernels, POOL_INDEX_WIDTH'(file)));
        end
      end
      in_group[file] = held_r && (claims(group, group.kernels, POOL_INDEX_WIDTH'(file)) != '0);
      if (held_r) begin
        holders[file] += HOLDER_WIDTH'(claims(group, group.kernels, POOL_INDEX_WIDTH'(file)));
      end
      for (int stage = 1; stage <= RELEASE_STAGES; stage++) begin
        holders[file] += HOLDER_WIDTH'(u_gabor.u_issue.release_r[stage][file]);
      end
    end
  end

  // Releases that a pass at each stage has met on its way
  assign released_by[1] = u_gabor.u_issue.release_r[1];

  for (genvar stage = 2; stage <= ISSUE_TO_TREE; stage++) begin : g_released_by
    assign released_by[stage] = released_by[stage-1] | u_gabor.u_issue.release_r[stage];
  end

  // Tell whether the issue point runs and whether it is inside a half block
  logic issue_running;
  logic holding;
  logic mid_group;

  assign holding = u_gabor.u_issue.holding;
  assign issue_running = u_gabor.u_issue.state_r == ISSUE_RUN_STATE;
  assign mid_group = issue_running && u_gabor.u_issue.has_output &&
      ((u_gabor.u_issue.output_column[GROUP_SHIFT-1:0] != '0) || holding);

  // Find the half block the issue point takes next
  logic      [GROUP_WIDTH-1:0] issue_group;
  position_t                   issue_position;
  position_t                   issue_next;
  logic      [PLAN_GROUPS-1:0] queued_placed;

  assign issue_group = GROUP_WIDTH'(u_gabor.u_issue.output_column >> GROUP_SHIFT);
  assign issue_position.strip = u_gabor.u_issue.strip_r;
  assign issue_position.group = u_gabor.u_issue.has_output ? issue_group : '0;

  // Step past the half block the issue point is inside
  always_comb begin
    issue_next = issue_position;
    if (mid_group) begin
      issue_next = next_position(issue_position, u_gabor.u_plan.groups);
    end
  end

  // Count the half blocks of a strip, 32 at the widest frame, where the planner's count wraps to 0
  logic [GROUP_WIDTH:0] frame_groups;

  assign frame_groups = job_config.width[SIZE_WIDTH-1:GROUP_SHIFT];

  // Place the plan past the last queued half block and the background ones after it
  logic      [GAP_WIDTH-1:0] tail;
  logic      [GAP_WIDTH-1:0] head_taken;
  logic                      plan_placed;
  position_t                 last_queued;
  logic                      tail_from_queue;

  assign tail = u_gabor.u_plan.tail_r;
  assign head_taken = u_gabor.u_plan.head_taken_r;

  always_comb begin
    last_queued = issue_next;
    tail_from_queue = 1'b0;
    for (int slot = 0; slot < PLAN_GROUPS; slot++) begin
      if (queued_valid[slot] &&
          ((32'(u_gabor.u_plan.u_groups.count_r) == 1) ||
           (32'(u_gabor.u_plan.u_groups.read_pointer_r) != slot))) begin
        last_queued = queued_entries[slot].position;
        tail_from_queue = 1'b1;
      end
    end
    plan_placed = distance(last_queued, plan_position, frame_groups) ==
        $signed(DISTANCE_WIDTH'(tail) + DISTANCE_WIDTH'(tail_from_queue));
  end

  // Place each queued half block in plan order after the issue point and the
  // background half blocks before it, the queue holds two
  always_comb begin
    for (int slot = 0; slot < PLAN_GROUPS; slot++) begin
      if (32'(u_gabor.u_plan.u_groups.read_pointer_r) == slot) begin
        queued_placed[slot] = (head_taken <= queued_gap[slot]) &&
            (distance(issue_next, queued_entries[slot].position, frame_groups) ==
             $signed(DISTANCE_WIDTH'(queued_gap[slot] - head_taken)));
      end else begin
        queued_placed[slot] = distance(queued_entries[1-slot].position,
                                       queued_entries[slot].position, frame_groups) ==
            $signed(DISTANCE_WIDTH'(queued_gap[slot]) + DISTANCE_WIDTH'(1));
      end
    end
  end

  // Read the record buffer entry of each half block the filter holds
  logic                   records_read_valid;
  logic                   fetch_running;
  logic [STRIP_WIDTH-1:0] fetched;
  logic [PLAN_GROUPS-1:0] queued_record_wrong;
  logic                   pending_record_wrong;
  logic                   group_record_wrong;

  assign records_read_valid = bmap_read_valid && !u_gabor.bmap_read_prenorm_r;
  assign fetch_running = u_gabor.u_records.fetch_state_r != FETCH_IDLE_STATE;
  assign fetched = u_gabor.u_records.fetched_r;

  always_comb begin
    for (int slot = 0; slot < PLAN_GROUPS; slot++) begin
      queued_record_wrong[slot] = queued_valid[slot] &&
          ((queued[slot].foreground !=
            u_gabor.u_records.choice_r[queued_entries[slot].position.strip[0]][
                queued_entries[slot].position.group[GROUP_WIDTH-1:1]].foreground) ||
           (queued_entries[slot].position.strip >= fetched) ||
           (queued_entries[slot].position.strip < u_gabor.u_issue.strip_r));
    end
  end

  // Check every half block from the issue point to the plan that the queue
  // does not hold is background in the record buffers
  logic background_wrong;

  always_comb begin
    background_wrong = 1'b0;
    for (int strip_step = 0; strip_step < 2; strip_step++) begin
      for (int slot = 0; slot < GROUP_SLOTS; slot++) begin
        position_t place;
        logic      counted;
        place.strip = u_gabor.u_issue.strip_r + STRIP_WIDTH'(strip_step);
        place.group = GROUP_WIDTH'(slot);
        counted = issue_running && ({1'b0, place.group} < frame_groups) &&
            !precedes(place, issue_next) && precedes(place, plan_position);
        for (int entry = 0; entry < PLAN_GROUPS; entry++) begin
          counted &= !(queued_valid[entry] && (queued_entries[entry].position == place));
        end
        background_wrong |= counted &&
            (u_gabor.u_records.choice_r[place.strip[0]][place.group[GROUP_WIDTH-1:1]].foreground ||
             (place.strip >= fetched));
      end
    end
  end

  assign pending_record_wrong = planning &&
      (!u_gabor.u_records.choice_r[plan_position.strip[0]][
          plan_position.group[GROUP_WIDTH-1:1]].foreground ||
       (plan_position.strip >= fetched));
  assign group_record_wrong = mid_group &&
      ((group.foreground != u_gabor.u_records.o_lookup_foreground[LOOKUP_OUTPUT]) ||
       (u_gabor.u_issue.strip_r >= fetched));

  // Check each file's count equals the filter's claims, and is zero while the filter is idle
  logic [POOL_FILES-1:0] miscounted;
  logic                  counted_when_idle;

  always_comb begin
    for (int file = 0; file < POOL_FILES; file++) begin
      miscounted[file] = HOLDER_WIDTH'(count[file]) != holders[file];
    end
  end

  assign counted_when_idle = !u_gabor.u_issue.o_busy && (count != '0);

  // Check a half block's files are released RELEASE_STAGES cycles after its last pass
  logic [    POOL_FILES-1:0] claim_end_now;
  logic [    POOL_FILES-1:0] claim_end_r         [1:RELEASE_STAGES];
  logic                      release_untimely;
  logic [RELEASE_STAGES-1:1] release_stage_wrong;

  assign claim_end_now = (held_r && u_gabor.u_issue.final_pass &&
                          (u_gabor.u_issue.output_column[GROUP_SHIFT-1:0] ==
                           GROUP_SHIFT'(GROUP_STEPS - 1))) ? in_group : '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      for (int stage = 1; stage <= RELEASE_STAGES; stage++) begin
        claim_end_r[stage] <= '0;
      end
    end else begin
      claim_end_r[1] <= claim_end_now;
      for (int stage = 2; stage <= RELEASE_STAGES; stage++) begin
        claim_end_r[stage] <= claim_end_r[stage-1];
      end
    end
  end

  assign release_untimely = o_release != claim_end_r[RELEASE_STAGES];

  always_comb begin
    for (int stage = 1; stage < RELEASE_STAGES; stage++) begin
      release_stage_wrong[stage] = claim_end_r[stage] != u_gabor.u_issue.release_r[stage];
    end
  end

  // Helper invariants, one bit each, true when one fails
  localparam int HELPERS = 27;

  logic [    HELPERS-1:0] helper_failures;
  logic [ISSUE_TO_TREE:1] stage_failures;
  logic [PLAN_GROUPS-1:0] queued_wrong;
  logic [ISSUE_TO_TREE:1] pipeline_wrong;

  always_comb begin
    for (int slot = 0; slot < PLAN_GROUPS; slot++) begin
      queued_wrong[slot] = queued_valid[slot] &&
          (!group_inside(queued[slot]) ||
           (queued[slot].foreground &&
            !group_tagged(queued[slot], queued_tags[slot], queued[slot].kernels, file_tag)));
    end
    for (int stage = 1; stage <= ISSUE_TO_TREE; stage++) begin
      pipeline_wrong[stage] = (u_gabor.u_issue.blend_r[stage].file >=
                               POOL_INDEX_WIDTH'(POOL_FILES)) ||
          (u_gabor.u_issue.blend_r[stage].pass.valid && !u_gabor.u_issue.event_r[stage].valid) ||
          (!u_gabor.u_issue.o_busy && u_gabor.u_issue.event_r[stage].valid);
    end
  end

  always_comb begin
    helper_failures = '0;
    // The releases in flight are those of the ended claims
    helper_failures[0] = release_stage_wrong != '0;
    // The queue and its copy agree, and each queued half block is well formed
    helper_failures[1] = (u_tag_queue.count_r != u_gabor.u_plan.u_groups.count_r) ||
        (u_tag_queue.read_pointer_r != u_gabor.u_plan.u_groups.read_pointer_r) ||
        (u_tag_queue.write_pointer_r != u_gabor.u_plan.u_groups.write_pointer_r);
    helper_failures[2] = (32'(u_gabor.u_plan.u_groups.count_r) > PLAN_GROUPS) ||
        (u_gabor.u_plan.u_groups.write_pointer_r != (u_gabor.u_plan.u_groups.read_pointer_r ^
                                                     (u_gabor.u_plan.u_groups.count_r == 2'd1)));
    helper_failures[3] = queued_wrong != '0;
    // The half block being planned is foreground and well formed
    helper_failures[4] = planning &&
        (!pending.foreground || !group_inside(pending) || (assigned_kernels >= pending.kernels) ||
         !tags_distinct(u_gabor.u_plan.pending_tags_r, pending.kernels) ||
         !group_tagged(pending, u_gabor.u_plan.pending_tags_r, assigned_kernels, file_tag) ||
         u_gabor.u_plan.u_groups.o_full);
    helper_failures[5] = (u_gabor.u_plan.state_r != PLAN_IDLE_STATE) && !job_blend;
    // The held half block is foreground, tagged and loaded
    helper_failures[6] = held_r &&
        (!group.foreground || !group_tagged(group, group_tags_r, group.kernels, file_tag) ||
         !group_loaded(group, group.kernels, u_contract.loaded_r));
    helper_failures[7] = !group_inside(group) && (group != '0);
    // Inside a half block the issue point holds its plan, claimed when foreground
    helper_failures[8] = (mid_group && (!group_inside(group) || (held_r != group.foreground))) ||
        (held_r && !mid_group);
    // A held step keeps its passes, output and release
    helper_failures[9] = holding && !issue_running;
    helper_failures[10] = holding && (u_gabor.u_issue.pass_r > u_gabor.u_issue.final_pass_r);
    helper_failures[11] = holding && (u_gabor.u_issue.final_pass_r !=
                                      (!(u_gabor.u_issue.info_r.output_valid &&
                                         u_gabor.u_issue.info_r.foreground) ? PASS_WIDTH'(1) :
                                       quad_r ? PASS_WIDTH'({group.kernels, 2'b00} - 1'b1) :
                                       PASS_WIDTH'({group.kernels, 1'b0} - 1'b1)));
    helper_failures[12] = holding && (u_gabor.u_issue.info_r.output_valid !=
                                      u_gabor.u_issue.has_output);
    helper_failures[13] = holding && (u_gabor.u_issue.group_end_r !=
                                      (u_gabor.u_issue.group_end &&
                                       u_gabor.u_issue.info_r.foreground));
    // Nothing is in flight while the issue point is idle, and every select names a pool file
    helper_failures[14] = (pipeline_wrong != '0) || (u_gabor.u_issue.state_r == 2'd3) ||
        (!u_gabor.u_issue.o_busy && (released_by[ISSUE_TO_TREE] != '0)) ||
        (!u_gabor.u_issue.o_busy && (u_gabor.u_issue.release_r[RELEASE_STAGES-1] != '0)) ||
        (!u_gabor.u_issue.o_busy && (u_gabor.u_issue.release_r[RELEASE_STAGES] != '0));
    helper_failures[15] = stage_failures != '0;
    // Records reach the buffer only during a fetch or right after a start or abort, and
    // fetches stay inside the frame
    helper_failures[16] = (records_read_valid && !fetch_running && (fetched != '0)) ||
        (fetch_running && (fetched >= u_gabor.u_issue.strips));
    helper_failures[17] = u_gabor.bmap_waiting_r && !u_gabor.bmap_waiting_prenorm_r &&
        !u_gabor.records_bmap_valid;
    // The issue point stays inside the frame, and the fetch runs at most one strip ahead of it
    helper_failures[18] = issue_running &&
        ((u_gabor.u_issue.step_r > u_gabor.u_issue.last_step) ||
         (u_gabor.u_issue.strip_r >= u_gabor.u_issue.strips) ||
         (fetched > u_gabor.u_issue.strips) ||
         ({1'b0, fetched} > {1'b0, u_gabor.u_issue.strip_r} + 9'd2) ||
         (fetch_running && ({1'b0, fetched} > {1'b0, u_gabor.u_issue.strip_r} + 9'd1)));
    // Queued half blocks follow the issue point in plan order, and the plan follows them
    helper_failures[19] = issue_running && ((queued_valid & ~queued_placed) != '0);
    helper_failures[20] = issue_running &&
        ((u_gabor.u_plan.state_r == PLAN_IDLE_STATE) || !plan_placed ||
         ((u_gabor.u_plan.state_r == PLAN_DONE_STATE) ?
          ((plan_position.strip != u_gabor.u_plan.strips) || (plan_position.group != '0)) :
          (plan_position.strip >= u_gabor.u_plan.strips)));
    helper_failures[21] = !issue_running &&
        ((u_gabor.u_plan.u_groups.count_r != '0) || held_r || (tail != '0) ||
         (u_gabor.u_plan.state_r == PLAN_LOOKUP_STATE) || planning);
    // Each half block the filter holds has the foreground bit of its buffered record
    helper_failures[22] = (queued_record_wrong != '0) || pending_record_wrong ||
        group_record_wrong || background_wrong;
    // A held step keeps the foreground bit of its half block
    helper_failures[23] = holding && u_gabor.u_issue.info_r.output_valid &&
        (u_gabor.u_issue.info_r.foreground != group.foreground);
    // Background half blocks are taken of the head's count only while a plan is queued
    helper_failures[24] = u_gabor.u_plan.u_groups.o_empty ? (head_taken != '0) :
        (head_taken > u_gabor.u_plan.head_entry.gap);
    // The plan has looked up only half blocks of fetched strips
    helper_failures[25] = issue_running && (plan_position.strip >= fetched) &&
        !((plan_position.strip == fetched) && (plan_position.group == '0));
    // A held step runs its odd passes exactly in a foreground step of a quad job
    helper_failures[26] = holding &&
        (u_gabor.u_issue.info_r.quad != (quad_r && u_gabor.u_issue.info_r.foreground));
  end

  // A used pass names a loaded pool file of its tag, and a claim keeps it counted
  logic [ISSUE_TO_TREE:1][POOL_INDEX_WIDTH-1:0] stage_file;

  always_comb begin
    for (int stage = 1; stage <= ISSUE_TO_TREE; stage++) begin
      stage_file[stage] = u_gabor.u_issue.blend_r[stage].file;
    end
  end

  always_comb begin
    for (int stage = 1; stage <= ISSUE_TO_TREE; stage++) begin
      stage_failures[stage] = used_r[stage] &&
          (!u_gabor.u_issue.blend_r[stage].pass.valid ||
           !u_gabor.u_issue.blend_r[stage].pass.foreground ||
           (stage_file[stage] >= POOL_INDEX_WIDTH'(POOL_FILES)) ||
           (file_tag[stage_file[stage]] != tag_r[stage]) ||
           !u_contract.loaded_r[stage_file[stage]] ||
           !(in_group[stage_file[stage]] || released_by[stage][stage_file[stage]]) ||
           (u_gabor.u_issue.event_r[stage].odd != odd_r[stage]) ||
           (u_gabor.u_issue.blend_r[stage].pass.odd != odd_r[stage]));
    end
  end

`ifdef FORMAL
  // Start in reset
  ngb_formal_reset u_reset (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  // Assume the bank rules, which the bank half proves
  always_comb begin
    if (i_rst_n) begin
      assume (!answer_unasked);
      assume (!answer_outside);
      assume (!answer_retagged);
      assume (!answer_full);
    end
  end

  // The bounded tasks of the deliberate test bugs leave out one group of
  // properties each, so that each step of the search stays short.
`ifndef NGB_FORMAL_NO_POOL_RULES
  // Prove the filter rules, which the bank half assumes or the bank checks
  assert property (@(posedge i_clk) !i_rst_n || !assign_outside_job);
  assert property (@(posedge i_clk) !i_rst_n || !release_uncounted);
  assert property (@(posedge i_clk) !i_rst_n || !read_unloaded);
  assert property (@(posedge i_clk) !i_rst_n || !read_outside);

  // Prove every used pass names a file last assigned for its kernel's tag
  assert property (@(posedge i_clk) !i_rst_n || !read_tag_wrong);

  // Prove every used pass reads the half of its own pass, odd or even
  assert property (@(posedge i_clk) !i_rst_n || !read_half_wrong);
`endif

`ifndef NGB_FORMAL_NO_FOREGROUND
  // Prove the plan and the issue point agree on every half block's foreground bit
  assert property (@(posedge i_clk) !i_rst_n || !foreground_disagrees);
  assert property (@(posedge i_clk) !i_rst_n || !pass_outside_group);
`endif

`ifndef NGB_FORMAL_NO_HELPERS
  // Prove every claim is counted once and released on time, and no count outlasts the job
  assert property (@(posedge i_clk) !i_rst_n || (miscounted == '0));
  assert property (@(posedge i_clk) !i_rst_n || !counted_when_idle);
  assert property (@(posedge i_clk) !i_rst_n || !release_untimely);

  // Prove the helper invariants, which close the induction
  for (genvar helper = 0; helper < HELPERS; helper++) begin : g_helper
    assert property (@(posedge i_clk) !i_rst_n || !helper_failures[helper]);
  end
`endif

  // Show a foreground column step with an output issued, and its first pass at the file select
  cover property (@(posedge i_clk) i_rst_n && u_gabor.u_issue.go &&
                 u_gabor.u_issue.output_foreground);
  cover property (@(posedge i_clk) i_rst_n && read_used);
`else
  // The one-expression form serves the proof only
  logic unused_proof_signals;
  assign unused_proof_signals = ^{job_blend, queue_empty, queue_full, queue_count};

  // Count property failures and the cycles that exercise each property
  `include "ngb_formal_checks.svh"
  `NGB_FORMAL_CHECK_COUNTER(12)

  initial begin
    u_checks.name[0]  = "assign only in a blend job";
    u_checks.name[1]  = "release only a counted file";
    u_checks.name[2]  = "used pass reads a counted file seen valid";
    u_checks.name[3]  = "file select inside the pool";
    u_checks.name[4]  = "used pass reads a file of its kernel's tag";
    u_checks.name[5]  = "bank answers by the contract";
    u_checks.name[6]  = "helper invariants";
    u_checks.name[7]  = "plan and issue point agree on the foreground";
    u_checks.name[8]  = "count equals the filter's claims";
    u_checks.name[9]  = "no count while the filter is idle";
    u_checks.name[10] = "release due cycles after the last pass";
    u_checks.name[11] = "used pass reads the half of its pass";
  end

  // Mark the cycles in which each antecedent holds
  assign check_triggered[0]  = o_assign_valid;
  assign check_triggered[1]  = o_release != '0;
  assign check_triggered[2]  = read_used;
  assign check_triggered[3]  = read_used;
  assign check_triggered[4]  = read_used;
  assign check_triggered[5]  = i_assign_ready;
  assign check_triggered[6]  = u_gabor.u_issue.o_busy;
  assign check_triggered[7]  = u_gabor.u_issue.go && u_gabor.u_issue.has_output;
  assign check_triggered[8]  = u_gabor.u_issue.o_busy;
  assign check_triggered[9]  = !u_gabor.u_issue.o_busy;
  assign check_triggered[10] = (o_release != '0) || (claim_end_r[RELEASE_STAGES] != '0);
  assign check_triggered[11] = read_used && odd_r[ISSUE_TO_TREE];

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !assign_outside_job)
  else begin
    u_checks.count_failure(0);
    $display("ngb_formal_gabor_tag: assignment outside a blend job");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !release_uncounted)
  else begin
    u_checks.count_failure(1);
    $display("ngb_formal_gabor_tag: release %b of a file with a zero count", o_release);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !read_unloaded)
  else begin
    u_checks.count_failure(2);
    $display("ngb_formal_gabor_tag: used pass reads file %0d, not counted or not loaded",
             o_read_file);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !read_outside)
  else begin
    u_checks.count_failure(3);
    $display("ngb_formal_gabor_tag: file select %0d outside the pool", o_read_file);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !read_tag_wrong)
  else begin
    u_checks.count_failure(4);
    $display("ngb_formal_gabor_tag: used pass reads file %0d of tag %h, its kernel's tag is %h",
             o_read_file, read_file_tag, tag_r[ISSUE_TO_TREE]);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !read_half_wrong)
  else begin
    u_checks.count_failure(11);
    $display(
        "ngb_formal_gabor_tag: used pass of odd flag %b reads half %b, the stage sums it as %b",
        odd_r[ISSUE_TO_TREE], o_read_odd, u_gabor.u_issue.o_blend_pass.odd);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !answer_unasked && !answer_outside && !answer_retagged && !answer_full)
  else begin
    u_checks.count_failure(5);
    $display("ngb_formal_gabor_tag: bank answer breaks the contract, %b", {
             answer_unasked, answer_outside, answer_retagged, answer_full});
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !foreground_disagrees && !pass_outside_group)
  else begin
    u_checks.count_failure(7);
    $display("ngb_formal_gabor_tag: plan and issue point disagree on the foreground, %b", {
             foreground_disagrees, pass_outside_group});
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) miscounted == '0)
  else begin
    u_checks.count_failure(8);
    $display("ngb_formal_gabor_tag: counts %h differ from the filter's claims in files %b", count,
             miscounted);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !counted_when_idle)
  else begin
    u_checks.count_failure(9);
    $display("ngb_formal_gabor_tag: counts %h while the filter is idle", count);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !release_untimely)
  else begin
    u_checks.count_failure(10);
    $display("ngb_formal_gabor_tag: release %b, the last passes %0d cycles ago claimed %b",
             o_release, RELEASE_STAGES, claim_end_r[RELEASE_STAGES]);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) helper_failures == '0)
  else begin
    u_checks.count_failure(6);
    $display("ngb_formal_gabor_tag: helper invariants %b fail, stages %b", helper_failures,
             stage_failures);
  end
`endif

endmodule
