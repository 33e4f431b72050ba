// Blend planner odd-sign test

module tb_gabor_plan;
  import ngb_pkg::*;
  import ngb_gabor_pkg::*;
  import ngb_unit_pkg::*;

  localparam int SEED = 5;
  localparam int ORIENT_BINS = 2 ** ORIENT_BIN_WIDTH;
  localparam int FREQ_BINS = 2 ** FREQ_BIN_WIDTH;
  localparam int SIGN_LIMIT = ORIENT_BINS / 2;
  localparam int FRAME_WIDTH = 256;
  localparam int FRAME_HEIGHT = 400;
  localparam int HALF_BLOCKS = (FRAME_WIDTH / GROUP_STEPS) * (FRAME_HEIGHT / 2);
  localparam int VECTOR_CYCLES = 40;
  localparam int RANDOM_VECTORS = 2000;
  localparam int ABSENT_VECTORS = 500;
  localparam int BACKGROUND_VECTORS = 40;

  // Bins and presence of the four blocks of one half block
  typedef struct {
    string name;
    bit    present[BLEND_BLOCKS];
    int    bin[BLEND_BLOCKS];
    int    frequency[BLEND_BLOCKS];
  } vector_t;

  // Plan expected from the specification
  typedef struct {
    bit                                         foreground;
    int                                         kernels;
    logic [BLEND_KERNELS-1:0][BLEND_BLOCKS-1:0] blocks;
    logic [BLEND_KERNELS-1:0]                   negate;
  } expected_t;

  logic                                 clk;
  logic                                 rst_n;
  logic                                 start;
  logic                                 busy;
  logic          [     STRIP_WIDTH-1:0] plan_strip;
  logic                                 plan_ready;
  logic          [ BLOCK_COL_WIDTH-1:0] plan_block;
  logic          [ BLOCK_COL_WIDTH-1:0] plan_side_block;
  logic                                 plan_side_inside;
  block_kernel_t [    BLEND_BLOCKS-1:0] plan_kernels;
  logic                                 assign_valid;
  kernel_tag_t                          assign_tag;
  logic                                 assign_ready;
  logic          [POOL_INDEX_WIDTH-1:0] assign_file;
  logic                                 group_valid;
  group_plan_t                          group;
  logic                                 group_take;

  ngb_unit_clock u_clock (
      .o_clk  (clk),
      .o_rst_n(rst_n)
  );

  ngb_gabor_plan u_plan (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_start           (start),
      .i_abort           (1'b0),
      .i_blend           (1'b1),
      .i_busy            (busy),
      .i_width           (SIZE_WIDTH'(FRAME_WIDTH)),
      .i_height          (SIZE_WIDTH'(FRAME_HEIGHT)),
      .o_plan_strip      (plan_strip),
      .i_plan_ready      (plan_ready),
      .o_plan_block      (plan_block),
      .o_plan_side_block (plan_side_block),
      .o_plan_side_inside(plan_side_inside),
      .i_plan_kernels    (plan_kernels),
      .o_assign_valid    (assign_valid),
      .o_assign_tag      (assign_tag),
      .i_assign_ready    (assign_ready),
      .i_assign_file     (assign_file),
      .o_group_valid     (group_valid),
      .o_group           (group),
      .i_group_take      (group_take)
  );

  ngb_unit_tally tally = new("gabor_plan");
  ngb_unit_errors errors = new();
  ngb_unit_random random = new(SEED);
  vector_t vectors[$];
  int unsigned negated_seen;

  // Choose the canonical kernel and transform of a bin by the specification's table
  function automatic block_kernel_t kernel_of(input bit present, input int bin,
                                              input int frequency);
    block_kernel_t choice;
    int canonical;
    int transform;
    bin_kernel(bin, canonical, transform);
    choice.foreground = present;
    choice.kernel = KERNEL_INDEX_WIDTH'(FREQ_BINS * canonical + frequency);
    choice.transform = TRANSFORM_WIDTH'(transform);
    return choice;
  endfunction

  // Merge equal kernels in block order and sign each against the own bin
  function automatic expected_t expected_of(input vector_t vector);
    expected_t expected;
    int bin[BLEND_BLOCKS];
    int tag[BLEND_BLOCKS];
    int first_block[BLEND_KERNELS];
    expected = '{default: '0};
    expected.foreground = vector.present[BLEND_OWN];
    if (!vector.present[BLEND_OWN]) begin
      expected.kernels   = 1;
      expected.blocks[0] = '1;
      return expected;
    end
    for (int block = 0; block < BLEND_BLOCKS; block++) begin
      int source = vector.present[block] ? block : BLEND_OWN;
      bin[block] = vector.bin[source];
      tag[block] = ORIENT_BINS * vector.frequency[source] + vector.bin[source];
    end
    for (int block = 0; block < BLEND_BLOCKS; block++) begin
      int found = -1;
      for (int kernel = 0; kernel < expected.kernels; kernel++) begin
        if (tag[first_block[kernel]] == tag[block]) found = kernel;
      end
      if (found < 0) begin
        found = expected.kernels;
        first_block[found] = block;
        expected.negate[found] = (bin[block] - bin[BLEND_OWN] > SIGN_LIMIT) ||
            (bin[BLEND_OWN] - bin[block] > SIGN_LIMIT);
        expected.kernels++;
      end
      expected.blocks[found][block] = 1'b1;
    end
    return expected;
  endfunction

  // Build the cases: every own and neighbour bin at each neighbour place, then
  // random sets with and without absent neighbours, then background half blocks
  task automatic build_vectors();
    vector_t vector;
    for (int place = BLEND_HORIZONTAL; place < BLEND_BLOCKS; place++) begin
      for (int own = 0; own < ORIENT_BINS; own++) begin
        for (int other = 0; other < ORIENT_BINS; other++) begin
          vector.name = $sformatf("place %0d, own bin %0d, neighbour bin %0d", place, own, other);
          foreach (vector.present[block]) begin
            vector.present[block] = (block == BLEND_OWN) || (block == place);
            vector.bin[block] = (block == place) ? other : own;
            vector.frequency[block] = (block == place) ? 1 : 0;
          end
          vectors.push_back(vector);
        end
      end
    end
    for (int index = 0; index < RANDOM_VECTORS + ABSENT_VECTORS; index++) begin
      vector.name = $sformatf("random set %0d", index);
      foreach (vector.present[block]) begin
        vector.present[block] = (block == BLEND_OWN) || (index < RANDOM_VECTORS) ||
            (random.range(1, 0) == 1);
        vector.bin[block] = int'(random.range(ORIENT_BINS - 1, 0));
        vector.frequency[block] = int'(random.range(1, 0));
      end
      vectors.push_back(vector);
    end
    for (int index = 0; index < BACKGROUND_VECTORS; index++) begin
      vector.name = $sformatf("background half block %0d", index);
      foreach (vector.present[block]) begin
        vector.present[block] = (block != BLEND_OWN) && (random.range(1, 0) == 1);
        vector.bin[block] = int'(random.range(ORIENT_BINS - 1, 0));
        vector.frequency[block] = int'(random.range(FREQ_BINS - 1, 0));
      end
      vectors.push_back(vector);
    end
  endtask

  // Offer one half block, answer its assignments with files 0 to 3, take its plan
  task automatic run_vector(input vector_t vector);
    expected_t expected;
    int files;
    int cycles;
    expected = expected_of(vector);
    foreach (plan_kernels[block]) begin
      plan_kernels[block] =
          kernel_of(vector.present[block], vector.bin[block], vector.frequency[block]);
    end
    plan_ready = 1'b1;
    @(negedge clk);
    plan_ready = 1'b0;
    files = 0;
    cycles = 0;
    while (!group_valid && cycles < VECTOR_CYCLES) begin
      assign_ready = assign_valid;
      assign_file  = POOL_INDEX_WIDTH'(files);
      @(negedge clk);
      if (assign_ready) files++;
      assign_ready = 1'b0;
      cycles++;
    end
    if (!group_valid) begin
      errors.add($sformatf("%s: no plan after %0d cycles", vector.name, cycles));
      return;
    end
    if (group.foreground != expected.foreground || int'(group.kernels) != expected.kernels) begin
      errors.add($sformatf(
                 "%s: foreground %0b with %0d kernels, expected %0b with %0d",
                 vector.name,
                 group.foreground,
                 group.kernels,
                 expected.foreground,
                 expected.kernels
                 ));
    end else begin
      for (int kernel = 0; kernel < expected.kernels; kernel++) begin
        if (group.negate[kernel] != expected.negate[kernel] ||
            group.blocks[kernel] != expected.blocks[kernel]) begin
          errors.add($sformatf(
                     "%s: kernel %0d negate %0b blocks %b, expected negate %0b blocks %b",
                     vector.name,
                     kernel,
                     group.negate[kernel],
                     group.blocks[kernel],
                     expected.negate[kernel],
                     expected.blocks[kernel]
                     ));
        end
        if (expected.foreground && int'(group.files[kernel]) != kernel) begin
          errors.add($sformatf(
                     "%s: kernel %0d in file %0d, expected %0d",
                     vector.name,
                     kernel,
                     group.files[kernel],
                     kernel
                     ));
        end
        if (expected.negate[kernel]) negated_seen++;
      end
    end
    group_take = 1'b1;
    @(negedge clk);
    group_take = 1'b0;
  endtask

  // Stop a run that hangs
  initial begin
    repeat ((HALF_BLOCKS + 10) * VECTOR_CYCLES) @(posedge clk);
    tally.abandon("planner test did not finish");
  end

  initial begin
    start = 1'b0;
    busy = 1'b0;
    plan_ready = 1'b0;
    assign_ready = 1'b0;
    assign_file = '0;
    group_take = 1'b0;
    plan_kernels = '0;
    build_vectors();
    if (vectors.size() > HALF_BLOCKS) begin
      $fatal(1, "%0d cases for %0d half blocks", vectors.size(), HALF_BLOCKS);
    end
    u_clock.reset(4);

    // Start a blend job on a 256 x 400 frame, one half block per case
    @(negedge clk);
    start = 1'b1;
    busy  = 1'b1;
    @(negedge clk);
    start = 1'b0;
    $display("planner: %0d cases, all bin pairs at each neighbour place first", vectors.size());
    foreach (vectors[index]) begin
      run_vector(vectors[index]);
      if (index % 1000 == 999) $display("planner: %0d cases run", index + 1);
    end

    tally.judge("odd signs, kernel merges and files of every planned half block", errors.count == 0,
                $sformatf("%0d cases, %0d negated kernels", vectors.size(), negated_seen),
                $sformatf("%0d mismatches", errors.count));
    tally.finish();
  end

endmodule
