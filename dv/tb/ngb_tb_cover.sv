// Ningbo-GFB port coverage
module ngb_tb_cover
  import ngb_pkg::*;
  import ngb_tb_pkg::*;
  import ngb_model_dpi_pkg::*;
(
    ngb_tb_if bus
);

  localparam int WRITE_LIMIT = 4;
  localparam int READ_LIMIT = 4;
  localparam int BIN_SPAN = 4096;
  localparam int ANGLE_OFFSET = 34816;
  localparam int HALF_TURN = 32768;

  // Event codes of the AXI channels
  localparam int AXI_AW_STALL = 0;
  localparam int AXI_W_STALL = 1;
  localparam int AXI_B_WAIT_FULL = 2;
  localparam int AXI_W_BEFORE_AW = 3;
  localparam int AXI_AR_STALL = 4;
  localparam int AXI_R_GAP = 5;
  localparam int AXI_R_WAIT_FULL = 6;

  // Event codes of the stream
  localparam int STREAM_GAP = 0;
  localparam int STREAM_DROPPED = 1;
  localparam int STREAM_TLAST_MISSING = 2;
  localparam int STREAM_TLAST_EARLY = 3;
  localparam int STREAM_TUSER_MID = 4;
  localparam int STREAM_NOT_TAKEN = 5;

  // Sources of a frequency bin, as ngb_dpi_trace_fill_round returns them
  localparam int SOURCE_SEARCH = 0;
  localparam int SOURCE_DEFAULT = 5;

  // Positions of an angle against the bin edges
  localparam int ANGLE_INSIDE = 0;
  localparam int ANGLE_BELOW_EDGE = 1;
  localparam int ANGLE_ABOVE_EDGE = 2;
  localparam int ANGLE_ZERO_VECTOR = 3;

  // Sides of the 0/180 degree wrap inside bin 0
  localparam int WRAP_NONE = 0;
  localparam int WRAP_BELOW_180 = 1;
  localparam int WRAP_ABOVE_0 = 2;

  // Block edges and corners of a finished map
  localparam int EDGE_BACK_TO_FORE = 0;
  localparam int EDGE_FORE_TO_BACK = 1;
  localparam int CORNER_TOP_LEFT = 2;
  localparam int CORNER_TOP_RIGHT = 3;
  localparam int CORNER_BOTTOM_LEFT = 4;
  localparam int CORNER_BOTTOM_RIGHT = 5;

  // Terms of a blended pixel, in the order of the merge pattern
  localparam int TERMS = 4;

  // Job sequences of blend mode
  localparam int SEQUENCE_BLEND_AFTER_PLAIN = 0;
  localparam int SEQUENCE_PLAIN_AFTER_BLEND = 1;
  localparam int SEQUENCE_BLEND_AFTER_KERNELS = 2;
  localparam int SEQUENCE_ABORT_WRITING = 3;
  localparam int SEQUENCE_TRANSFORM_ONLY = 4;

  // Quad jobs, extreme odd bytes and write bursts of both images held by the W channel
  localparam int QUAD_PLAIN = 0;
  localparam int QUAD_BLEND = 1;
  localparam int ODD_LOWEST = 8'h80;
  localparam int ODD_HIGHEST = 8'h7F;
  localparam int LANES_BOTH_WAITING = 0;

  // Thinning jobs by mode, how pass 4 stopped, the passes that feed a bit image, the bit images
  localparam int THIN_PLAIN = 0;
  localparam int THIN_BLEND = 1;
  localparam int THIN_QUAD = 2;
  localparam int THIN_BLEND_QUAD = 3;
  localparam int STOP_MAX_ITER = 0;
  localparam int STOP_CONVERGED = 1;
  localparam int STOP_ZERO = 2;
  localparam int PASS_FIRST = 0;
  localparam int PASS_READ_OUT = 1;
  localparam int PASS_BINARY_READ = 2;
  localparam int PASS_SKELETON_READ = 3;
  localparam int IMAGE_BINARY = 0;
  localparam int IMAGE_SKELETON = 1;
  localparam int BIT_WORD = 64;
  localparam int BIT_ROW_WORDS = MAX_FRAME_WIDTH / BIT_WORD;
  localparam int BIT_WORDS = MAX_FRAME_HEIGHT * BIT_ROW_WORDS;

  // Operations that own the read master
  localparam int MODE_IDLE = 0;
  localparam int MODE_JOB = 1;
  localparam int MODE_KLOAD = 2;

  //---------------------------------------------------------------------------
  // Covergroups
  //---------------------------------------------------------------------------
  covergroup cover_record with function sample (int orientation, bit foreground);
    cp_orientation: coverpoint orientation {bins bin[] = {[0 : 15]};}
    cp_foreground: coverpoint foreground {bins background = {0}; bins foreground = {1};}
  endgroup

  covergroup cover_angle with function sample (int position, int wrap);
    cp_position: coverpoint position {
      bins below_edge = {ANGLE_BELOW_EDGE};
      bins above_edge = {ANGLE_ABOVE_EDGE};
      bins zero_vector = {ANGLE_ZERO_VECTOR};
    }
    cp_wrap: coverpoint wrap {bins below_180 = {WRAP_BELOW_180}; bins above_0 = {WRAP_ABOVE_0};}
  endgroup

  covergroup cover_frequency with function sample (int source, int frequency);
    cp_source: coverpoint source {
      bins search = {SOURCE_SEARCH};
      bins round_1 = {1};
      bins round_2 = {2};
      bins round_3 = {3};
      bins round_4 = {4};
      bins default_bin = {SOURCE_DEFAULT};
    }
    cp_search_bin: coverpoint frequency iff (source == SOURCE_SEARCH) {bins bin[] = {[0 : 7]};}
  endgroup

  covergroup cover_map with function sample (int code);
    cp_shape: coverpoint code {
      bins back_to_fore = {EDGE_BACK_TO_FORE};
      bins fore_to_back = {EDGE_FORE_TO_BACK};
      bins corner_top_left = {CORNER_TOP_LEFT};
      bins corner_top_right = {CORNER_TOP_RIGHT};
      bins corner_bottom_left = {CORNER_BOTTOM_LEFT};
      bins corner_bottom_right = {CORNER_BOTTOM_RIGHT};
    }
  endgroup

  covergroup cover_frame with function sample (int width, int height);
    cp_width: coverpoint width {
      bins smallest = {64}; bins between = {[65 : 255]}; bins largest = {256};
    }
    cp_height: coverpoint height {
      bins smallest = {64}; bins between = {[65 : 399]}; bins largest = {400};
    }
  endgroup

  covergroup cover_error_log with function sample (int cause, bit overflow);
    cp_cause: coverpoint cause {
      bins size = {CAUSE_SIZE};
      bins align = {CAUSE_ALIGN};
      bins kernels = {CAUSE_KERNELS};
      bins read = {CAUSE_READ};
      bins kernel_read = {CAUSE_KERNEL_READ};
      bins write = {CAUSE_WRITE};
      bins frame = {CAUSE_FRAME};
      bins protocol = {8};
    }
    cp_overflow: coverpoint overflow {bins overflow = {1};}
  endgroup

  covergroup cover_write_error with function sample (int response, int outstanding);
    cp_response: coverpoint response {
      bins slverr = {AXI_RESP_SLVERR}; bins decerr = {AXI_RESP_DECERR};
    }
    cp_outstanding: coverpoint outstanding {
      bins outstanding_1 = {1};
      bins outstanding_2 = {2};
      bins outstanding_3 = {3};
      bins outstanding_4 = {4};
    }
    x_response_outstanding: cross cp_response, cp_outstanding;
  endgroup

  covergroup cover_read_error with function sample (int mode, int response);
    cp_mode: coverpoint mode {bins fill = {MODE_JOB}; bins kernel_load = {MODE_KLOAD};}
    cp_response: coverpoint response {
      bins slverr = {AXI_RESP_SLVERR}; bins decerr = {AXI_RESP_DECERR};
    }
  endgroup

  covergroup cover_axi with function sample (int code);
    cp_event: coverpoint code {
      bins aw_stall = {AXI_AW_STALL};
      bins w_stall = {AXI_W_STALL};
      bins b_wait_full = {AXI_B_WAIT_FULL};
      bins w_before_aw = {AXI_W_BEFORE_AW};
      bins ar_stall = {AXI_AR_STALL};
      bins r_gap = {AXI_R_GAP};
      bins r_wait_full = {AXI_R_WAIT_FULL};
    }
  endgroup

  covergroup cover_stream with function sample (int code);
    cp_event: coverpoint code {
      bins gap = {STREAM_GAP};
      bins dropped_before_tuser = {STREAM_DROPPED};
      bins tlast_missing = {STREAM_TLAST_MISSING};
      bins tlast_early = {STREAM_TLAST_EARLY};
      bins tuser_mid = {STREAM_TUSER_MID};
      bins not_taken_after_frame = {STREAM_NOT_TAKEN};
    }
  endgroup

  // Merge pattern of a column step: the kernel numbers of own, horizontal, vertical and
  // diagonal, numbered in order of first appearance, as the hex digits of the value
  covergroup cover_blend with function sample (int kernels, int pattern);
    cp_kernels: coverpoint kernels {
      bins kernels_1 = {1}; bins kernels_2 = {2}; bins kernels_3 = {3}; bins kernels_4 = {4};
    }
    cp_pattern: coverpoint pattern {
      bins pattern_0000 = {'h0000};
      bins pattern_0001 = {'h0001};
      bins pattern_0010 = {'h0010};
      bins pattern_0011 = {'h0011};
      bins pattern_0012 = {'h0012};
      bins pattern_0100 = {'h0100};
      bins pattern_0101 = {'h0101};
      bins pattern_0102 = {'h0102};
      bins pattern_0110 = {'h0110};
      bins pattern_0111 = {'h0111};
      bins pattern_0112 = {'h0112};
      bins pattern_0120 = {'h0120};
      bins pattern_0121 = {'h0121};
      bins pattern_0122 = {'h0122};
      bins pattern_0123 = {'h0123};
    }
  endgroup

  // Neighbours that take the own kernel, the step before a background block, and LOAD_WAITS
  covergroup cover_blend_edge with function sample (
      int kernels,
      bit outside,
      bit background,
      bit before_background,
      bit beside_background,
      bit waits
  );
    cp_outside: coverpoint outside {bins outside = {1};}
    cp_background: coverpoint background {bins background = {1};}
    cp_before_background: coverpoint kernels iff (before_background) {
      bins kernels_1 = {1}; bins kernels_2 = {2}; bins kernels_3 = {3}; bins kernels_4 = {4};
    }
    cp_beside_background: coverpoint kernels iff (beside_background) {bins kernels_4 = {4};}
    cp_load_waits: coverpoint waits {bins seen = {1};}
  endgroup

  // Mode changes between jobs, a blend job after a kernel-SRAM write, an ABORT while a blend
  // job writes its image, and a column step with two kernels that differ in transform only
  covergroup cover_blend_jobs with function sample (int code);
    cp_sequence: coverpoint code {
      bins blend_after_plain = {SEQUENCE_BLEND_AFTER_PLAIN};
      bins plain_after_blend = {SEQUENCE_PLAIN_AFTER_BLEND};
      bins blend_after_kernels = {SEQUENCE_BLEND_AFTER_KERNELS};
      bins abort_writing = {SEQUENCE_ABORT_WRITING};
      bins transform_only = {SEQUENCE_TRANSFORM_ONLY};
    }
  endgroup

  // A START with QUAD set, with BLEND clear or set
  covergroup cover_quad with function sample (int code);
    cp_mode: coverpoint code {bins plain_quad = {QUAD_PLAIN}; bins blend_quad = {QUAD_BLEND};}
  endgroup

  // Transform of every foreground block of a complete quad map, which fixes its odd sign
  covergroup cover_quad_sign with function sample (int transform);
    cp_transform: coverpoint transform {
      bins transform_0_plus = {0};
      bins transform_1_minus = {1};
      bins transform_2_minus = {2};
      bins transform_3_plus = {3};
    }
  endgroup

  // Terms with sigma -1 in a half-block column step of a blend quad map equal to the model's,
  // and a background neighbour whose stored bin is more than 8 from the own bin
  covergroup cover_quad_sigma with function sample (int minus_terms, bit background_far);
    cp_minus_terms: coverpoint minus_terms {
      bins minus_1 = {1}; bins minus_2 = {2}; bins minus_3 = {3};
    }
    cp_background_far: coverpoint background_far {bins seen = {1};}
  endgroup

  // Odd bytes at both ends of their range, written over AW and W
  covergroup cover_odd_byte with function sample (int value);
    cp_extreme: coverpoint value {bins minus_128 = {ODD_LOWEST}; bins plus_127 = {ODD_HIGHEST};}
  endgroup

  // WVALID waits for WREADY while write bursts of both images have their address and not all
  // their data
  covergroup cover_lanes with function sample (int code);
    cp_stall: coverpoint code {bins both_waiting = {LANES_BOTH_WAITING};}
  endgroup

  cover_record record_cover = new();
  cover_angle angle_cover = new();
  cover_frequency frequency_cover = new();
  cover_map map_cover = new();
  cover_frame frame_cover = new();
  cover_error_log error_log_cover = new();
  cover_write_error write_error_cover = new();
  cover_read_error read_error_cover = new();
  cover_axi axi_cover = new();
  cover_stream stream_cover = new();
  cover_blend blend_cover = new();
  cover_blend_edge blend_edge_cover = new();
  cover_blend_jobs blend_jobs_cover = new();
  // A START with THIN set, in each combination of BLEND and QUAD
  covergroup cover_thin with function sample (int code);
    cp_mode: coverpoint code {
      bins thin_plain = {THIN_PLAIN};
      bins thin_blend = {THIN_BLEND};
      bins thin_quad = {THIN_QUAD};
      bins thin_blend_quad = {THIN_BLEND_QUAD};
    }
  endgroup

  // A complete skeleton equal to the replay of the binary image written beside it: how the
  // replay stopped, and a width that leaves the last word of each row partial
  covergroup cover_thin_result with function sample (int stop_reason, bit partial_word);
    cp_stop: coverpoint stop_reason {
      bins max_iter_reached = {STOP_MAX_ITER};
      bins converged = {STOP_CONVERGED};
      bins max_iter_zero = {STOP_ZERO};
    }
    cp_partial_word: coverpoint partial_word {bins seen = {1};}
  endgroup

  // A subiteration of such a replay that removed pixels
  covergroup cover_thin_removal with function sample (int subiteration);
    cp_subiteration: coverpoint subiteration {bins first = {0}; bins second = {1};}
  endgroup

  // WVALID waits for WREADY with a beat of a bit image, by the pass that feeds it
  covergroup cover_thin_stall with function sample (int pass);
    cp_pass: coverpoint pass {
      bins first_pass = {PASS_FIRST};
      bins read_out_pass = {PASS_READ_OUT};
      bins binary_read_pass = {PASS_BINARY_READ};
      bins skeleton_read_pass = {PASS_SKELETON_READ};
    }
  endgroup

  // A write response with SLVERR or DECERR to a burst of a bit image
  covergroup cover_thin_error with function sample (int response, int image);
    cp_response: coverpoint response {
      bins slverr = {AXI_RESP_SLVERR}; bins decerr = {AXI_RESP_DECERR};
    }
    cp_image: coverpoint image {bins binary = {IMAGE_BINARY}; bins skeleton = {IMAGE_SKELETON};}
    x_response_image: cross cp_response, cp_image;
  endgroup

  cover_quad quad_cover = new();
  cover_quad_sign quad_sign_cover = new();
  cover_quad_sigma quad_sigma_cover = new();
  cover_odd_byte odd_byte_cover = new();
  cover_lanes lanes_cover = new();
  cover_thin thin_cover = new();
  cover_thin_result thin_result_cover = new();
  cover_thin_removal thin_removal_cover = new();
  cover_thin_stall thin_stall_cover = new();
  cover_thin_error thin_error_cover = new();

  //---------------------------------------------------------------------------
  // Register state seen on APB
  //---------------------------------------------------------------------------
  typedef struct {
    bit [31:0]   address;
    int unsigned length;
    int unsigned beat;
  } burst_t;

  bit [31:0] register_width;
  bit [31:0] register_height;
  bit [31:0] register_map_base;
  bit [31:0] register_mode;
  bit [31:0] register_image_base;
  bit [31:0] register_odd_base;
  bit [31:0] register_odd_shift;
  bit [31:0] register_thin_ctrl;
  bit [31:0] register_bin_base;
  bit [31:0] register_skel_base;
  bit job_blend;
  bit job_quad;
  bit [31:0] job_image_base;
  bit [31:0] job_odd_base;
  int unsigned job_odd_shift;
  int unsigned job_pixels;
  int unsigned model_matches;
  int unsigned job_width;
  int unsigned job_height;
  bit [31:0] job_map_base;
  int unsigned job_blocks;
  int mode;
  bit size_sampled;

  // Bit images of the running thinning job, as written
  bit job_thin;
  int unsigned job_max_iterations;
  bit [31:0] job_bin_base;
  bit [31:0] job_skel_base;
  int unsigned job_bit_words;
  bit [BIT_WORD-1:0] bin_words[BIT_WORDS];
  bit [BIT_WORD-1:0] skel_words[BIT_WORDS];
  bit bin_seen[BIT_WORDS];
  bit skel_seen[BIT_WORDS];
  int unsigned bin_count;
  int unsigned skel_count;
  bit thin_replayed;
  // Rows of the replay, the image at the start of a subiteration and the one it writes
  bit [MAX_FRAME_WIDTH-1:0] thin_rows[MAX_FRAME_HEIGHT];
  bit [MAX_FRAME_WIDTH-1:0] thin_next[MAX_FRAME_HEIGHT];

  // Blend job sequence
  bit job_seen;
  bit kernels_written;
  bit abort_seen;
  bit map_started;
  int unsigned image_bursts;

  // Map records of the running job
  bit [31:0] records[MAX_BLOCKS];
  bit record_seen[MAX_BLOCKS];
  int unsigned records_seen;

  // Write channel
  burst_t write_bursts[$];
  bit [71:0] early_beats[$];
  int unsigned writes_outstanding;
  // Addresses of the bursts whose responses are due, in order
  bit [31:0] response_addresses[$];

  // Read channel
  int unsigned reads_outstanding;
  int unsigned read_beats;

  // Stream
  bit frame_started;
  bit frame_complete;
  int unsigned line_beat;
  int unsigned line_count;

  // Merge a register write under its strobes
  function automatic bit [31:0] merge(bit [31:0] old_value, bit [31:0] data, bit [3:0] strobe);
    bit [31:0] value = old_value;
    for (int i = 0; i < 4; i++) if (strobe[i]) value[8*i+:8] = data[8*i+:8];
    return value;
  endfunction

  // Copy the shadowed fields at START
  function automatic void start_job();
    if (job_seen && register_mode[0] && !job_blend)
      blend_jobs_cover.sample(SEQUENCE_BLEND_AFTER_PLAIN);
    if (job_seen && !register_mode[0] && job_blend)
      blend_jobs_cover.sample(SEQUENCE_PLAIN_AFTER_BLEND);
    if (register_mode[0] && kernels_written) blend_jobs_cover.sample(SEQUENCE_BLEND_AFTER_KERNELS);
    job_seen = 1'b1;
    kernels_written = 1'b0;
    abort_seen = 1'b0;
    map_started = 1'b0;
    image_bursts = 0;
    job_width = register_width[8:0];
    job_height = register_height[8:0];
    job_map_base = register_map_base;
    job_blend = register_mode[0];
    job_quad = register_mode[1];
    job_image_base = register_image_base;
    job_odd_base = register_odd_base;
    job_odd_shift = register_odd_shift[4:0];
    job_blocks = (job_width / BLOCK_SIZE) * (job_height / BLOCK_SIZE);
    if (job_blocks > MAX_BLOCKS) job_blocks = 0;
    job_pixels = job_blocks == 0 ? 0 : job_width * job_height;
    model_matches = 0;
    if (job_quad && job_blocks > 0) quad_cover.sample(job_blend ? QUAD_BLEND : QUAD_PLAIN);
    start_thin_job();
    mode = MODE_JOB;
    size_sampled = 1'b0;
    records_seen = 0;
    foreach (record_seen[i]) record_seen[i] = 1'b0;
    frame_started = 1'b0;
    frame_complete = 1'b0;
    line_beat = 0;
    line_count = 0;
  endfunction

  // Look at one APB transfer
  function automatic void apb_transfer();
    bit [APB_ADDR_WIDTH-1:0] address = {bus.paddr[APB_ADDR_WIDTH-1:2], 2'b00};
    if (bus.pwrite && !bus.pslverr) begin
      case (address)
        REG_WIDTH: register_width = merge(register_width, bus.pwdata, bus.pstrb);
        REG_HEIGHT: register_height = merge(register_height, bus.pwdata, bus.pstrb);
        REG_MAP_BASE: register_map_base = merge(register_map_base, bus.pwdata, bus.pstrb);
        REG_MODE: register_mode = merge(register_mode, bus.pwdata, bus.pstrb);
        REG_IMAGE_BASE: register_image_base = merge(register_image_base, bus.pwdata, bus.pstrb);
        REG_ODD_BASE: register_odd_base = merge(register_odd_base, bus.pwdata, bus.pstrb);
        REG_ODD_SHIFT: register_odd_shift = merge(register_odd_shift, bus.pwdata, bus.pstrb);
        REG_THIN_CTRL: register_thin_ctrl = merge(register_thin_ctrl, bus.pwdata, bus.pstrb);
        REG_BIN_BASE: register_bin_base = merge(register_bin_base, bus.pwdata, bus.pstrb);
        REG_SKEL_BASE: register_skel_base = merge(register_skel_base, bus.pwdata, bus.pstrb);
        REG_CTRL: begin
          if (bus.pstrb[0] && bus.pwdata[2:0] == CMD_START[2:0]) start_job();
          if (bus.pstrb[0] && (bus.pwdata[3:0] == CMD_KLOAD[3:0] ||
                               bus.pwdata[3:0] == CMD_KLOAD_ODD[3:0])) begin
            mode = MODE_KLOAD;
            kernels_written = 1'b1;
          end
          // Count the first ABORT of a blend job once it writes its image
          if (bus.pstrb[0] && bus.pwdata[2:0] == CMD_ABORT[2:0] && !abort_seen) begin
            if (job_blend && image_bursts > 0 && !map_started)
              blend_jobs_cover.sample(SEQUENCE_ABORT_WRITING);
            abort_seen = 1'b1;
          end
        end
        default: if (address >= WINDOW_BASE) kernels_written = 1'b1;
      endcase
    end
    if (!bus.pwrite && !bus.pslverr && address == REG_ERR_CAUSE && bus.prdata[3:0] != 0)
      error_log_cover.sample(bus.prdata[3:0], bus.prdata[8]);
    if (!bus.pwrite && !bus.pslverr && address == REG_LOAD_WAITS && bus.prdata != 0 && job_blend)
      blend_edge_cover.sample(0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1);
  endfunction

  //---------------------------------------------------------------------------
  // Map records
  //---------------------------------------------------------------------------
  // Position of a smoothed vector against the bin edges and the wrap
  function automatic void sample_angle(int block);
    int unsigned gxx;
    int unsigned gyy;
    int gxy;
    int unsigned pixel_sum;
    int unsigned square_sum;
    int vx;
    int vy;
    int unsigned t;
    longint sx;
    longint sy;
    byte unsigned raw_mask;
    byte measured;
    longint magnitude;
    int unsigned angle;
    int unsigned offset;
    int position;
    int wrap;
    ngb_dpi_trace_block(block, gxx, gyy, gxy, pixel_sum, square_sum, vx, vy, t, sx, sy, raw_mask,
                        measured);
    if (sx == 0 && sy == 0) begin
      angle_cover.sample(ANGLE_ZERO_VECTOR, WRAP_NONE);
      return;
    end
    ngb_dpi_cordic(sx, sy, magnitude, angle);
    offset   = (angle + ANGLE_OFFSET) % 65536;
    position = ANGLE_INSIDE;
    if (offset % BIN_SPAN == BIN_SPAN - 1) position = ANGLE_BELOW_EDGE;
    if (offset % BIN_SPAN == 1) position = ANGLE_ABOVE_EDGE;
    wrap = WRAP_NONE;
    if (offset / BIN_SPAN == 0) wrap = angle < HALF_TURN ? WRAP_BELOW_180 : WRAP_ABOVE_0;
    angle_cover.sample(position, wrap);
  endfunction

  // Sample one record, with the model's view when the model ran this job
  function automatic void take_record(int block, bit [31:0] record);
    int block_width;
    int block_height;
    int source;
    bit [31:0] expected;
    if (block >= job_blocks || record_seen[block]) return;
    record_seen[block] = 1'b1;
    records[block] = record;
    records_seen++;
    record_cover.sample(record[3:0], record[7]);
    if (!size_sampled) begin
      frame_cover.sample(job_width, job_height);
      size_sampled = 1'b1;
    end
    expected = ngb_dpi_trace_record(block, block_width, block_height);
    if (block_width == job_width / BLOCK_SIZE && block_height == job_height / BLOCK_SIZE &&
        expected == record)
      model_matches++;
    if (records_seen == job_blocks) begin
      sample_map_shape();
      if (job_blend) sample_blend_steps();
      if (job_quad) sample_quad_map();
    end
    if (block_width != job_width / BLOCK_SIZE || block_height != job_height / BLOCK_SIZE ||
        expected != record)
      return;
    sample_angle(block);
    source = ngb_dpi_trace_fill_round(block);
    if (source >= 0) frequency_cover.sample(source, record[6:4]);
    if (source < -1)
      $display("cover ports: fill-in replay of block %0d disagrees with the model", block);
  endfunction

  // Edges inside block rows and foreground corners of a complete map
  function automatic void sample_map_shape();
    int unsigned bw = job_width / BLOCK_SIZE;
    int unsigned bh = job_height / BLOCK_SIZE;
    for (int unsigned b = 0; b < job_blocks; b++) begin
      if (b % bw == 0) continue;
      if (!records[b-1][7] && records[b][7]) map_cover.sample(EDGE_BACK_TO_FORE);
      if (records[b-1][7] && !records[b][7]) map_cover.sample(EDGE_FORE_TO_BACK);
    end
    if (records[0][7]) map_cover.sample(CORNER_TOP_LEFT);
    if (records[bw-1][7]) map_cover.sample(CORNER_TOP_RIGHT);
    if (records[(bh-1)*bw][7]) map_cover.sample(CORNER_BOTTOM_LEFT);
    if (records[bh*bw-1][7]) map_cover.sample(CORNER_BOTTOM_RIGHT);
  endfunction

  // Kernel of a block record as (canonical kernel, transform), background as -1
  function automatic int kernel_key(bit [31:0] record);
    int orientation = record[3:0];
    int frequency = record[6:4];
    if (!record[7]) return -1;
    if (orientation <= 4) return 8 * (8 * orientation + frequency);
    if (orientation <= 8) return 8 * (8 * (8 - orientation) + frequency) + 1;
    if (orientation <= 12) return 8 * (8 * (orientation - 8) + frequency) + 2;
    return 8 * (8 * (16 - orientation) + frequency) + 3;
  endfunction

  // Kernel set of every half-block column step of a complete blend map
  function automatic void sample_blend_steps();
    int bw = job_width / BLOCK_SIZE;
    int bh = job_height / BLOCK_SIZE;
    for (int br = 0; br < bh; br++) begin
      for (int bc = 0; bc < bw; bc++) begin
        int own = kernel_key(records[br*bw+bc]);
        if (own < 0) continue;
        for (int half = 0; half < 2; half++) begin
          for (int side = 0; side < 2; side++) begin
            int rows[TERMS];
            int cols[TERMS];
            int keys[TERMS];
            int labels[TERMS];
            int kernels = 0;
            int pattern = 0;
            bit outside = 1'b0;
            bit background = 1'b0;
            bit next_background;
            bit transform_only = 1'b0;
            rows = '{br, br, half == 0 ? br - 1 : br + 1, half == 0 ? br - 1 : br + 1};
            cols = '{bc, side == 0 ? bc - 1 : bc + 1, bc, side == 0 ? bc - 1 : bc + 1};
            // Take the own kernel for a neighbour outside the frame or in the background
            for (int j = 0; j < TERMS; j++) begin
              keys[j] = own;
              if (rows[j] < 0 || rows[j] >= bh || cols[j] < 0 || cols[j] >= bw) outside = 1'b1;
              else if (kernel_key(records[rows[j]*bw+cols[j]]) < 0) background = 1'b1;
              else keys[j] = kernel_key(records[rows[j]*bw+cols[j]]);
            end
            // Number the kernels in order of first appearance
            for (int j = 0; j < TERMS; j++) begin
              labels[j] = kernels;
              for (int i = 0; i < j; i++) if (keys[i] == keys[j]) labels[j] = labels[i];
              if (labels[j] == kernels) kernels++;
              pattern = 16 * pattern + labels[j];
            end
            // Find two kernels of one canonical kernel under different transforms
            for (int j = 1; j < TERMS; j++)
            for (int i = 0; i < j; i++)
            if (keys[i] != keys[j] && keys[i] / 8 == keys[j] / 8) transform_only = 1'b1;
            if (transform_only) blend_jobs_cover.sample(SEQUENCE_TRANSFORM_ONLY);
            next_background = bc + 1 < bw && kernel_key(records[br*bw+bc+1]) < 0;
            blend_cover.sample(kernels, pattern);
            blend_edge_cover.sample(kernels, outside, background, side == 1 && next_background,
                                    side == 0 && next_background, 1'b0);
          end
        end
      end
    end
  endfunction

  // Odd signs of a complete quad map, and the sigma of each blended term when the map is the
  // model's
  function automatic void sample_quad_map();
    int bw = job_width / BLOCK_SIZE;
    int bh = job_height / BLOCK_SIZE;
    for (int b = 0; b < job_blocks; b++)
    if (records[b][7]) quad_sign_cover.sample(kernel_key(records[b]) % 8);
    if (!job_blend || model_matches != job_blocks) return;
    for (int br = 0; br < bh; br++) begin
      for (int bc = 0; bc < bw; bc++) begin
        int own = records[br*bw+bc][3:0];
        if (!records[br*bw+bc][7]) continue;
        for (int half = 0; half < 2; half++) begin
          for (int side = 0; side < 2; side++) begin
            int rows[TERMS];
            int cols[TERMS];
            int minus_terms = 0;
            bit background_far = 1'b0;
            rows = '{br, br, half == 0 ? br - 1 : br + 1, half == 0 ? br - 1 : br + 1};
            cols = '{bc, side == 0 ? bc - 1 : bc + 1, bc, side == 0 ? bc - 1 : bc + 1};
            // A neighbour outside the frame or in the background takes the own bin
            for (int j = 1; j < TERMS; j++) begin
              int other;
              if (rows[j] < 0 || rows[j] >= bh || cols[j] < 0 || cols[j] >= bw) continue;
              other = records[rows[j]*bw+cols[j]][3:0];
              if (!records[rows[j]*bw+cols[j]][7]) begin
                if (other - own > 8 || own - other > 8) background_far = 1'b1;
              end else if (other - own > 8 || own - other > 8) begin
                minus_terms++;
              end
            end
            quad_sigma_cover.sample(minus_terms, background_far);
          end
        end
      end
    end
  endfunction

  // Sample the odd bytes of one beat that equal the model's and saturate in its sum
  function automatic void take_odd_beat(bit [31:0] address, bit [71:0] beat);
    for (int i = 0; i < 8; i++) begin
      int unsigned index = address + i - job_odd_base;
      longint rounded;
      if (!beat[64+i] || address + i < job_odd_base || index >= job_pixels) continue;
      if (beat[8*i+:8] != ODD_LOWEST && beat[8*i+:8] != ODD_HIGHEST) continue;
      if (ngb_dpi_get_odd_byte(index) != beat[8*i+:8]) continue;
      rounded = odd_rounded(ngb_dpi_trace_odd_sum(index), job_blend, job_odd_shift);
      if (rounded < -128 || rounded > 127) odd_byte_cover.sample(beat[8*i+:8]);
    end
  endfunction

  // Whether write bursts of both images have their address and still wait for data
  function automatic bit both_images_waiting();
    bit image = 1'b0;
    bit odd = 1'b0;
    if (!job_quad || job_pixels == 0) return 1'b0;
    foreach (write_bursts[i]) begin
      bit [31:0] address = write_bursts[i].address;
      if (address >= job_image_base && address < job_image_base + job_pixels) image = 1'b1;
      if (address >= job_odd_base && address < job_odd_base + job_pixels) odd = 1'b1;
    end
    return image && odd;
  endfunction

  //---------------------------------------------------------------------------
  // Bit images of thinning jobs
  //---------------------------------------------------------------------------
  // Copy the thinning fields at START and forget the last job's bit images
  function automatic void start_thin_job();
    job_thin = register_mode[2] && job_blocks > 0 && job_width <= MAX_FRAME_WIDTH &&
        job_height <= MAX_FRAME_HEIGHT;
    job_max_iterations = register_thin_ctrl[19:16];
    job_bin_base = register_bin_base;
    job_skel_base = register_skel_base;
    job_bit_words = job_height * ((job_width + BIT_WORD - 1) / BIT_WORD);
    bin_count = 0;
    skel_count = 0;
    thin_replayed = 1'b0;
    foreach (bin_seen[i]) begin
      bin_seen[i]  = 1'b0;
      skel_seen[i] = 1'b0;
    end
    if (job_thin) thin_cover.sample(2 * job_quad + job_blend);
  endfunction

  // Bit image of an address, -1 when it is in neither
  function automatic int bit_image_of(bit [31:0] address);
    if (!job_thin) return -1;
    if (address >= job_bin_base && address < job_bin_base + 8 * job_bit_words) return IMAGE_BINARY;
    if (address >= job_skel_base && address < job_skel_base + 8 * job_bit_words)
      return IMAGE_SKELETON;
    return -1;
  endfunction

  // Keep one beat of a bit image and replay the thinning once both images are complete
  function automatic void take_bit_beat(bit [31:0] address, bit [63:0] data);
    int image = bit_image_of(address);
    int unsigned index;
    if (image == IMAGE_BINARY) begin
      index = (address - job_bin_base) / 8;
      if (!bin_seen[index]) bin_count++;
      bin_seen[index]  = 1'b1;
      bin_words[index] = data;
    end else if (image == IMAGE_SKELETON) begin
      index = (address - job_skel_base) / 8;
      if (!skel_seen[index]) skel_count++;
      skel_seen[index]  = 1'b1;
      skel_words[index] = data;
    end
    if (!thin_replayed && bin_count == job_bit_words && skel_count == job_bit_words) replay_thin();
  endfunction

  // Run one subiteration on thin_rows, deciding on the image at its start, and return the
  // pixels it removed
  function automatic int unsigned thin_subiteration(int subiteration);
    int unsigned removed = 0;
    for (int y = 0; y < job_height; y++) thin_next[y] = thin_rows[y];
    for (int y = 0; y < job_height; y++) begin
      for (int x = 0; x < job_width; x++) begin
        bit p[10];
        int neighbours = 0;
        int steps = 0;
        if (!thin_rows[y][x]) continue;
        // Take P2 to P9 from north clockwise, 0 outside the frame
        p[2] = y > 0 && thin_rows[y-1][x];
        p[3] = y > 0 && x + 1 < job_width && thin_rows[y-1][x+1];
        p[4] = x + 1 < job_width && thin_rows[y][x+1];
        p[5] = y + 1 < job_height && x + 1 < job_width && thin_rows[y+1][x+1];
        p[6] = y + 1 < job_height && thin_rows[y+1][x];
        p[7] = y + 1 < job_height && x > 0 && thin_rows[y+1][x-1];
        p[8] = x > 0 && thin_rows[y][x-1];
        p[9] = y > 0 && x > 0 && thin_rows[y-1][x-1];
        for (int i = 2; i <= 9; i++) begin
          neighbours += int'(p[i]);
          if (!p[i] && p[i==9?2 : i+1]) steps++;
        end
        if (neighbours < 2 || neighbours > 6 || steps != 1) continue;
        if (subiteration == 0 && ((p[2] && p[4] && p[6]) || (p[4] && p[6] && p[8]))) continue;
        if (subiteration == 1 && ((p[2] && p[4] && p[8]) || (p[2] && p[6] && p[8]))) continue;
        thin_next[y][x] = 1'b0;
        removed++;
      end
    end
    for (int y = 0; y < job_height; y++) thin_rows[y] = thin_next[y];
    return removed;
  endfunction

  // Thin the binary image as written and sample the result when it equals the skeleton
  function automatic void replay_thin();
    int unsigned row_words = (job_width + BIT_WORD - 1) / BIT_WORD;
    bit removed_first = 1'b0;
    bit removed_second = 1'b0;
    bit converged = 1'b0;
    int stop;
    thin_replayed = 1'b1;
    for (int y = 0; y < job_height; y++) begin
      thin_rows[y] = '0;
      for (int w = 0; w < row_words; w++)
      thin_rows[y][BIT_WORD*w+:BIT_WORD] = bin_words[y*row_words+w];
    end
    for (int i = 0; i < job_max_iterations && !converged; i++) begin
      int unsigned first = thin_subiteration(0);
      int unsigned second = thin_subiteration(1);
      if (first > 0) removed_first = 1'b1;
      if (second > 0) removed_second = 1'b1;
      converged = first + second == 0;
    end
    for (int y = 0; y < job_height; y++) begin
      for (int w = 0; w < row_words; w++) begin
        if (thin_rows[y][BIT_WORD*w+:BIT_WORD] != skel_words[y*row_words+w]) begin
          $display("cover ports: skeleton word %0d of row %0d differs from the replay", w, y);
          return;
        end
      end
    end
    stop = job_max_iterations == 0 ? STOP_ZERO : converged ? STOP_CONVERGED : STOP_MAX_ITER;
    thin_result_cover.sample(stop, job_width % BIT_WORD != 0);
    if (removed_first) thin_removal_cover.sample(0);
    if (removed_second) thin_removal_cover.sample(1);
  endfunction

  // Sample a W beat of a bit image that waits for WREADY, by the pass that fed it
  function automatic void sample_bit_stall();
    int image;
    if (mode != MODE_JOB || !job_thin || early_beats.size() != 0 || write_bursts.size() == 0)
      return;
    image = bit_image_of(write_bursts[0].address + 8 * write_bursts[0].beat);
    if (image == IMAGE_BINARY)
      thin_stall_cover.sample(job_max_iterations == 0 ? PASS_BINARY_READ : PASS_FIRST);
    if (image == IMAGE_SKELETON)
      thin_stall_cover.sample(job_max_iterations == 0 ? PASS_SKELETON_READ : PASS_READ_OUT);
  endfunction

  // Sample a failing write response to a burst of a bit image
  function automatic void sample_bit_error(bit [1:0] response, bit [31:0] address);
    int image = mode == MODE_JOB ? bit_image_of(address) : -1;
    if (image >= 0) thin_error_cover.sample(int'(response), image);
  endfunction

  // Match write beats to bursts in address order and pick out the map
  function automatic void place_beats();
    while (write_bursts.size() > 0 && early_beats.size() > 0) begin
      bit [71:0] beat = early_beats.pop_front();
      bit [31:0] address = write_bursts[0].address + 8 * write_bursts[0].beat;
      if (mode == MODE_JOB && job_blocks > 0 && address >= job_map_base &&
          address < job_map_base + 4 * job_blocks) begin
        int first = (address - job_map_base) / 4;
        if (beat[67:64] != 0) take_record(first, beat[31:0]);
        if (beat[71:68] != 0) take_record(first + 1, beat[63:32]);
      end
      if (mode == MODE_JOB && job_quad && job_pixels > 0 && address + 7 >= job_odd_base &&
          address < job_odd_base + job_pixels)
        take_odd_beat(address, beat);
      if (mode == MODE_JOB && job_thin) take_bit_beat(address, beat[63:0]);
      if (write_bursts[0].beat == write_bursts[0].length) void'(write_bursts.pop_front());
      else write_bursts[0].beat++;
    end
  endfunction

  //---------------------------------------------------------------------------
  // Sample every edge
  //---------------------------------------------------------------------------
  function automatic void clear();
    write_bursts.delete();
    early_beats.delete();
    writes_outstanding = 0;
    response_addresses.delete();
    reads_outstanding = 0;
    read_beats = 0;
    mode = MODE_IDLE;
    register_width = 0;
    register_height = 0;
    register_map_base = 0;
    register_mode = 0;
    register_image_base = 0;
    register_odd_base = 0;
    register_odd_shift = 0;
    register_thin_ctrl = 0;
    register_bin_base = 0;
    register_skel_base = 0;
    job_thin = 1'b0;
    job_blend = 1'b0;
    job_quad = 1'b0;
    job_pixels = 0;
    job_blocks = 0;
    job_seen = 1'b0;
    kernels_written = 1'b0;
    abort_seen = 1'b0;
    map_started = 1'b0;
    image_bursts = 0;
    frame_started = 1'b0;
    frame_complete = 1'b0;
  endfunction

  function automatic void sample_stream();
    int unsigned beats_per_line = job_width / 2;
    if (bus.tvalid && bus.tready) begin
      if (!frame_started) begin
        if (bus.tuser) begin
          frame_started = 1'b1;
          line_beat = 0;
          line_count = 0;
        end else begin
          stream_cover.sample(STREAM_DROPPED);
          return;
        end
      end else if (bus.tuser) begin
        stream_cover.sample(STREAM_TUSER_MID);
      end
      if (bus.tlast && line_beat != beats_per_line - 1) stream_cover.sample(STREAM_TLAST_EARLY);
      if (!bus.tlast && line_beat == beats_per_line - 1) stream_cover.sample(STREAM_TLAST_MISSING);
      if (line_beat == beats_per_line - 1) begin
        line_beat = 0;
        line_count++;
        if (line_count == job_height) frame_complete = 1'b1;
      end else begin
        line_beat++;
      end
    end
    if (frame_started && !frame_complete && !bus.tvalid && bus.tready)
      stream_cover.sample(STREAM_GAP);
    if (frame_complete && bus.tvalid && !bus.tready && mode == MODE_JOB)
      stream_cover.sample(STREAM_NOT_TAKEN);
  endfunction

  always @(posedge bus.clk) begin
    if (!bus.rst_n) begin
      clear();
    end else begin
      if (bus.psel && bus.penable && bus.pready) apb_transfer();

      // Write address, data and response
      if (bus.awvalid && !bus.awready) axi_cover.sample(AXI_AW_STALL);
      if (bus.wvalid && !bus.wready) axi_cover.sample(AXI_W_STALL);
      if (bus.wvalid && !bus.wready && both_images_waiting())
        lanes_cover.sample(LANES_BOTH_WAITING);
      if (bus.wvalid && !bus.wready) sample_bit_stall();
      if (writes_outstanding == WRITE_LIMIT && !bus.bvalid) axi_cover.sample(AXI_B_WAIT_FULL);
      // Count the bursts outstanding before this edge
      if (bus.bvalid && bus.bready) begin
        if (bus.bresp == AXI_RESP_SLVERR || bus.bresp == AXI_RESP_DECERR) begin
          write_error_cover.sample(int'(bus.bresp), writes_outstanding);
          if (response_addresses.size() > 0) sample_bit_error(bus.bresp, response_addresses[0]);
        end
        if (writes_outstanding > 0) writes_outstanding--;
        if (response_addresses.size() > 0) void'(response_addresses.pop_front());
      end
      if (bus.wvalid && bus.wready) begin
        if (write_bursts.size() == 0 && !(bus.awvalid && bus.awready))
          axi_cover.sample(AXI_W_BEFORE_AW);
        early_beats.push_back({bus.wstrb, bus.wdata});
      end
      if (bus.awvalid && bus.awready) begin
        burst_t burst;
        burst.address = bus.awaddr;
        burst.length = bus.awlen;
        burst.beat = 0;
        if (job_blocks > 0 && bus.awaddr >= job_map_base &&
            bus.awaddr < job_map_base + 4 * job_blocks)
          map_started = 1'b1;
        else image_bursts++;
        write_bursts.push_back(burst);
        writes_outstanding++;
        response_addresses.push_back(bus.awaddr);
      end
      place_beats();

      // Read address and data
      if (bus.arvalid && !bus.arready) axi_cover.sample(AXI_AR_STALL);
      if (reads_outstanding == READ_LIMIT && !bus.rvalid) axi_cover.sample(AXI_R_WAIT_FULL);
      if (read_beats > 0 && !bus.rvalid) axi_cover.sample(AXI_R_GAP);
      if (bus.rvalid && bus.rready) begin
        if (bus.rresp == AXI_RESP_SLVERR || bus.rresp == AXI_RESP_DECERR)
          read_error_cover.sample(mode, bus.rresp);
        read_beats = bus.rlast ? 0 : read_beats + 1;
        if (bus.rlast && reads_outstanding > 0) reads_outstanding--;
      end
      if (bus.arvalid && bus.arready) reads_outstanding++;

      sample_stream();
    end
  end

endmodule
