// Pass 3 blend weight stage test

module tb_gabor_blend;
  import ngb_pkg::*;
  import ngb_gabor_pkg::*;
  import ngb_unit_pkg::*;

  localparam int SEED = 11;
  localparam int WATCHDOG_CYCLES = 200_000;
  // Cycles from a row's last tree pass to its byte: tree, product, sum, output
  localparam int LATENCY = TREE_STAGES + 3;
  localparam longint ACC_MAX = 2 ** (ACC_WIDTH - 1) - 1;
  localparam longint ACC_MIN = -(2 ** (ACC_WIDTH - 1));

  typedef enum int {
    ORDER_KERNEL,
    ORDER_ROW
  } order_e;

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
    order_e order;
  } case_t;

  // One pass to drive and its tree result
  typedef struct {
    blend_pass_t pass;
    longint      acc;
  } drive_t;

  // One byte to expect
  typedef struct {
    longint cycle;
    int     value;
    bit     last;
  } expect_t;

  logic clk;
  logic rst_n;

  ngb_unit_clock u_clock (
      .o_clk  (clk),
      .o_rst_n(rst_n)
  );

  logic                          flush;
  logic        [            4:0] output_shift;
  logic        [PIXEL_WIDTH-1:0] output_offset;
  logic        [PIXEL_WIDTH-1:0] fill_value;
  blend_pass_t                   pass;
  logic signed [  ACC_WIDTH-1:0] acc;
  logic                          pixel_valid;
  logic        [PIXEL_WIDTH-1:0] pixel;
  logic                          pixel_last;
  logic                          enable;
  logic                          empty;

  ngb_gabor_blend u_blend (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_flush        (flush),
      .i_output_shift (output_shift),
      .i_output_offset(output_offset),
      .i_fill_value   (fill_value),
      .i_odd_shift    ('0),
      .i_pass         (pass),
      .i_acc          (acc),
      .o_pixel_valid  (pixel_valid),
      .o_pixel        (pixel),
      .o_pixel_last   (pixel_last),
      .o_odd_valid    (),
      .o_odd_pixel    (),
      .o_enable       (enable),
      .o_empty        (empty)
  );

  ngb_unit_tally tally = new("gabor_blend");
  ngb_unit_errors errors = new("error", 10);
  ngb_unit_random random = new(SEED);

  // Driver and monitor state
  drive_t drive_queue[$];
  expect_t expect_queue[$];
  longint cycle;
  longint driven_acc;
  logic signed [ACC_WIDTH-1:0] acc_line[1:TREE_STAGES];
  int gap_percent;
  int bytes_seen;
  int passes_driven;
  int finals_driven;
  int unsaturated;
  int kernels_seen[1:BLEND_KERNELS];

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

  // Build the passes of one column step and the bytes they must give
  task automatic queue_step(case_t settings, bit strip_last);
    int tags[BLEND_BLOCKS];
    int kernel_tag[BLEND_KERNELS];
    logic [BLEND_BLOCKS-1:0] kernel_blocks[BLEND_KERNELS];
    int block_kernel[BLEND_BLOCKS];
    longint kernel_acc[BLEND_KERNELS][2];
    int kernels;
    int top_row;
    int column;
    bit foreground;
    int shift;
    int offset;
    int acc_bits;
    shift = int'(output_shift);
    // Keep most bytes clear of saturation unless the case sets a width
    acc_bits = settings.acc_bits;
    if (acc_bits == 0) acc_bits = (shift + 8 < ACC_WIDTH) ? shift + 8 : ACC_WIDTH;
    offset = int'(output_offset);
    foreground = random.range(99, 0) >= settings.background_percent;
    top_row = 2 * random.range(7, 0);
    column = random.range(15, 0);

    // Choose the four kernels, a missing neighbour takes the own kernel
    for (int block = 0; block < BLEND_BLOCKS; block++) begin
      tags[block] = random.range(settings.tag_values - 1, 0);
      if (block != BLEND_OWN && random.range(99, 0) >= settings.neighbour_percent) begin
        tags[block] = tags[BLEND_OWN];
      end
    end

    // Merge equal kernels in block order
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
        kernels++;
      end
      kernel_blocks[found][block] = 1'b1;
      block_kernel[block] = found;
    end
    if (!foreground) begin
      kernels = 1;
      kernel_blocks[0] = '1;
    end
    kernels_seen[kernels]++;

    // Draw the tree results and the expected bytes of both rows
    for (int kernel = 0; kernel < kernels; kernel++) begin
      for (int second = 0; second < 2; second++) begin
        kernel_acc[kernel][second] = random_acc(acc_bits);
      end
    end

    // Queue the passes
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
      drive.acc             = kernel_acc[kernel][second];
      drive_queue.push_back(drive);
    end

    // Expect the four-term sum of each row
    for (int second = 0; second < 2; second++) begin
      expect_t expected;
      longint  sum;
      sum = 0;
      for (int block = 0; block < BLEND_BLOCKS; block++) begin
        sum += longint'(block_weight(block, top_row + second, column)) *
            kernel_acc[block_kernel[block]][second];
      end
      expected.cycle = -1;
      expected.last  = strip_last && (second == 1);
      if (!foreground) begin
        expected.value = int'(fill_value);
      end else begin
        expected.value = blended_byte(sum, shift, offset);
        if (expected.value != 0 && expected.value != 255) unsaturated++;
        // One kernel alone must give the plain-mode byte
        if (kernels == 1 && expected.value != plain_byte(
                kernel_acc[0][second], shift, offset
            )) begin
          errors.add($sformatf(
                     "model: one kernel gives %0d, plain mode %0d",
                     expected.value,
                     plain_byte(
                         kernel_acc[0][second], shift, offset
                     )
                     ));
        end
      end
      expect_queue.push_back(expected);
    end
  endtask

  // Drive one queued pass per cycle, with gaps between steps, and check bytes
  int expect_index;

  always @(posedge clk) begin
    // Check the byte of the cycle that ended
    if (rst_n && !flush && pixel_valid) begin
      bytes_seen++;
      if (expect_index >= expect_queue.size()) begin
        errors.add_at(cycle, "byte without a row");
      end else begin
        expect_t expected;
        expected = expect_queue[expect_index];
        if (expected.cycle != cycle) begin
          errors.add_at(cycle, $sformatf("byte %0d due at cycle %0d", expect_index, expected.cycle
                        ));
        end
        if (int'(pixel) != expected.value || pixel_last != expected.last) begin
          errors.add_at(cycle, $sformatf(
                        "byte %0d is %0d last %0b, expected %0d last %0b",
                        expect_index,
                        pixel,
                        pixel_last,
                        expected.value,
                        expected.last
                        ));
        end
        expect_index++;
      end
    end

    // Move the tree results
    acc_line[1] <= ACC_WIDTH'(driven_acc);
    for (int stage = 2; stage <= TREE_STAGES; stage++) begin
      acc_line[stage] <= acc_line[stage-1];
    end
    cycle++;

    // Drive the next pass, a step's passes back to back
    driven_acc = random_bits();
    if (drive_queue.size() != 0 && (!drive_queue[0].pass.first || drive_queue[0].pass.second ||
                                    random.range(
            99, 0
        ) >= gap_percent)) begin
      drive_t drive;
      drive = drive_queue.pop_front();
      pass <= drive.pass;
      driven_acc = drive.acc;
      passes_driven++;
      if (drive.pass.final_term) begin
        expect_queue[finals_driven].cycle = cycle + longint'(LATENCY);
        finals_driven++;
      end
    end else begin
      pass <= '0;
    end
  end

  // Run one case and compare every byte
  task automatic run_case(case_t settings);
    int watchdog;
    output_shift  = 5'(random.range(settings.shift_high, settings.shift_low));
    output_offset = 8'(random.range(255, 0));
    fill_value    = 8'(random.range(255, 0));
    gap_percent   = settings.gap_percent;
    kernels_seen  = '{default: 0};
    unsaturated   = 0;
    errors.clear();
    for (int step = 0; step < settings.steps; step++) begin
      queue_step(settings, step == settings.steps - 1);
    end
    watchdog = 0;
    while ((drive_queue.size() != 0 || expect_index < expect_queue.size()) &&
           watchdog < WATCHDOG_CYCLES) begin
      @(posedge clk);
      watchdog++;
    end
    if (watchdog >= WATCHDOG_CYCLES) tally.abandon($sformatf("%s did not finish", settings.name));
    repeat (2) @(posedge clk);
    if (!empty) errors.add("stage not empty after the last byte");
    tally.judge(settings.name, errors.count == 0, $sformatf(
                "%0d bytes (%0d unsaturated), shift %0d, steps with 1 to 4 kernels %0d %0d %0d %0d",
                expect_queue.size(),
                unsaturated,
                output_shift,
                kernels_seen[1],
                kernels_seen[2],
                kernels_seen[3],
                kernels_seen[4]
                ), $sformatf("%0d errors", errors.count));
    expect_queue.delete();
    expect_index  = 0;
    bytes_seen    = 0;
    finals_driven = 0;
  endtask

  // Stop a stream in mid-traffic by flush or reset, then check the stage is empty
  task automatic run_stop(case_t settings, bit use_reset);
    int stop_after;
    output_shift  = 5'(random.range(settings.shift_high, settings.shift_low));
    output_offset = 8'(random.range(255, 0));
    gap_percent   = settings.gap_percent;
    errors.clear();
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
    if (pixel_valid || !empty) errors.add("stage still busy after the stop");
    repeat (LATENCY + 2) begin
      @(posedge clk);
      if (pixel_valid) errors.add_at(cycle, "byte after the stop");
    end
    tally.judge(settings.name, errors.count == 0, $sformatf("stopped after %0d cycles", stop_after),
                $sformatf("%0d errors", errors.count));
    expect_queue.delete();
    expect_index  = 0;
    bytes_seen    = 0;
    finals_driven = 0;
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
    settings.order              = ORDER_KERNEL;
    return settings;
  endfunction

  initial begin
    case_t settings;
    flush         = 1'b0;
    pass          = '0;
    output_shift  = '0;
    output_offset = '0;
    fill_value    = '0;
    cycle         = 0;
    driven_acc    = 0;
    expect_index  = 0;
    bytes_seen    = 0;
    finals_driven = 0;
    passes_driven = 0;
    gap_percent   = 0;
    u_clock.reset(4);

    $display("one kernel per step, equal to plain mode");
    settings = make_case("one_kernel", 1, 0);
    run_case(settings);

    $display("two to four kernels, back to back");
    settings = make_case("merged_back_to_back", 3, 0);
    settings.gap_percent = 0;
    run_case(settings);
    settings = make_case("distinct_kernels", 64, 0);
    settings.neighbour_percent = 100;
    run_case(settings);

    $display("foreground and background steps mixed");
    settings = make_case("fill_between", 4, 40);
    run_case(settings);
    settings = make_case("fill_back_to_back", 4, 50);
    settings.gap_percent = 0;
    run_case(settings);

    $display("rows summed one after the other");
    settings = make_case("row_order", 4, 20);
    settings.order = ORDER_ROW;
    run_case(settings);

    $display("saturation and every output shift");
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

    $display("flush and reset in mid-traffic");
    settings = make_case("flush_midway", 4, 20);
    settings.steps = 40;
    run_stop(settings, 1'b0);
    settings = make_case("after_flush", 4, 20);
    run_case(settings);
    settings = make_case("reset_midway", 4, 20);
    settings.steps = 40;
    run_stop(settings, 1'b1);
    settings = make_case("after_reset", 4, 20);
    run_case(settings);

    $display("%0d passes driven", passes_driven);
    tally.finish();
  end

  // Stop a hung test
  initial begin
    repeat (50 * WATCHDOG_CYCLES) @(posedge clk);
    tally.abandon("cycle limit reached");
  end

endmodule
