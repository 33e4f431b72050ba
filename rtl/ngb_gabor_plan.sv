// Pass 3 blend kernel planning
module ngb_gabor_plan
  import ngb_pkg::*;
  import ngb_gabor_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_start,
    input  logic                                 i_abort,
    input  logic                                 i_blend,
    input  logic                                 i_busy,
    // Only the block count of the width and the strip count of the height are used
    // verilator lint_off UNUSEDSIGNAL
    input  logic          [      SIZE_WIDTH-1:0] i_width,
    input  logic          [      SIZE_WIDTH-1:0] i_height,
    // verilator lint_on UNUSEDSIGNAL
    // Record lookups
    output logic          [     STRIP_WIDTH-1:0] o_plan_strip,
    input  logic                                 i_plan_ready,
    output logic          [ BLOCK_COL_WIDTH-1:0] o_plan_block,
    output logic          [ BLOCK_COL_WIDTH-1:0] o_plan_side_block,
    output logic                                 o_plan_side_inside,
    input  block_kernel_t [    BLEND_BLOCKS-1:0] i_plan_kernels,
    // Coefficient-file pool
    output logic                                 o_assign_valid,
    output kernel_tag_t                          o_assign_tag,
    input  logic                                 i_assign_ready,
    input  logic          [POOL_INDEX_WIDTH-1:0] i_assign_file,
    // Planned half blocks for the issue point
    output logic                                 o_group_valid,
    output group_plan_t                          o_group,
    input  logic                                 i_group_take
);

  localparam int GROUP_WIDTH = BLOCK_COL_WIDTH + 1;
  localparam int FIFO_COUNT_WIDTH = $clog2(PLAN_GROUPS + 1);
  localparam int BIN_DIFFERENCE_WIDTH = ORIENT_BIN_WIDTH + 1;
  localparam int SIGN_LIMIT = ORIENT_BINS / 2;
  // Background half blocks queued ahead of a plan, two strips of them at most
  localparam int GAP_WIDTH = GROUP_WIDTH + 2;
  localparam logic [GAP_WIDTH-1:0] GAP_MAX = '1;

  // Foreground plan with the background half blocks that precede it
  typedef struct packed {
    logic [GAP_WIDTH-1:0] gap;
    group_plan_t          plan;
  } queue_entry_t;

  localparam int ENTRY_BITS = $bits(queue_entry_t);

  // Negate a term whose bin lies more than 8 bins from the own bin
  function automatic logic sign_flips(input logic [ORIENT_BIN_WIDTH-1:0] bin,
                                      input logic [ORIENT_BIN_WIDTH-1:0] own_bin);
    logic signed [BIN_DIFFERENCE_WIDTH-1:0] difference;
    difference = $signed({1'b0, bin}) - $signed({1'b0, own_bin});
    return (difference > $signed(
        BIN_DIFFERENCE_WIDTH'(SIGN_LIMIT)
    )) || (difference < -$signed(
        BIN_DIFFERENCE_WIDTH'(SIGN_LIMIT)
    ));
  endfunction

  typedef enum logic [1:0] {
    PLAN_IDLE,
    PLAN_LOOKUP,
    PLAN_ASSIGN,
    PLAN_DONE
  } plan_state_e;

  plan_state_e                          state_r;
  logic         [      STRIP_WIDTH-1:0] strip_r;
  logic         [      GROUP_WIDTH-1:0] group_r;
  logic         [BLEND_INDEX_WIDTH-1:0] assign_index_r;
  logic         [      STRIP_WIDTH-1:0] strips;
  logic         [      GROUP_WIDTH-1:0] groups;
  logic                                 group_last;
  logic                                 strip_last;
  logic                                 right_half;
  logic                                 lookup;
  logic                                 advance;

  // Kernel set of the half block being looked up
  kernel_tag_t  [     BLEND_BLOCKS-1:0] tags;
  logic         [     BLEND_BLOCKS-1:0] present;
  logic         [     BLEND_BLOCKS-1:0] fresh;
  logic         [     BLEND_BLOCKS-1:0] block_negate;
  group_plan_t                          found;
  kernel_tag_t  [    BLEND_KERNELS-1:0] found_tags;

  // Half block being assigned
  group_plan_t                          pending_r;
  kernel_tag_t  [    BLEND_KERNELS-1:0] pending_tags_r;
  group_plan_t                          push_plan;
  logic                                 push;
  logic                                 push_background;

  // Queue of foreground plans, background half blocks counted between them
  // The queue count is not needed, full and empty are
  // verilator lint_off UNUSEDSIGNAL
  logic         [ FIFO_COUNT_WIDTH-1:0] fifo_count;
  // verilator lint_on UNUSEDSIGNAL
  logic                                 fifo_empty;
  logic                                 fifo_full;
  logic         [       ENTRY_BITS-1:0] fifo_head;
  queue_entry_t                         head_entry;
  queue_entry_t                         push_entry;
  group_plan_t                          background_plan;
  logic         [        GAP_WIDTH-1:0] tail_r;
  logic         [        GAP_WIDTH-1:0] tail_after_take;
  logic         [        GAP_WIDTH-1:0] head_taken_r;
  logic                                 offer_background;
  logic                                 take_tail;
  logic                                 take_head_gap;
  logic                                 pop;

  assign strips = i_height[SIZE_WIDTH-1:1];
  assign groups = GROUP_WIDTH'(i_width[SIZE_WIDTH-1:GROUP_SHIFT]);
  assign group_last = (group_r == groups - 1'b1);
  assign strip_last = (strip_r == strips - 1'b1);
  assign right_half = group_r[0];

  // Name the own block and the horizontal neighbour on the half block's side
  assign o_plan_strip = strip_r;
  assign o_plan_block = group_r[GROUP_WIDTH-1:1];
  assign o_plan_side_block = right_half ? o_plan_block + 1'b1 : o_plan_block - 1'b1;
  assign o_plan_side_inside = right_half ? !group_last : (o_plan_block != '0);

  // Give a missing or background neighbour the own kernel
  always_comb begin
    for (int block = 0; block < BLEND_BLOCKS; block++) begin
      present[block] = i_plan_kernels[block].foreground;
      tags[block].kernel = i_plan_kernels[block].kernel;
      tags[block].transform = i_plan_kernels[block].transform;
      if (!present[block]) begin
        tags[block].kernel = i_plan_kernels[BLEND_OWN].kernel;
        tags[block].transform = i_plan_kernels[BLEND_OWN].transform;
      end
    end
  end

  // Compare each block's bin with the own bin, equal for a missing neighbour
  always_comb begin
    for (int block = 0; block < BLEND_BLOCKS; block++) begin
      block_negate[block] = sign_flips(bin_of_kernel(tags[block]), bin_of_kernel(tags[BLEND_OWN]));
    end
  end

  // Keep each kernel once, in block order, with the blocks that share it
  assign fresh[BLEND_OWN] = 1'b1;
  assign fresh[BLEND_HORIZONTAL] = (tags[BLEND_HORIZONTAL] != tags[BLEND_OWN]);
  assign fresh[BLEND_VERTICAL] = (tags[BLEND_VERTICAL] != tags[BLEND_OWN]) &&
      (tags[BLEND_VERTICAL] != tags[BLEND_HORIZONTAL]);
  assign fresh[BLEND_DIAGONAL] = (tags[BLEND_DIAGONAL] != tags[BLEND_OWN]) &&
      (tags[BLEND_DIAGONAL] != tags[BLEND_HORIZONTAL]) &&
      (tags[BLEND_DIAGONAL] != tags[BLEND_VERTICAL]);

  always_comb begin
    logic [BLEND_COUNT_WIDTH-1:0] count;
    found = '0;
    found_tags = '0;
    count = '0;
    found.foreground = i_plan_kernels[BLEND_OWN].foreground;
    for (int block = 0; block < BLEND_BLOCKS; block++) begin
      if (fresh[block]) begin
        found_tags[count[BLEND_INDEX_WIDTH-1:0]]   = tags[block];
        found.negate[count[BLEND_INDEX_WIDTH-1:0]] = block_negate[block];
        for (int other = block; other < BLEND_BLOCKS; other++) begin
          found.blocks[count[BLEND_INDEX_WIDTH-1:0]][other] = (tags[other] == tags[block]);
        end
        count = count + 1'b1;
      end
    end
    found.kernels = found.foreground ? count : BLEND_COUNT_WIDTH'(1);
    if (!found.foreground) begin
      found.blocks = '0;
      found.blocks[0] = '1;
      found.negate = '0;
    end
  end

  // Look up a half block when the records are in and the queue has room.
  // Background half blocks take no queue entry, so the lead counts foreground
  // half blocks only.
  assign lookup = (state_r == PLAN_LOOKUP) && i_plan_ready && !fifo_full && (tail_r != GAP_MAX);
  assign o_assign_valid = (state_r == PLAN_ASSIGN);
  assign o_assign_tag = pending_tags_r[assign_index_r];

  always_comb begin
    push = 1'b0;
    push_background = 1'b0;
    push_plan = pending_r;
    advance = 1'b0;
    if (lookup && !found.foreground) begin
      push_background = 1'b1;
      push_plan = found;
      advance = 1'b1;
    end else if (o_assign_valid && i_assign_ready &&
                 (BLEND_COUNT_WIDTH'(assign_index_r) == pending_r.kernels - 1'b1)) begin
      push = 1'b1;
      push_plan.files[assign_index_r] = i_assign_file;
      advance = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= PLAN_IDLE;
      strip_r        <= '0;
      group_r        <= '0;
      assign_index_r <= '0;
    end else if (i_start) begin
      state_r        <= i_blend ? PLAN_LOOKUP : PLAN_IDLE;
      strip_r        <= '0;
      group_r        <= '0;
      assign_index_r <= '0;
    end else if (i_abort || !i_busy) begin
      state_r <= PLAN_IDLE;
    end else begin
      case (state_r)
        PLAN_LOOKUP: begin
          if (lookup && found.foreground) begin
            state_r        <= PLAN_ASSIGN;
            assign_index_r <= '0;
          end
        end
        PLAN_ASSIGN: begin
          if (i_assign_ready) begin
            assign_index_r <= assign_index_r + 1'b1;
          end
        end
        default: ;
      endcase
      if (advance) begin
        state_r <= PLAN_LOOKUP;
        if (group_last) begin
          group_r <= '0;
          strip_r <= strip_r + 1'b1;
          if (strip_last) begin
            state_r <= PLAN_DONE;
          end
        end else begin
          group_r <= group_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (lookup) begin
      pending_r      <= found;
      pending_tags_r <= found_tags;
    end
    if (o_assign_valid && i_assign_ready) begin
      pending_r.files[assign_index_r] <= i_assign_file;
    end
  end

  // Queue foreground plans, each after the background half blocks before it
  assign push_entry.gap  = tail_after_take;
  assign push_entry.plan = push_plan;

  ngb_fifo #(
      .WIDTH(ENTRY_BITS),
      .DEPTH(PLAN_GROUPS)
  ) u_groups (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n && !i_start && !i_abort),
      .i_push     (push),
      .i_push_data(push_entry),
      .i_pop      (pop),
      .o_head     (fifo_head),
      .o_count    (fifo_count),
      .o_empty    (fifo_empty),
      .o_full     (fifo_full)
  );

  assign head_entry = queue_entry_t'(fifo_head);

  // Offer a background half block while the head's gap or the tail has one
  assign offer_background = fifo_empty ? (tail_r != '0) : (head_entry.gap != head_taken_r);
  assign pop = i_group_take && !offer_background;
  assign take_tail = i_group_take && offer_background && fifo_empty;
  assign take_head_gap = i_group_take && offer_background && !fifo_empty;
  assign tail_after_take = tail_r - GAP_WIDTH'(take_tail);

  always_comb begin
    background_plan = '0;
    background_plan.kernels = BLEND_COUNT_WIDTH'(1);
    background_plan.blocks[0] = '1;
  end

  // Count background half blocks after the last plan and those taken of the head's gap
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || i_abort) begin
      tail_r       <= '0;
      head_taken_r <= '0;
    end else begin
      if (push) begin
        tail_r <= '0;
      end else if (push_background) begin
        tail_r <= tail_after_take + 1'b1;
      end else begin
        tail_r <= tail_after_take;
      end
      if (pop) begin
        head_taken_r <= '0;
      end else if (take_head_gap) begin
        head_taken_r <= head_taken_r + 1'b1;
      end
    end
  end

  assign o_group_valid = offer_background || !fifo_empty;
  assign o_group = offer_background ? background_plan : head_entry.plan;

`ifndef SYNTHESIS
  // Check one to four kernels per foreground half block
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start || i_abort)
                   push || push_background |-> (push_plan.kernels >= BLEND_COUNT_WIDTH'(1)) &&
                   (push_plan.kernels <= BLEND_COUNT_WIDTH'(BLEND_KERNELS)))
  else $error("ngb_gabor_plan: %0d kernels in a half block", push_plan.kernels);

  // Check every block counted in exactly one kernel and the files distinct and in the pool
  logic [BLEND_BLOCKS-1:0] covered;
  logic                    counted_twice;
  logic                    file_shared;
  logic                    file_outside;

  always_comb begin
    covered       = '0;
    counted_twice = 1'b0;
    file_shared   = 1'b0;
    file_outside  = 1'b0;
    for (int kernel = 0; kernel < BLEND_KERNELS; kernel++) begin
      if (BLEND_COUNT_WIDTH'(kernel) < push_plan.kernels) begin
        counted_twice = counted_twice || ((covered & push_plan.blocks[kernel]) != '0);
        covered       = covered | push_plan.blocks[kernel];
        file_outside  = file_outside || (push_plan.files[kernel] >= POOL_INDEX_WIDTH'(POOL_FILES));
        for (int other = kernel + 1; other < BLEND_KERNELS; other++) begin
          if (BLEND_COUNT_WIDTH'(other) < push_plan.kernels &&
              push_plan.files[kernel] == push_plan.files[other]) begin
            file_shared = 1'b1;
          end
        end
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start || i_abort)
                   push || push_background |-> !counted_twice && (covered == '1))
  else $error("ngb_gabor_plan: blocks %b of a half block not split among its kernels", covered);

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start || i_abort)
                   push && push_plan.foreground |-> !file_shared)
  else $error("ngb_gabor_plan: two kernels of a half block share a file");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start || i_abort)
                   push || push_background |-> !file_outside)
  else $error("ngb_gabor_plan: half block names a file outside the pool");

  // Check the kernel being assigned is one of the half block's
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start || i_abort)
                   o_assign_valid |-> (BLEND_COUNT_WIDTH'(assign_index_r) < pending_r.kernels))
  else $error("ngb_gabor_plan: kernel %0d assigned of %0d", assign_index_r, pending_r.kernels);

  // Check the assignment held until taken
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start || i_abort)
                   o_assign_valid && !i_assign_ready |=> o_assign_valid && $stable(
      o_assign_tag
  ))
  else $error("ngb_gabor_plan: assignment changed before it was taken");

  // Check no push into a full queue and no take from an empty one
  assert property (@(posedge i_clk) disable iff (!i_rst_n) push |-> !fifo_full || pop)
  else $error("ngb_gabor_plan: half block pushed into a full queue");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_group_take |-> o_group_valid)
  else $error("ngb_gabor_plan: half block taken from an empty queue");

  // Check the background counts stay below their limit and the head's gap is not overdrawn
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start || i_abort)
                   push_background |-> (tail_after_take != GAP_MAX))
  else $error("ngb_gabor_plan: background count overflows");

  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start || i_abort)
                   !fifo_empty |-> (head_taken_r <= head_entry.gap))
  else
    $error("ngb_gabor_plan: %0d background half blocks taken of %0d", head_taken_r, head_entry.gap);

  // Check the own kernel comes first with a sign of +1, and no sign for a background plan
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_start || i_abort)
                   push || push_background |-> !push_plan.negate[0] &&
                   (push_plan.foreground || (push_plan.negate == '0)))
  else $error("ngb_gabor_plan: own kernel or background plan negated");

  // Check nothing planned in plain mode
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !i_blend |-> !push && !push_background && !o_assign_valid && !o_group_valid)
  else $error("ngb_gabor_plan: planning in plain mode");

  // Check the bin table takes every bin back to itself
  for (genvar bin = 0; bin < ORIENT_BINS; bin++) begin : g_check_bin
    if (bin_of_kernel(
            kernel_of_bin(ORIENT_BIN_WIDTH'(bin), '0)
        ) != ORIENT_BIN_WIDTH'(bin)) begin : g_bin_mismatch
      $fatal(1, "ngb_gabor_plan: bin %0d does not come back from its kernel", bin);
    end
  end
`endif

endmodule
