// Pass 3 filter types
package ngb_gabor_pkg;
  import ngb_pkg::*;

  // Window and normalization
  localparam int KERNEL_RADIUS = KERNEL_TAPS / 2;
  localparam int WINDOW_ROWS = FBUF_BANKS;
  localparam int WINDOW_COLS = KERNEL_TAPS;
  localparam int NORM_LANES = FBUF_BANKS / 2;
  localparam int NORM_WIDTH = 8;
  localparam int DIFF_WIDTH = PIXEL_WIDTH + 1;
  localparam int GAIN_WIDTH = 8;
  localparam int SCALED_WIDTH = DIFF_WIDTH + GAIN_WIDTH + 1;
  localparam int NORM_SHIFT = 5;
  localparam int NORM_ROUND = 2 ** (NORM_SHIFT - 1);
  localparam int PIXEL_INDEX_WIDTH = $clog2(PIXELS_PER_WORD);
  localparam int BLOCK_SHIFT = $clog2(BLOCK_SIZE);

  // Multiply and add tree
  localparam int PAIR_WIDTH = NORM_WIDTH + 1;
  localparam int PRODUCT_WIDTH = PAIR_WIDTH + COEF_WIDTH;
  localparam int ACC_WIDTH = 26;
  localparam int TREE_STAGES = 5;
  localparam int FULL_PAIRS = COEF_COUNT - 1;

  // Blend weights and sums
  localparam int BLEND_BLOCKS = 4;
  localparam int BLEND_OWN = 0;
  localparam int BLEND_HORIZONTAL = 1;
  localparam int BLEND_VERTICAL = 2;
  localparam int BLEND_DIAGONAL = 3;
  localparam int BLEND_KERNELS = BLEND_BLOCKS;
  localparam int BLEND_INDEX_WIDTH = $clog2(BLEND_KERNELS);
  localparam int BLEND_COUNT_WIDTH = $clog2(BLEND_KERNELS + 1);
  localparam int PLAN_GROUPS = 2;
  localparam int GROUP_STEPS = BLOCK_SIZE / 2;
  localparam int GROUP_SHIFT = $clog2(GROUP_STEPS);
  localparam int DISTANCE_WIDTH = BLOCK_SHIFT;
  localparam int WEIGHT_SHIFT = 10;
  localparam int WEIGHT_WIDTH = WEIGHT_SHIFT + 1;
  localparam int BLEND_SUM_WIDTH = ACC_WIDTH + WEIGHT_WIDTH;

  // Output bytes. The blend stage shifts by up to 41 bits, and its rounding
  // bit 40 lies above the blended sum, so the sum is widened by the shift.
  localparam int OUTPUT_SHIFT_WIDTH = 5;
  localparam int OUTPUT_AMOUNT_WIDTH = OUTPUT_SHIFT_WIDTH + 1;
  localparam int OUTPUT_ROUND_WIDTH = BLEND_SUM_WIDTH + OUTPUT_AMOUNT_WIDTH;
  localparam int PIXEL_MAX = 2 ** PIXEL_WIDTH - 1;
  localparam int ODD_MIN = -(2 ** (PIXEL_WIDTH - 1));
  localparam int ODD_MAX = 2 ** (PIXEL_WIDTH - 1) - 1;

  // Copies of the row select and of the add or subtract select, one for each
  // group of tree terms
  localparam int SELECT_GROUP_TERMS = 3;
  localparam int SELECT_COPIES = (COEF_COUNT + SELECT_GROUP_TERMS - 1) / SELECT_GROUP_TERMS;

  // Sequencing
  localparam int STEP_WIDTH = 9;
  localparam int STRIP_WIDTH = 8;
  localparam int BLOCK_COL_WIDTH = BLOCK_X_WIDTH;
  localparam int BLOCK_ROW_WIDTH = BLOCK_Y_WIDTH;
  localparam int BLOCK_ROW_COUNT_WIDTH = BLOCK_ROW_WIDTH + 1;
  localparam int CREDIT_WIDTH = $clog2(IMAGE_BUFFER_BYTES + 1);
  localparam int BYTES_PER_STEP = 2;
  localparam int PLAIN_PASSES = 2;
  localparam int QUAD_PASSES = 4;
  localparam int LOOKUPS = 3;
  localparam int LOOKUP_LOW = 0;
  localparam int LOOKUP_HIGH = 1;
  localparam int LOOKUP_OUTPUT = 2;

  // Cycles from issue to each stage. The tile request leaves one cycle after
  // issue, and its tile is in the tile register one cycle after it arrives.
  localparam int ISSUE_TO_COLUMN = TILE_LATENCY + 2;
  localparam int ISSUE_TO_SHIFT = ISSUE_TO_COLUMN + 3;
  localparam int ISSUE_TO_TREE = ISSUE_TO_SHIFT + 1;

  // One tree pass of a blended column step. An odd pass feeds the odd sums,
  // and a negated one subtracts its weighted term.
  typedef struct packed {
    logic                    valid;
    logic                    foreground;
    logic                    odd;
    logic                    negate;
    logic                    second;
    logic                    first;
    logic                    final_term;
    logic                    last;
    logic [BLOCK_SHIFT-1:0]  row;
    logic [BLOCK_SHIFT-1:0]  column;
    logic [BLEND_BLOCKS-1:0] blocks;
  } blend_pass_t;

  // Kernels of one half block, in the order the tree runs them
  typedef struct packed {
    logic                                           foreground;
    logic [BLEND_COUNT_WIDTH-1:0]                   kernels;
    logic [BLEND_KERNELS-1:0][POOL_INDEX_WIDTH-1:0] files;
    logic [BLEND_KERNELS-1:0][BLEND_BLOCKS-1:0]     blocks;
    logic [BLEND_KERNELS-1:0]                       negate;
  } group_plan_t;

  // Mean and gain of one block
  typedef struct packed {
    logic [PIXEL_WIDTH-1:0] mean;
    logic [GAIN_WIDTH-1:0]  gain;
  } block_scale_t;

  // Transforms of the kernel bin table. Transforms 4 to 7 are never chosen, so
  // a bin is found from the low bits of the transform.
  localparam int TABLE_TRANSFORM_WIDTH = 2;

  typedef enum logic [TABLE_TRANSFORM_WIDTH-1:0] {
    TRANSFORM_IDENTITY  = 2'd0,
    TRANSFORM_TRANSPOSE = 2'd1,
    TRANSFORM_ROTATE    = 2'd2,
    TRANSFORM_FLIP_ROWS = 2'd3
  } table_transform_e;

  // Orientation bins of the kernel bin table
  localparam int ORIENT_BINS = 2 ** ORIENT_BIN_WIDTH;
  localparam int ORIENT_COUNT_WIDTH = ORIENT_BIN_WIDTH + 1;
  localparam int ORIENT_QUARTER = ORIENT_BINS / 4;
  localparam int ORIENT_HALF = ORIENT_BINS / 2;
  localparam int ORIENT_THREE_QUARTERS = 3 * ORIENT_BINS / 4;
  localparam int CANONICAL_WIDTH = KERNEL_INDEX_WIDTH - FREQ_BIN_WIDTH;

  // Choose canonical kernel and transform of a bin
  function automatic kernel_tag_t kernel_of_bin(input logic [ORIENT_BIN_WIDTH-1:0] bin,
                                                input logic [FREQ_BIN_WIDTH-1:0] frequency);
    logic             [CANONICAL_WIDTH-1:0] canonical;
    table_transform_e                       transform;
    kernel_tag_t                            tag;
    if (bin <= ORIENT_BIN_WIDTH'(ORIENT_QUARTER)) begin
      canonical = CANONICAL_WIDTH'(bin);
      transform = TRANSFORM_IDENTITY;
    end else if (bin <= ORIENT_BIN_WIDTH'(ORIENT_HALF)) begin
      canonical = CANONICAL_WIDTH'(ORIENT_BIN_WIDTH'(ORIENT_HALF) - bin);
      transform = TRANSFORM_TRANSPOSE;
    end else if (bin <= ORIENT_BIN_WIDTH'(ORIENT_THREE_QUARTERS)) begin
      canonical = CANONICAL_WIDTH'(bin - ORIENT_BIN_WIDTH'(ORIENT_HALF));
      transform = TRANSFORM_ROTATE;
    end else begin
      canonical = CANONICAL_WIDTH'(ORIENT_COUNT_WIDTH'(ORIENT_BINS) - ORIENT_COUNT_WIDTH'(bin));
      transform = TRANSFORM_FLIP_ROWS;
    end
    tag.kernel = {canonical, frequency};
    tag.transform = TRANSFORM_WIDTH'(transform);
    return tag;
  endfunction

  // Find the bin of a canonical kernel and transform, the inverse of the table above
  function automatic logic [ORIENT_BIN_WIDTH-1:0] bin_of_kernel(input kernel_tag_t tag);
    logic [ORIENT_BIN_WIDTH-1:0] canonical;
    logic [ORIENT_BIN_WIDTH-1:0] bin;
    canonical = ORIENT_BIN_WIDTH'(tag.kernel[KERNEL_INDEX_WIDTH-1:FREQ_BIN_WIDTH]);
    case (table_transform_e'(tag.transform[TABLE_TRANSFORM_WIDTH-1:0]))
      TRANSFORM_IDENTITY: bin = canonical;
      TRANSFORM_TRANSPOSE: bin = ORIENT_BIN_WIDTH'(ORIENT_HALF) - canonical;
      TRANSFORM_ROTATE: bin = ORIENT_BIN_WIDTH'(ORIENT_HALF) + canonical;
      TRANSFORM_FLIP_ROWS:
      bin = ORIENT_BIN_WIDTH'(ORIENT_COUNT_WIDTH'(ORIENT_BINS) - ORIENT_COUNT_WIDTH'(canonical));
    endcase
    return bin;
  endfunction

  // Kernel choice of one block
  typedef struct packed {
    logic                          foreground;
    logic [KERNEL_INDEX_WIDTH-1:0] kernel;
    logic [TRANSFORM_WIDTH-1:0]    transform;
  } block_kernel_t;

  // Half a column to take from the tile
  typedef struct packed {
    logic                         valid;
    logic                         half;
    logic [PIXEL_INDEX_WIDTH-1:0] pixel;
  } column_slot_t;

  // One cycle of an issued column step
  typedef struct packed {
    logic valid;
    logic second;
    logic odd;
    logic shift;
    logic output_valid;
    logic foreground;
    logic advance;
    logic strip_last;
  } step_event_t;

  // Round and shift. A shift of 0 adds no rounding bit.
  function automatic logic signed [OUTPUT_ROUND_WIDTH-1:0] round_shift(
      input logic signed [OUTPUT_ROUND_WIDTH-1:0] value,
      input logic [OUTPUT_AMOUNT_WIDTH-1:0] amount);
    logic signed [OUTPUT_ROUND_WIDTH-1:0] rounded;
    rounded = value;
    if (amount != '0) begin
      rounded = rounded + (OUTPUT_ROUND_WIDTH'(1) <<< (amount - 1'b1));
    end
    return rounded >>> amount;
  endfunction

  // Round, shift, add offset and saturate
  function automatic logic [PIXEL_WIDTH-1:0] output_byte(
      input logic signed [OUTPUT_ROUND_WIDTH-1:0] value,
      input logic [OUTPUT_AMOUNT_WIDTH-1:0] amount, input logic [PIXEL_WIDTH-1:0] offset);
    logic signed [OUTPUT_ROUND_WIDTH-1:0] shifted;
    logic        [       PIXEL_WIDTH-1:0] result;
    shifted = round_shift(value, amount) + $signed(OUTPUT_ROUND_WIDTH'(offset));
    if (shifted < 0) begin
      result = '0;
    end else if (shifted > OUTPUT_ROUND_WIDTH'(PIXEL_MAX)) begin
      result = PIXEL_WIDTH'(PIXEL_MAX);
    end else begin
      result = PIXEL_WIDTH'(shifted);
    end
    return result;
  endfunction

  // Round, shift and saturate to a two's complement byte, without offset
  function automatic logic [PIXEL_WIDTH-1:0] odd_byte(
      input logic signed [OUTPUT_ROUND_WIDTH-1:0] value,
      input logic [OUTPUT_AMOUNT_WIDTH-1:0] amount);
    logic signed [OUTPUT_ROUND_WIDTH-1:0] shifted;
    logic        [       PIXEL_WIDTH-1:0] result;
    shifted = round_shift(value, amount);
    if (shifted < OUTPUT_ROUND_WIDTH'(ODD_MIN)) begin
      result = PIXEL_WIDTH'(ODD_MIN);
    end else if (shifted > OUTPUT_ROUND_WIDTH'(ODD_MAX)) begin
      result = PIXEL_WIDTH'(ODD_MAX);
    end else begin
      result = PIXEL_WIDTH'(shifted);
    end
    return result;
  endfunction

endpackage
