// Ningbo-GFB shared types
package ngb_pkg;

  // Frame geometry
  localparam int PIXEL_WIDTH = 8;
  localparam int BLOCK_SIZE = 16;
  localparam int MIN_FRAME_WIDTH = 64;
  localparam int MAX_FRAME_WIDTH = 256;
  localparam int MIN_FRAME_HEIGHT = 64;
  localparam int MAX_FRAME_HEIGHT = 400;
  localparam int SIZE_WIDTH = 9;
  localparam int ROW_WIDTH = 9;
  localparam int COL_WIDTH = 8;
  localparam int MAX_BLOCKS_X = MAX_FRAME_WIDTH / BLOCK_SIZE;
  localparam int MAX_BLOCKS_Y = MAX_FRAME_HEIGHT / BLOCK_SIZE;
  localparam int MAX_BLOCKS = MAX_BLOCKS_X * MAX_BLOCKS_Y;
  localparam int BLOCK_X_WIDTH = 4;
  localparam int BLOCK_Y_WIDTH = 5;
  localparam int BLOCK_INDEX_WIDTH = 9;

  // Frame buffer
  localparam int FBUF_BANKS = 16;
  localparam int FBUF_BANK_WIDTH = 4;
  localparam int FBUF_DEPTH = 800;
  localparam int FBUF_ADDR_WIDTH = 10;
  localparam int FBUF_DATA_WIDTH = 64;
  localparam int FBUF_ROW_STRIDE = 32;
  localparam int COL_WORD_WIDTH = 5;
  localparam int PIXELS_PER_WORD = FBUF_DATA_WIDTH / PIXEL_WIDTH;
  localparam int TILE_ROW_WIDTH = 10;
  localparam int GATHER_SAMPLES = 4;
  localparam int GATHER_TAG_WIDTH = 16;
  localparam int TILE_LATENCY = 2;

  // Kernels
  localparam int KERNEL_COUNT = 40;
  localparam int KERNEL_INDEX_WIDTH = 6;
  localparam int KERNEL_WORDS = 10;
  localparam int KERNEL_SETS = 2;
  localparam int KERNEL_SET_WORDS = KERNEL_COUNT * KERNEL_WORDS;
  localparam int ODD_FIRST_WORD = KERNEL_SET_WORDS;
  localparam int KSRAM_DEPTH = KERNEL_SETS * KERNEL_SET_WORDS;
  localparam int KSRAM_ADDR_WIDTH = 10;
  localparam int KSRAM_DATA_WIDTH = 128;
  localparam int COEF_WIDTH = 10;
  localparam int COEF_COUNT = 113;
  localparam int ODD_COEF_COUNT = COEF_COUNT - 1;
  localparam int COEFS_PER_WORD = 12;
  localparam int KERNEL_TAPS = 15;
  localparam int TRANSFORM_WIDTH = 3;
  localparam int WINDOW_WORD_WIDTH = 12;
  localparam int POOL_FILES = 6;
  localparam int POOL_INDEX_WIDTH = 3;

  // Block map
  localparam int BMAP_DEPTH = MAX_BLOCKS;
  localparam int BMAP_CLIENTS = 5;
  localparam int BMAP_ORIENT = 0;
  localparam int BMAP_SEGM = 1;
  localparam int BMAP_FREQ = 2;
  localparam int BMAP_GABOR = 3;
  localparam int BMAP_WDMA = 4;
  localparam int RECORD_WIDTH = 32;
  localparam int ORIENT_BIN_WIDTH = 4;
  localparam int FREQ_BIN_WIDTH = 3;

  // Binarization and thinning store, one bank per row parity
  localparam int THIN_BANKS = 2;
  localparam int THIN_WORD_WIDTH = 64;
  localparam int THIN_ROW_WORDS = MAX_FRAME_WIDTH / THIN_WORD_WIDTH;
  localparam int THIN_WORD_INDEX_WIDTH = 2;
  localparam int THIN_BANK_DEPTH = MAX_FRAME_HEIGHT / THIN_BANKS * THIN_ROW_WORDS;
  localparam int THIN_ADDR_WIDTH = 10;
  localparam int THIN_ITERATION_WIDTH = 4;
  localparam int THIN_MAX_ITERATIONS = 15;

  // Output and odd output shifts
  localparam int SHIFT_FIELD_WIDTH = 5;

  // Write buffer of each image, one credit return frees this many bytes
  localparam int IMAGE_BUFFER_BYTES = 512;
  localparam int CREDIT_RETURN_BYTES = 8;

  // Bus widths
  localparam int APB_ADDR_WIDTH = 15;
  localparam int APB_DATA_WIDTH = 32;
  localparam int AXI_ADDR_WIDTH = 32;
  localparam int AXI_DATA_WIDTH = 64;
  localparam int AXI_STRB_WIDTH = AXI_DATA_WIDTH / 8;
  localparam int AXI_ID_WIDTH = 4;
  localparam int AXI_LEN_WIDTH = 8;
  localparam int AXIS_DATA_WIDTH = 16;

  // AXI constants
  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_8_BYTES = 3'd3;
  localparam logic [3:0] AXI_CACHE_MODIFIABLE = 4'b0011;
  localparam logic [1:0] AXI_RESP_OKAY = 2'b00;
  localparam logic [1:0] AXI_RESP_SLVERR = 2'b10;
  localparam logic [1:0] AXI_RESP_DECERR = 2'b11;

  // Block sums width
  localparam int GRAD_SUM_WIDTH = 29;
  localparam int PIXEL_SUM_WIDTH = 16;
  localparam int SQUARE_SUM_WIDTH = 24;
  localparam int COHERENCE_WIDTH = 8;

  // Job phases
  typedef enum logic [3:0] {
    PHASE_IDLE   = 4'd0,
    PHASE_CHECK  = 4'd1,
    PHASE_FILL   = 4'd2,
    PHASE_PASS1  = 4'd3,
    PHASE_FIELD  = 4'd4,
    PHASE_PASS2  = 4'd5,
    PHASE_FILLIN = 4'd6,
    PHASE_PASS3  = 4'd7,
    PHASE_DRAIN  = 4'd8,
    PHASE_ABORT  = 4'd9,
    PHASE_KLOAD  = 4'd10,
    PHASE_PASS4  = 4'd11
  } phase_e;

  // Error causes
  typedef enum logic [3:0] {
    CAUSE_NONE        = 4'd0,
    CAUSE_SIZE        = 4'd1,
    CAUSE_ALIGN       = 4'd2,
    CAUSE_KERNELS     = 4'd3,
    CAUSE_READ        = 4'd4,
    CAUSE_KERNEL_READ = 4'd5,
    CAUSE_WRITE       = 4'd6,
    CAUSE_FRAME       = 4'd7,
    CAUSE_PROTOCOL    = 4'd8
  } cause_e;

  // Gated units
  typedef enum logic [3:0] {
    UNIT_FILL   = 4'd0,
    UNIT_FBUF   = 4'd1,
    UNIT_GRAD   = 4'd2,
    UNIT_ORIENT = 4'd3,
    UNIT_SEGM   = 4'd4,
    UNIT_FREQ   = 4'd5,
    UNIT_KBANK  = 4'd6,
    UNIT_GABOR  = 4'd7,
    UNIT_WDMA   = 4'd8,
    UNIT_BMAP   = 4'd9,
    UNIT_THIN   = 4'd10
  } unit_e;
  localparam int UNIT_COUNT = 11;

  // Shadowed job configuration
  typedef struct packed {
    logic                            thin;
    logic [PIXEL_WIDTH-1:0]          thin_threshold;
    logic                            thin_polarity;
    logic [THIN_ITERATION_WIDTH-1:0] thin_max_iterations;
    logic [AXI_ADDR_WIDTH-1:0]       bin_base;
    logic [AXI_ADDR_WIDTH-1:0]       skel_base;
    logic                            quad;
    logic                            blend;
    logic [SIZE_WIDTH-1:0]           width;
    logic [SIZE_WIDTH-1:0]           height;
    logic [15:0]                     variance_threshold;
    logic [COHERENCE_WIDTH-1:0]      coherence_threshold;
    logic [7:0]                      target_deviation;
    logic [FREQ_BIN_WIDTH-1:0]       default_frequency;
    logic [SHIFT_FIELD_WIDTH-1:0]    output_shift;
    logic [7:0]                      output_offset;
    logic [7:0]                      fill_value;
    logic [SHIFT_FIELD_WIDTH-1:0]    odd_shift;
    logic [AXI_ADDR_WIDTH-1:0]       frame_base;
    logic [AXI_ADDR_WIDTH-1:0]       image_base;
    logic [AXI_ADDR_WIDTH-1:0]       map_base;
    logic [AXI_ADDR_WIDTH-1:0]       odd_base;
  } job_config_t;

  // Block record, also the map format in memory
  typedef struct packed {
    logic [7:0]                  gain;
    logic [7:0]                  mean;
    logic [COHERENCE_WIDTH-1:0]  coherence;
    logic                        foreground;
    logic [FREQ_BIN_WIDTH-1:0]   frequency;
    logic [ORIENT_BIN_WIDTH-1:0] orientation;
  } block_record_t;

  // Record field masks
  localparam logic [RECORD_WIDTH-1:0] MASK_ORIENTATION = 32'h0000_000F;
  localparam logic [RECORD_WIDTH-1:0] MASK_FREQUENCY = 32'h0000_0070;
  localparam logic [RECORD_WIDTH-1:0] MASK_FOREGROUND = 32'h0000_0080;
  localparam logic [RECORD_WIDTH-1:0] MASK_COHERENCE = 32'h0000_FF00;
  localparam logic [RECORD_WIDTH-1:0] MASK_MEAN = 32'h00FF_0000;
  localparam logic [RECORD_WIDTH-1:0] MASK_GAIN = 32'hFF00_0000;

  // Per-block pass 1 sums
  typedef struct packed {
    logic [GRAD_SUM_WIDTH-1:0]        gxx;
    logic [GRAD_SUM_WIDTH-1:0]        gyy;
    logic signed [GRAD_SUM_WIDTH-1:0] gxy;
    logic [PIXEL_SUM_WIDTH-1:0]       pixel_sum;
    logic [SQUARE_SUM_WIDTH-1:0]      square_sum;
  } block_sums_t;

  // Block-map client request
  typedef struct packed {
    logic                         write;
    logic [BLOCK_INDEX_WIDTH-1:0] address;
    logic [RECORD_WIDTH-1:0]      write_data;
    logic [RECORD_WIDTH-1:0]      write_mask;
  } bmap_request_t;

  // Frame-buffer tile request
  typedef struct packed {
    logic signed [TILE_ROW_WIDTH-1:0] first_row;
    logic [COL_WORD_WIDTH-1:0]        col_word;
  } tile_request_t;

  // Kernel and transform of one coefficient file
  typedef struct packed {
    logic [KERNEL_INDEX_WIDTH-1:0] kernel;
    logic [TRANSFORM_WIDTH-1:0]    transform;
  } kernel_tag_t;

  // Frame-buffer gather sample
  typedef struct packed {
    logic [ROW_WIDTH-1:0] row;
    logic [COL_WIDTH-1:0] col;
  } gather_sample_t;

  // Error report from a unit
  typedef struct packed {
    cause_e                    cause;
    logic [AXI_ADDR_WIDTH-1:0] address;
  } error_report_t;

endpackage
