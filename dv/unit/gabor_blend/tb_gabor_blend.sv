// Pass 3 blend planner and weight stage test

module tb_gabor_blend;
  import ngb_pkg::*;
  import ngb_gabor_pkg::*;
  import ngb_unit_pkg::*;

  localparam int SEED = 11;
  localparam int WATCHDOG_CYCLES = 400_000;
  // Cycles from a row's last tree pass to its byte: tree, product, sum, output
  localparam int LATENCY = TREE_STAGES + 3;
  localparam longint ACC_MAX = 2 ** (ACC_WIDTH - 1) - 1;
  localparam longint ACC_MIN = -(2 ** (ACC_WIDTH - 1));
  localparam int ORIENT_BINS = 2 ** ORIENT_BIN_WIDTH;
  localparam int LANES = 2;
  localparam int EVEN_LANE = 0;
  localparam int ODD_LANE = 1;
  // Cycles of one quad-mode coefficient load
  localparam int QUAD_LOAD_CYCLES = 21;

  typedef enum int {
    ORDER_KERNEL,
    ORDER_ROW
  } order_e;

  // Block maps of the planner cases
  typedef enum int {
    MAP_RANDOM,
    MAP_SEAM,
    MAP_BACKGROUND_FAR,
    MAP_BACKGROUND_RUN
  } map_e;

  // Settings of one case
  typedef struct {
    string  name;
    int     steps;
    int     tag_values;
    int     neighbour_percent;
    int     background_percent;
    int     gap_percent;
    int     acc_bits;
    int     shift_low;
    int     shift_high;
    int     odd_shift_low;
    int     odd_shift_high;
    order_e order;
    bit     quad;
    int     width;
    int     height;
    map_e   map;
    int     pool_delay;
  } case_t;

  // One pass to drive and its tree result
  typedef struct {
    blend_pass_t pass;
    longint      acc;
    bit          step_first;
  } drive_t;

  // One byte to expect
  typedef struct {
    longint cycle;
    int     value;
    bit     last;
    bit     foreground;
  } expect_t;

  // One block of a planner case
  typedef struct {
    bit foreground;
    int orientation;
    int frequency;
  } block_t;

  logic clk;
  logic rst_n;

  ngb_unit_clock u_clock (
      .o_clk  (clk),
      .o_rst_n(rst_n)
  );

  // Weight stage
  logic                          flush;
  logic                          quad;
  logic        [            4:0] output_shift;
  logic        [PIXEL_WIDTH-1:0] output_offset;
  logic        [PIXEL_WIDTH-1:0] fill_value;
  logic        [            4:0] odd_shift;
  blend_pass_t                   pass;
  logic signed [  ACC_WIDTH-1:0] acc;
  logic                          pixel_valid;
  logic        [PIXEL_WIDTH-1:0] pixel;
  logic                          pixel_foreground;
  logic                          pixel_last;
  logic                          odd_valid;
  logic        [PIXEL_WIDTH-1:0] odd_pixel;
  logic                          enable;
  logic                          empty;

  ngb_gabor_blend u_blend (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_flush           (flush),
      .i_quad            (quad),
      .i_output_shift    (output_shift),
      .i_output_offset   (output_offset),
      .i_fill_value      (fill_value),
      .i_odd_shift       (odd_shift),
      .i_pass            (pass),
      .i_acc             (acc),
      .o_pixel_valid     (pixel_valid),
      .o_pixel           (pixel),
      .o_pixel_foreground(pixel_foreground),
      .o_pixel_last      (pixel_last),
      .o_odd_valid       (odd_valid),
      .o_odd_pixel       (odd_pixel),
      .o_enable          (enable),
      .o_empty           (empty)
  );

  // Planner
  logic                                 plan_start;
  logic                                 plan_abort;
  logic                                 plan_blend;
  logic                                 plan_busy;
  logic          [      SIZE_WIDTH-1:0] frame_width;
  logic          [      SIZE_WIDTH-1:0] frame_height;
  logic          [     STRIP_WIDTH-1:0] plan_strip;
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

  ngb_gabor_plan u_plan (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_start           (plan_start),
      .i_abort           (plan_abort),
      .i_blend           (plan_blend),
      .i_busy            (plan_busy),
      .i_width           (frame_width),
      .i_height          (frame_height),
      .o_plan_strip      (plan_strip),
      .i_plan_ready      (plan_busy),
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

  ngb_unit_tally tally = new("gabor_blend");
  ngb_unit_errors errors = new("error", 10);
  ngb_unit_random random = new(SEED);

  // Driver and monitor state
  drive_t drive_queue[$];
  expect_t expect_queue[LANES][$];
  int expect_index[LANES];
  int finals_driven[LANES];
  longint cycle;
  longint driven_acc;
  logic signed [ACC_WIDTH-1:0] acc_line[1:TREE_STAGES];
  int gap_percent;
  int passes_driven;
  int unsaturated;
  int odd_low;
  int odd_high;
  int negated_terms;
  int kernels_seen[1:BLEND_KERNELS];

  // Planner case state
  block_t blocks[MAX_BLOCKS_Y][MAX_BLOCKS_X];
  int blocks_wide;
  int blocks_high;
  int pool_delay;
  int pool_wait;
  int assign_count;
  longint assign_cycle[$];
  int seam_terms;
  int eight_apart_terms;
  int far_background_terms;

  assign acc = acc_line[TREE_STAGES];

  // Weight of one of the four blocks, in 1,024ths
  function automatic int block_weight(int block, int row, int column);
    int dy;
    int dx;
    dy = (2 * row - 15 < 0) ? 15 - 2 * row : 2 * row - 15;
    dx = (2 * column - 15 < 0) ? 15 - 2 * column : 2 * column - 15;
    case (block)
      BLEND_OWN:        return (32 - dy) * (32 - dx);
      BLEND_HORIZONTAL: return (32 - dy) * dx;
      BLEND_VERTICAL:   return dy * (32 - dx);
      default:          return dy * dx;
    endcase
  endfunction

  // Round, shift, offset and saturate a blended sum
  function automatic int blended_byte(longint sum, int shift, int offset);
    longint result;
    result = (sum + (64'sd1 <<< (shift + WEIGHT_SHIFT - 1))) >>> (shift + WEIGHT_SHIFT);
    result += longint'(offset);
    if (result < 0) return 0;
    if (result > 255) return 255;
    return int'(result);
  endfunction

  // Round, shift and clamp a blended odd sum, as a two's complement byte
  function automatic int odd_byte(longint sum, int shift);
    longint result;
    result = (sum + (64'sd1 <<< (shift + WEIGHT_SHIFT - 1))) >>> (shift + WEIGHT_SHIFT);
    if (result < -128) result = -128;
    if (result > 127) result = 127;
    return int'(result) & 32'hFF;
  endfunction

  // Plain-mode rounding of one kernel's result
  function automatic int plain_byte(longint acc_value, int shift, int offset);
    longint result;
    result = acc_value;
    if (shift != 0) result = (acc_value + (64'sd1 <<< (shift - 1))) >>> shift;
    result += longint'(offset);
    if (result < 0) return 0;
    if (result > 255) return 255;
    return int'(result);
  endfunction

  // Draw 64 random bits, 16 at a time since a full 32-bit range wraps the helper's span
  function automatic longint random_bits();
    longint value;
    value = 0;
    for (int part = 0; part < 4; part++) begin
      value = (value << 16) | longint'(random.range(32'h0000_FFFF, 0));
    end
    return value;
  endfunction

  function automatic longint random_acc(int bits);
    longint value;
    case (random.range(
        9, 0
    ))
      0: value = ACC_MAX;
      1: value = ACC_MIN;
      default: begin
        value = random_bits() >>> (64 - bits);
      end
    endcase
    return value;
  endfunction

  // Count an expected foreground byte of each lane
  function automatic void count_byte(int lane, int value);
    if (lane == EVEN_LANE) begin
      if (value != 0 && value != 255) unsaturated++;
    end else begin
      if (value == 32'h80) odd_low++;
      if (value == 32'h7F) odd_high++;
    end
  endfunction

  // Queue an expected byte on a lane
  function automatic void expect_byte(int lane, int value, bit last, bit foreground);
    expect_t expected;
    expected.cycle = -1;
    expected.value = value;
    expected.last = last;
    expected.foreground = foreground;
    expect_queue[lane].push_back(expected);
  endfunction

  // Byte a lane must give from a four-term sum, counted when the column is foreground
  function automatic int lane_byte(int lane, bit foreground, longint sum, int shift, int offset);
    int value;
    if (!foreground) return (lane == EVEN_LANE) ? int'(fill_value) : 0;
    value = (lane == EVEN_LANE) ? blended_byte(sum, shift, offset) : odd_byte(sum, int'(odd_shift));
    count_byte(lane, value);
    return value;
  endfunction

  // Build the passes of one column step with free kernels and signs, and the bytes they must give
  task automatic queue_step(case_t settings, bit strip_last);
    int tags[BLEND_BLOCKS];
    int kernel_tag[BLEND_KERNELS];
    bit kernel_negate[BLEND_KERNELS];
    logic [BLEND_BLOCKS-1:0] kernel_blocks[BLEND_KERNELS];
    int block_kernel[BLEND_BLOCKS];
    longint kernel_acc[BLEND_KERNELS][2][2];
    int kernels;
    int top_row;
    int column;
    bit foreground;
    int shift;
    int offset;
    int acc_bits;
    int lanes;
    shift = int'(output_shift);
    // Keep most bytes clear of saturation unless the case sets a width
    acc_bits = settings.acc_bits;
    if (acc_bits == 0) acc_bits = (shift + 8 < ACC_WIDTH) ? shift + 8 : ACC_WIDTH;
    offset = int'(output_offset);
    foreground = random.range(99, 0) >= settings.background_percent;
    top_row = 2 * random.range(7, 0);
    column = random.range(15, 0);
    lanes = settings.quad ? 2 : 1;

    // Choose the four kernels, a missing neighbour takes the own kernel
    for (int block = 0; block < BLEND_BLOCKS; block++) begin
      tags[block] = random.range(settings.tag_values - 1, 0);
      if (block != BLEND_OWN && random.range(99, 0) >= settings.neighbour_percent) begin
        tags[block] = tags[BLEND_OWN];
      end
    end

    // Merge equal kernels in block order, the own kernel keeps its sign
    kernels = 0;
    for (int block = 0; block < BLEND_BLOCKS; block++) begin
      int found;
      found = -1;
      for (int kernel = 0; kernel < kernels; kernel++) begin
        if (kernel_tag[kernel] == tags[block]) found = kernel;
      end
      if (found < 0) begin
        found = kernels;
        kernel_tag[kernels] = tags[block];
        kernel_blocks[kernels] = '0;
        kernel_negate[kernels] = (kernels != 0) && random.range(1, 0) == 1;
        kernels++;
      end
      kernel_blocks[found][block] = 1'b1;
      block_kernel[block] = found;
    end
    if (!foreground) begin
      kernels = 1;
      kernel_blocks[0] = '1;
      kernel_negate[0] = 1'b0;
    end
    kernels_seen[kernels]++;

    // Draw the tree results of both rows and both halves
    for (int kernel = 0; kernel < kernels; kernel++) begin
      for (int odd = 0; odd < 2; odd++) begin
        for (int second = 0; second < 2; second++) begin
          kernel_acc[kernel][odd][second] = random_acc(acc_bits);
        end
      end
    end

    // Queue the passes, in quad mode even rows then odd rows of each kernel
    if (foreground && settings.quad) begin
      for (int index = 0; index < 4 * kernels; index++) begin
        drive_t drive;
        int kernel;
        int odd;
        int second;
        kernel = index / 4;
        odd = (index / 2) % 2;
        second = index % 2;
        drive.pass = '0;
        drive.pass.valid = 1'b1;
        drive.pass.foreground = 1'b1;
        drive.pass.odd = 1'(odd);
        drive.pass.negate = (odd == 1) && kernel_negate[kernel];
        drive.pass.second = 1'(second);
        drive.pass.first = (kernel == 0);
        drive.pass.final_term = (kernel == kernels - 1);
        drive.pass.last = strip_last && (odd == 0) && (second == 1) && (kernel == kernels - 1);
        drive.pass.row = BLOCK_SHIFT'(top_row + second);
        drive.pass.column = BLOCK_SHIFT'(column);
        drive.pass.blocks = kernel_blocks[kernel];
        drive.acc = kernel_acc[kernel][odd][second];
        drive.step_first = (index == 0);
        drive_queue.push_back(drive);
      end
    end else begin
      for (int index = 0; index < 2 * kernels; index++) begin
        drive_t drive;
        int kernel;
        int second;
        if (settings.order == ORDER_KERNEL) begin
          kernel = index / 2;
          second = index % 2;
        end else begin
          kernel = index % kernels;
          second = index / kernels;
        end
        drive.pass            = '0;
        drive.pass.valid      = 1'b1;
        drive.pass.foreground = foreground;
        drive.pass.second     = 1'(second);
        drive.pass.first      = (kernel == 0);
        drive.pass.final_term = (kernel == kernels - 1);
        drive.pass.last       = strip_last && (second == 1) && (kernel == kernels - 1);
        drive.pass.row        = BLOCK_SHIFT'(top_row + second);
        drive.pass.column     = BLOCK_SHIFT'(column);
        drive.pass.blocks     = kernel_blocks[kernel];
        drive.acc             = kernel_acc[kernel][0][second];
        drive.step_first      = (index == 0);
        drive_queue.push_back(drive);
      end
    end

    // Expect the four-term sums of each row on each lane
    for (int lane = 0; lane < lanes; lane++) begin
      for (int second = 0; second < 2; second++) begin
        longint sum;
        int value;
        sum = 0;
        for (int block = 0; block < BLEND_BLOCKS; block++) begin
          longint term;
          term = longint'(block_weight(block, top_row + second, column)) *
              kernel_acc[block_kernel[block]][lane][second];
          if (lane == ODD_LANE && kernel_negate[block_kernel[block]]) term = -term;
          sum += term;
        end
        value = lane_byte(lane, foreground, sum, shift, offset);
        if (foreground) begin
          // One kernel alone must give the plain-mode byte
          if (lane == EVEN_LANE && kernels == 1 && value != plain_byte(
                  kernel_acc[0][0][second], shift, offset
              )) begin
            errors.add($sformatf(
                       "model: one kernel gives %0d, plain mode %0d",
                       value,
                       plain_byte(
                           kernel_acc[0][0][second], shift, offset
                       )
                       ));
          end
        end
        expect_byte(lane, value, (lane == EVEN_LANE) && strip_last && (second == 1), foreground);
      end
    end
  endtask

  // Choose the canonical kernel and transform of a bin, as the specification's table does
  function automatic int tag_of(int orientation, int frequency);
    int canonical;
    int transform;
    bin_kernel(orientation, canonical, transform);
    return ((8 * canonical + frequency) << TRANSFORM_WIDTH) | transform;
  endfunction

  // Tell whether a block lies in the frame and is foreground
  function automatic bit present(int row, int column);
    if (row < 0 || row >= blocks_high || column < 0 || column >= blocks_wide) return 1'b0;
    return blocks[row][column].foreground;
  endfunction

  // Tree result of a kernel at a pixel, a fixed function of tag, pixel and half
  function automatic longint tree_result(int tag, int y, int x, int odd, int bits);
    longint unsigned mixed;
    mixed = longint'(tag) * 64'h9E37_79B9_7F4A_7C15 + longint'(y) * 64'hC2B2_AE3D_27D4_EB4F +
        longint'(x) * 64'h1656_67B1_9E37_79F9 + longint'(odd) * 64'h27D4_EB2F_1656_67C5 +
        longint'(SEED);
    mixed = mixed ^ (mixed >> 29);
    mixed = mixed * 64'hBF58_476D_1CE4_E5B9;
    mixed = mixed ^ (mixed >> 32);
    if ((mixed & 64'hF) == 0) return ACC_MAX;
    if ((mixed & 64'hF) == 1) return ACC_MIN;
    return longint'(mixed) >>> (64 - bits);
  endfunction

  // Find the four terms of a pixel: block, tag and bin of each
  task automatic pixel_terms(input int y, input int x, output int term_tag[BLEND_BLOCKS],
                             output int term_bin[BLEND_BLOCKS], output bit term_kept[BLEND_BLOCKS]);
    int own_row;
    int own_column;
    int rows[BLEND_BLOCKS];
    int columns[BLEND_BLOCKS];
    own_row = y / BLOCK_SIZE;
    own_column = x / BLOCK_SIZE;
    rows[BLEND_OWN] = own_row;
    columns[BLEND_OWN] = own_column;
    rows[BLEND_HORIZONTAL] = own_row;
    columns[BLEND_HORIZONTAL] = (x % BLOCK_SIZE < 8) ? own_column - 1 : own_column + 1;
    rows[BLEND_VERTICAL] = (y % BLOCK_SIZE < 8) ? own_row - 1 : own_row + 1;
    columns[BLEND_VERTICAL] = own_column;
    rows[BLEND_DIAGONAL] = rows[BLEND_VERTICAL];
    columns[BLEND_DIAGONAL] = columns[BLEND_HORIZONTAL];
    for (int block = 0; block < BLEND_BLOCKS; block++) begin
      block_t chosen;
      term_kept[block] = (block == BLEND_OWN) || present(rows[block], columns[block]);
      chosen = term_kept[block] ? blocks[rows[block]][columns[block]] : blocks[own_row][own_column];
      term_tag[block] = tag_of(chosen.orientation, chosen.frequency);
      term_bin[block] = chosen.orientation;
    end
  endtask

  // Read the kernel choice of a block, a block outside the frame reads as background
  function automatic block_kernel_t block_record(int row, int column, int block);
    block_kernel_t choice;
    int tag;
    choice = '0;
    if (row >= 0 && row < blocks_high && column >= 0 && column < blocks_wide) begin
      tag = tag_of(blocks[row][column].orientation, blocks[row][column].frequency);
      choice.foreground = blocks[row][column].foreground;
      choice.kernel = KERNEL_INDEX_WIDTH'(tag >> TRANSFORM_WIDTH);
      choice.transform = TRANSFORM_WIDTH'(tag);
    end else begin
      // Such a block has no record, so give it a kernel no block uses
      choice.kernel = '1;
      choice.transform = TRANSFORM_WIDTH'(block);
    end
    return choice;
  endfunction

  // Answer the planner's record lookup of the own, horizontal, vertical and diagonal blocks
  int lookup_row;
  int lookup_vertical_row;
  int lookup_side;

  assign lookup_row = int'(plan_strip) * 2 / BLOCK_SIZE;
  assign lookup_vertical_row = ((int'(plan_strip) * 2) % BLOCK_SIZE < 8) ? lookup_row - 1 :
      lookup_row + 1;
  assign lookup_side = plan_side_inside ? int'(plan_side_block) : -1;
  assign plan_kernels[BLEND_OWN] = block_record(lookup_row, int'(plan_block), BLEND_OWN);
  assign plan_kernels[BLEND_HORIZONTAL] = block_record(lookup_row, lookup_side, BLEND_HORIZONTAL);
  assign plan_kernels[BLEND_VERTICAL] = block_record(
      lookup_vertical_row, int'(plan_block), BLEND_VERTICAL
  );
  assign plan_kernels[BLEND_DIAGONAL] = block_record(
      lookup_vertical_row, lookup_side, BLEND_DIAGONAL
  );

  // Answer each pool assignment after a delay, with files in turn
  always @(posedge clk) begin
    if (!rst_n || plan_start) begin
      assign_ready <= 1'b0;
      pool_wait    <= pool_delay;
    end else if (assign_valid && assign_ready) begin
      assign_ready <= 1'b0;
      assign_file  <= (assign_file == POOL_INDEX_WIDTH'(POOL_FILES - 1)) ? '0 : assign_file + 1'b1;
      assign_cycle.push_back(cycle);
      assign_count++;
      pool_wait <= pool_delay;
    end else if (assign_valid) begin
      if (pool_wait == 0) assign_ready <= 1'b1;
      else pool_wait <= pool_wait - 1;
    end
  end

  // Drive one queued pass per cycle, with gaps between steps, and check bytes
  task automatic check_lane(int lane, bit valid, int value, bit last, bit foreground);
    if (!valid) return;
    if (expect_index[lane] >= expect_queue[lane].size()) begin
      errors.add_at(cycle, $sformatf("lane %0d byte without a row", lane));
    end else begin
      expect_t expected;
      expected = expect_queue[lane][expect_index[lane]];
      if (expected.cycle != cycle) begin
        errors.add_at(cycle, $sformatf(
                      "lane %0d byte %0d due at cycle %0d", lane, expect_index[lane], expected.cycle
                      ));
      end
      if (value != expected.value || last != expected.last) begin
        errors.add_at(cycle, $sformatf(
                      "lane %0d byte %0d is %0d last %0b, expected %0d last %0b",
                      lane,
                      expect_index[lane],
                      value,
                      last,
                      expected.value,
                      expected.last
                      ));
      end
      if (lane == EVEN_LANE && foreground != expected.foreground) begin
        errors.add_at(cycle, $sformatf(
                      "even byte %0d foreground %0b, expected %0b",
                      expect_index[lane],
                      foreground,
                      expected.foreground
                      ));
      end
      expect_index[lane]++;
    end
  endtask

  always @(posedge clk) begin
    // Check the bytes of the cycle that ended
    if (rst_n && !flush) begin
      check_lane(EVEN_LANE, pixel_valid, int'(pixel), pixel_last, pixel_foreground);
      check_lane(ODD_LANE, odd_valid, int'(odd_pixel), 1'b0, 1'b0);
    end

    // Move the tree results
    acc_line[1] <= ACC_WIDTH'(driven_acc);
    for (int stage = 2; stage <= TREE_STAGES; stage++) begin
      acc_line[stage] <= acc_line[stage-1];
    end
    cycle++;

    // Drive the next pass, a step's passes back to back
    driven_acc = random_bits();
    if (drive_queue.size() != 0 && (!drive_queue[0].step_first || random.range(
            99, 0
        ) >= gap_percent)) begin
      drive_t drive;
      drive = drive_queue.pop_front();
      pass <= drive.pass;
      driven_acc = drive.acc;
      passes_driven++;
      if (drive.pass.final_term && !drive.pass.odd) begin
        expect_queue[EVEN_LANE][finals_driven[EVEN_LANE]].cycle = cycle + longint'(LATENCY);
        finals_driven[EVEN_LANE]++;
      end
      if (drive.pass.final_term && (drive.pass.odd || (quad && !drive.pass.foreground))) begin
        expect_queue[ODD_LANE][finals_driven[ODD_LANE]].cycle = cycle + longint'(LATENCY);
        finals_driven[ODD_LANE]++;
      end
    end else begin
      pass <= '0;
    end
  end

  // Clear the expected bytes of a finished case
  task automatic clear_expected();
    for (int lane = 0; lane < LANES; lane++) begin
      expect_queue[lane].delete();
      expect_index[lane]  = 0;
      finals_driven[lane] = 0;
    end
  endtask

  // Wait until every pass is driven and every byte seen
  task automatic drain(string name);
    int watchdog;
    watchdog = 0;
    while ((drive_queue.size() != 0 || expect_index[EVEN_LANE] < expect_queue[EVEN_LANE].size() ||
            expect_index[ODD_LANE] < expect_queue[ODD_LANE].size()) &&
           watchdog < WATCHDOG_CYCLES) begin
      @(posedge clk);
      watchdog++;
    end
    if (watchdog >= WATCHDOG_CYCLES) tally.abandon($sformatf("%s did not finish", name));
    repeat (2) @(posedge clk);
    if (!empty) errors.add("stage not empty after the last byte");
  endtask

  // Set the output fields of a case
  task automatic configure(case_t settings);
    output_shift  = 5'(random.range(settings.shift_high, settings.shift_low));
    odd_shift     = 5'(random.range(settings.odd_shift_high, settings.odd_shift_low));
    output_offset = 8'(random.range(255, 0));
    fill_value    = 8'(random.range(255, 0));
    quad          = settings.quad;
    gap_percent   = settings.gap_percent;
    kernels_seen  = '{default: 0};
    unsaturated   = 0;
    odd_low       = 0;
    odd_high      = 0;
    negated_terms = 0;
    errors.clear();
  endtask

  // Run one case of free column steps and compare every byte
  task automatic run_case(case_t settings);
    configure(settings);
    for (int step = 0; step < settings.steps; step++) begin
      queue_step(settings, step == settings.steps - 1);
    end
    drain(settings.name);
    tally.judge(settings.name, errors.count == 0, $sformatf(
                "%0d even and %0d odd bytes (%0d even unsaturated, odd at -128 %0d and 127 %0d), shift %0d, odd shift %0d, steps with 1 to 4 kernels %0d %0d %0d %0d",
                expect_queue[EVEN_LANE].size(),
                expect_queue[ODD_LANE].size(),
                unsaturated,
                odd_low,
                odd_high,
                output_shift,
                odd_shift,
                kernels_seen[1],
                kernels_seen[2],
                kernels_seen[3],
                kernels_seen[4]
                ), $sformatf("%0d errors", errors.count));
    clear_expected();
  endtask

  // Stop a stream in mid-traffic by flush or reset, then check the stage is empty
  task automatic run_stop(case_t settings, bit use_reset);
    int stop_after;
    configure(settings);
    for (int step = 0; step < settings.steps; step++) begin
      queue_step(settings, 1'b0);
    end
    stop_after = random.range(40, 10);
    repeat (stop_after) @(posedge clk);
    if (use_reset) u_clock.assert_reset();
    else flush <= 1'b1;
    drive_queue.delete();
    @(posedge clk);
    flush <= 1'b0;
    if (use_reset) begin
      @(posedge clk);
      u_clock.release_reset();
    end
    @(posedge clk);
    if (pixel_valid || odd_valid || !empty) errors.add("stage still busy after the stop");
    repeat (LATENCY + 2) begin
      @(posedge clk);
      if (pixel_valid || odd_valid) errors.add_at(cycle, "byte after the stop");
    end
    tally.judge(settings.name, errors.count == 0, $sformatf("stopped after %0d cycles", stop_after),
                $sformatf("%0d errors", errors.count));
    clear_expected();
  endtask

  // Fill the block map of a planner case
  task automatic build_map(case_t settings);
    blocks_wide = settings.width / BLOCK_SIZE;
    blocks_high = settings.height / BLOCK_SIZE;
    for (int row = 0; row < MAX_BLOCKS_Y; row++) begin
      for (int column = 0; column < MAX_BLOCKS_X; column++) begin
        block_t block;
        block.foreground  = random.range(99, 0) >= settings.background_percent;
        block.orientation = random.range(ORIENT_BINS - 1, 0);
        block.frequency   = random.range(settings.tag_values - 1, 0);
        case (settings.map)
          // Bins near the seam and 8 or 9 bins from each other
          MAP_SEAM: begin
            int choices[8] = '{0, 1, 15, 14, 7, 8, 9, 6};
            block.orientation = choices[random.range(7, 0)];
          end
          // Background blocks keep bins far from their foreground neighbours
          MAP_BACKGROUND_FAR: begin
            block.foreground  = ((row + column) % 2 == 0) || random.range(3, 0) == 0;
            block.orientation = block.foreground ? random.range(3, 0) : 12 + random.range(3, 0);
          end
          // Six background blocks start each block row below the first
          MAP_BACKGROUND_RUN: begin
            block.foreground  = (row == 0) || column >= 6;
            block.orientation = (row + column) % ORIENT_BINS;
          end
          default: ;
        endcase
        blocks[row][column] = block;
      end
    end
  endtask

  // Build the passes of one column step the planner's half block names, and its bytes
  task automatic queue_planned_step(case_t settings, group_plan_t plan, int strip, int x,
                                    bit strip_last);
    int top_row;
    int column;
    int own_row;
    int own_column;
    int term_tag[BLEND_BLOCKS];
    int term_bin[BLEND_BLOCKS];
    bit term_kept[BLEND_BLOCKS];
    int kernel_of_pass[BLEND_KERNELS];
    bit foreground;
    int kernels;
    int passes_per_kernel;
    int shift;
    int offset;
    top_row = 2 * strip;
    own_row = top_row / BLOCK_SIZE;
    own_column = x / BLOCK_SIZE;
    column = x % BLOCK_SIZE;
    foreground = blocks[own_row][own_column].foreground;
    shift = int'(output_shift);
    offset = int'(output_offset);
    if (plan.foreground != foreground) begin
      errors.add_at(cycle, $sformatf(
                    "plan of column %0d strip %0d has foreground %0b", x, strip, plan.foreground));
    end
    pixel_terms(top_row, x, term_tag, term_bin, term_kept);
    kernels = foreground ? int'(plan.kernels) : 1;
    if (foreground) kernels_seen[kernels]++;

    // Take each planned kernel's tag from the first block it names
    for (int kernel = 0; kernel < kernels; kernel++) begin
      kernel_of_pass[kernel] = term_tag[BLEND_OWN];
      for (int block = BLEND_BLOCKS - 1; block >= 0; block--) begin
        if (plan.blocks[kernel][block]) kernel_of_pass[kernel] = term_tag[block];
      end
    end

    // Queue the passes as the issue point sends them
    passes_per_kernel = (foreground && settings.quad) ? 4 : 2;
    for (int index = 0; index < passes_per_kernel * kernels; index++) begin
      drive_t drive;
      int kernel;
      int odd;
      int second;
      kernel = index / passes_per_kernel;
      odd = (passes_per_kernel == 4) ? (index / 2) % 2 : 0;
      second = index % 2;
      drive.pass = '0;
      drive.pass.valid = 1'b1;
      drive.pass.foreground = foreground;
      drive.pass.odd = 1'(odd);
      drive.pass.negate = (odd == 1) && plan.negate[kernel];
      drive.pass.second = 1'(second);
      drive.pass.first = (kernel == 0);
      drive.pass.final_term = (kernel == kernels - 1);
      drive.pass.last = strip_last && (odd == 0) && (second == 1) && (kernel == kernels - 1);
      drive.pass.row = BLOCK_SHIFT'((top_row % BLOCK_SIZE) + second);
      drive.pass.column = BLOCK_SHIFT'(column);
      drive.pass.blocks = foreground ? plan.blocks[kernel] : '1;
      drive.acc = tree_result(kernel_of_pass[kernel], top_row + second, x, odd, settings.acc_bits);
      drive.step_first = (index == 0);
      drive_queue.push_back(drive);
    end

    // Expect the specification's four-term sums, sigma from the bins
    for (int lane = 0; lane < (settings.quad ? 2 : 1); lane++) begin
      for (int second = 0; second < 2; second++) begin
        longint sum;
        int value;
        sum = 0;
        for (int block = 0; block < BLEND_BLOCKS; block++) begin
          longint term;
          int difference;
          term = longint'(block_weight(block, (top_row % BLOCK_SIZE) + second, column)) *
              tree_result(term_tag[block], top_row + second, x, lane, settings.acc_bits);
          difference = term_bin[block] - term_bin[BLEND_OWN];
          if (lane == ODD_LANE && foreground) begin
            if (difference > 8 || difference < -8) begin
              term = -term;
              negated_terms++;
            end
            if (difference == 8 || difference == -8) eight_apart_terms++;
            if ((term_bin[block] >= 12 && term_bin[BLEND_OWN] <= 3) ||
                (term_bin[block] <= 3 && term_bin[BLEND_OWN] >= 12))
              seam_terms++;
            if (!term_kept[block]) far_background_terms++;
          end
          sum += term;
        end
        value = lane_byte(lane, foreground, sum, shift, offset);
        expect_byte(lane, value, (lane == EVEN_LANE) && strip_last && (second == 1), foreground);
      end
    end
  endtask

  // Run the planner over a frame, play the issue point, and compare every byte
  task automatic run_frame(case_t settings, output longint lead_after_run);
    int strips;
    int groups;
    int foreground_groups;
    int background_run;
    int waits;
    int claimed;
    longint take_cycle[$];
    int first_assign[$];
    int run_before[$];
    configure(settings);
    build_map(settings);
    frame_width  = SIZE_WIDTH'(settings.width);
    frame_height = SIZE_WIDTH'(settings.height);
    pool_delay   = settings.pool_delay;
    assign_count = 0;
    assign_cycle.delete();
    seam_terms = 0;
    eight_apart_terms = 0;
    far_background_terms = 0;
    strips = settings.height / 2;
    groups = settings.width / GROUP_STEPS;
    foreground_groups = 0;
    background_run = 0;
    waits = 0;
    lead_after_run = -1;

    @(posedge clk);
    plan_start <= 1'b1;
    plan_blend <= 1'b1;
    plan_busy  <= 1'b1;
    @(posedge clk);
    plan_start <= 1'b0;

    // Take each half block when the steps before it have been driven
    claimed = 0;
    for (int strip = 0; strip < strips; strip++) begin
      for (int half = 0; half < groups; half++) begin
        group_plan_t plan;
        @(negedge clk);
        while (drive_queue.size() > 1 || !group_valid) begin
          if (drive_queue.size() <= 1) waits++;
          @(negedge clk);
        end
        plan = group;
        group_take = 1'b1;
        if (plan.foreground) begin
          take_cycle.push_back(cycle);
          first_assign.push_back(claimed);
          run_before.push_back(background_run);
          claimed += int'(plan.kernels);
          foreground_groups++;
          background_run = 0;
        end else begin
          background_run++;
        end
        for (int step = 0; step < GROUP_STEPS; step++) begin
          queue_planned_step(settings, plan, strip, half * GROUP_STEPS + step,
                             half == groups - 1 && step == GROUP_STEPS - 1);
        end
        @(negedge clk);
        group_take = 1'b0;
      end
    end
    drain(settings.name);
    plan_busy <= 1'b0;

    // Measure how early the first kernel of a half block after six background blocks was claimed
    for (int index = 0; index < take_cycle.size(); index++) begin
      if (run_before[index] >= 2 * 6 && first_assign[index] < assign_cycle.size()) begin
        longint lead;
        lead = take_cycle[index] - assign_cycle[first_assign[index]];
        if (lead_after_run < 0 || lead < lead_after_run) lead_after_run = lead;
      end
    end
    if (group_valid) errors.add("planner offers a half block after the frame");
    tally.judge(settings.name, errors.count == 0, $sformatf(
                "%0dx%0d quad %0b, %0d foreground half blocks, %0d even and %0d odd bytes, odd at -128 %0d and 127 %0d, %0d negated terms, %0d across the seam, %0d exactly 8 bins apart, %0d from background or outside, %0d waits for a plan",
                settings.width,
                settings.height,
                settings.quad,
                foreground_groups,
                expect_queue[EVEN_LANE].size(),
                expect_queue[ODD_LANE].size(),
                odd_low,
                odd_high,
                negated_terms,
                seam_terms,
                eight_apart_terms,
                far_background_terms,
                waits
                ), $sformatf("%0d errors", errors.count));
    clear_expected();
  endtask

  function automatic case_t make_case(string name, int tag_values, int background_percent);
    case_t settings;
    settings.name               = name;
    settings.steps              = 2000;
    settings.tag_values         = tag_values;
    settings.neighbour_percent  = 80;
    settings.background_percent = background_percent;
    settings.gap_percent        = 30;
    settings.acc_bits           = 0;
    settings.shift_low          = 6;
    settings.shift_high         = 14;
    settings.odd_shift_low      = 6;
    settings.odd_shift_high     = 14;
    settings.order              = ORDER_KERNEL;
    settings.quad               = 1'b0;
    settings.width              = 64;
    settings.height             = 64;
    settings.map                = MAP_RANDOM;
    settings.pool_delay         = 0;
    return settings;
  endfunction

  function automatic case_t make_frame(string name, map_e map, int width, int height, bit quad);
    case_t settings;
    settings                = make_case(name, 8, 25);
    settings.gap_percent    = 0;
    settings.acc_bits       = 20;
    settings.shift_low      = 11;
    settings.shift_high     = 13;
    settings.odd_shift_low  = 10;
    settings.odd_shift_high = 12;
    settings.quad           = quad;
    settings.width          = width;
    settings.height         = height;
    settings.map            = map;
    settings.pool_delay     = 2;
    return settings;
  endfunction

  initial begin
    case_t  settings;
    longint lead;
    longint lead_clear;
    flush         = 1'b0;
    quad          = 1'b0;
    pass          = '0;
    output_shift  = '0;
    output_offset = '0;
    fill_value    = '0;
    odd_shift     = '0;
    cycle         = 0;
    driven_acc    = 0;
    passes_driven = 0;
    gap_percent   = 0;
    plan_start    = 1'b0;
    plan_abort    = 1'b0;
    plan_blend    = 1'b0;
    plan_busy     = 1'b0;
    group_take    = 1'b0;
    frame_width   = 64;
    frame_height  = 64;
    pool_delay    = 0;
    assign_file   = '0;
    blocks_wide   = 4;
    blocks_high   = 4;
    clear_expected();
    u_clock.reset(4);

    $display("QUAD clear: one kernel per step, equal to plain mode");
    settings = make_case("one_kernel", 1, 0);
    run_case(settings);

    $display("QUAD clear: two to four kernels, back to back");
    settings = make_case("merged_back_to_back", 3, 0);
    settings.gap_percent = 0;
    run_case(settings);
    settings = make_case("distinct_kernels", 64, 0);
    settings.neighbour_percent = 100;
    run_case(settings);

    $display("QUAD clear: foreground and background steps mixed");
    settings = make_case("fill_between", 4, 40);
    run_case(settings);
    settings = make_case("fill_back_to_back", 4, 50);
    settings.gap_percent = 0;
    run_case(settings);

    $display("QUAD clear: rows summed one after the other");
    settings = make_case("row_order", 4, 20);
    settings.order = ORDER_ROW;
    run_case(settings);

    $display("QUAD clear: saturation and every output shift");
    settings = make_case("saturate_shift_0", 4, 10);
    settings.acc_bits = ACC_WIDTH;
    settings.shift_low = 0;
    settings.shift_high = 0;
    run_case(settings);
    for (int shift = 0; shift < 32; shift += 3) begin
      settings            = make_case($sformatf("shift_%0d", shift), 4, 10);
      settings.steps      = 300;
      settings.shift_low  = shift;
      settings.shift_high = shift;
      run_case(settings);
    end
    settings            = make_case("shift_31", 4, 10);
    settings.steps      = 300;
    settings.shift_low  = 31;
    settings.shift_high = 31;
    run_case(settings);
    settings = make_case("small_results", 4, 10);
    settings.acc_bits = 12;
    settings.shift_low = 0;
    settings.shift_high = 4;
    run_case(settings);

    $display("QUAD set: odd sums with free signs beside the even sums");
    settings = make_case("quad_one_kernel", 1, 0);
    settings.quad = 1'b1;
    run_case(settings);
    settings = make_case("quad_distinct_kernels", 64, 0);
    settings.neighbour_percent = 100;
    settings.quad = 1'b1;
    run_case(settings);
    settings = make_case("quad_fill_back_to_back", 4, 50);
    settings.gap_percent = 0;
    settings.quad = 1'b1;
    run_case(settings);
    settings = make_case("quad_saturate", 4, 10);
    settings.acc_bits = ACC_WIDTH;
    settings.odd_shift_low = 0;
    settings.odd_shift_high = 2;
    settings.quad = 1'b1;
    run_case(settings);
    if (odd_low == 0 || odd_high == 0) begin
      tally.judge("quad_saturate_both_ends", 1'b0, "", $sformatf(
                  "odd bytes at -128 %0d and 127 %0d", odd_low, odd_high));
    end
    for (int shift = 0; shift < 32; shift += 5) begin
      settings                = make_case($sformatf("quad_odd_shift_%0d", shift), 4, 10);
      settings.steps          = 300;
      settings.odd_shift_low  = shift;
      settings.odd_shift_high = shift;
      settings.quad           = 1'b1;
      run_case(settings);
    end
    settings                = make_case("quad_odd_shift_31", 4, 10);
    settings.steps          = 300;
    settings.odd_shift_low  = 31;
    settings.odd_shift_high = 31;
    settings.quad           = 1'b1;
    run_case(settings);

    $display("flush and reset in mid-traffic");
    settings = make_case("flush_midway", 4, 20);
    settings.steps = 40;
    run_stop(settings, 1'b0);
    settings = make_case("after_flush", 4, 20);
    run_case(settings);
    settings = make_case("quad_reset_midway", 4, 20);
    settings.steps = 40;
    settings.quad = 1'b1;
    run_stop(settings, 1'b1);
    settings = make_case("quad_after_reset", 4, 20);
    settings.quad = 1'b1;
    run_case(settings);

    $display("planner and weight stage over frames, signs from the bins");
    run_frame(make_frame("frame_random_64x64", MAP_RANDOM, 64, 64, 1'b1), lead);
    run_frame(make_frame("frame_random_64x64_quad_clear", MAP_RANDOM, 64, 64, 1'b0), lead);
    run_frame(make_frame("frame_seam_80x80", MAP_SEAM, 80, 80, 1'b1), lead);
    if (seam_terms == 0 || eight_apart_terms == 0 || negated_terms == 0) begin
      tally.judge("frame_seam_terms_seen", 1'b0, "", $sformatf(
                  "%0d across the seam, %0d exactly 8 apart, %0d negated",
                  seam_terms,
                  eight_apart_terms,
                  negated_terms
                  ));
    end
    run_frame(make_frame("frame_background_far_64x96", MAP_BACKGROUND_FAR, 64, 96, 1'b1), lead);
    if (far_background_terms == 0) begin
      tally.judge("frame_background_terms_seen", 1'b0, "", "no term from a background neighbour");
    end
    settings = make_frame("frame_saturate_64x64", MAP_SEAM, 64, 64, 1'b1);
    settings.acc_bits = ACC_WIDTH;
    settings.odd_shift_low = 0;
    settings.odd_shift_high = 1;
    run_frame(settings, lead);
    if (odd_low == 0 || odd_high == 0) begin
      tally.judge("frame_saturate_both_ends", 1'b0, "", $sformatf(
                  "odd bytes at -128 %0d and 127 %0d", odd_low, odd_high));
    end

    $display("planner lead after six background blocks, pool answering after %0d cycles",
             QUAD_LOAD_CYCLES);
    settings = make_frame("frame_background_run_128x64", MAP_BACKGROUND_RUN, 128, 64, 1'b1);
    settings.pool_delay = QUAD_LOAD_CYCLES;
    run_frame(settings, lead);
    settings =
        make_frame("frame_background_run_128x64_quad_clear", MAP_BACKGROUND_RUN, 128, 64, 1'b0);
    settings.pool_delay = QUAD_LOAD_CYCLES;
    run_frame(settings, lead_clear);
    tally.judge("lead_after_background_run",
                lead >= 3 * QUAD_LOAD_CYCLES && lead_clear >= 3 * QUAD_LOAD_CYCLES, $sformatf(
                "first kernel claimed at least %0d cycles (QUAD set) and %0d (QUAD clear) before its half block issues",
                lead,
                lead_clear
                ), $sformatf("leads %0d and %0d, below %0d", lead, lead_clear, 3 * QUAD_LOAD_CYCLES
                ));

    $display("%0d passes driven", passes_driven);
    tally.finish();
  end

  // Stop a hung test
  initial begin
    repeat (50 * WATCHDOG_CYCLES) @(posedge clk);
    tally.abandon("cycle limit reached");
  end

endmodule
