// Write master proof harness

// The harness plays the sequencer, the filter with both byte lanes, the block
// map, the thinning unit and an AXI write slave around the write master, and
// follows one chosen byte address through a job. The chosen byte is written at
// most once, only inside the two images, the two bit images or the map, with the
// byte the filter, the thinning unit or the block map gave for it, and a job that
// ends without error or abort has written it. The proof reads it with FORMAL
// defined and picks the chosen address, the five bases and the quad and thinning
// mode bits freely. Verilator reads it without FORMAL and runs
// the same properties as concurrent assertions.
module ngb_formal_wdma
  import ngb_pkg::*;
#(
    parameter int FRAME_WIDTH  = 64,
    parameter int FRAME_HEIGHT = 64
) (
    input logic                       i_clk,
    input logic                       i_rst_n,
    // Sequencer
    input logic                       i_start,
    input logic                       i_map_start,
    input logic                       i_abort,
    input logic [ AXI_ADDR_WIDTH-1:0] i_image_base,
    input logic [ AXI_ADDR_WIDTH-1:0] i_map_base,
    input logic [ AXI_ADDR_WIDTH-1:0] i_odd_base,
    input logic                       i_quad,
    input logic                       i_thin,
    input logic [ AXI_ADDR_WIDTH-1:0] i_bin_base,
    input logic [ AXI_ADDR_WIDTH-1:0] i_skel_base,
    input logic [ AXI_ADDR_WIDTH-1:0] i_chosen_address,
    // Filter
    input logic                       i_pixel_valid,
    input logic [    PIXEL_WIDTH-1:0] i_pixel,
    input logic                       i_odd_valid,
    input logic [    PIXEL_WIDTH-1:0] i_odd_pixel,
    // Thinning unit
    input logic                       i_bin_valid,
    input logic [THIN_WORD_WIDTH-1:0] i_bin_data,
    input logic                       i_skel_valid,
    input logic [THIN_WORD_WIDTH-1:0] i_skel_data,
    // Block map
    input logic                       i_bmap_grant,
    input logic [   RECORD_WIDTH-1:0] i_bmap_read_data,
    // AXI write slave
    input logic                       i_awready,
    input logic                       i_wready,
    input logic [   AXI_ID_WIDTH-1:0] i_bid,
    input logic [                1:0] i_bresp,
    input logic                       i_bvalid
);

  localparam int BEAT_BYTES = AXI_DATA_WIDTH / 8;
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int RECORD_BYTES = RECORD_WIDTH / 8;
  localparam int IMAGE_BYTES = FRAME_WIDTH * FRAME_HEIGHT;
  localparam int MAP_RECORDS = (FRAME_WIDTH / BLOCK_SIZE) * (FRAME_HEIGHT / BLOCK_SIZE);
  localparam int MAP_BYTES = MAP_RECORDS * RECORD_BYTES;
  localparam int MAP_BEAT_BYTES = BEAT_BYTES * ((MAP_BYTES + BEAT_BYTES - 1) / BEAT_BYTES);
  localparam int PIXEL_COUNT_WIDTH = $clog2(IMAGE_BYTES + 1);
  localparam int CREDIT_COUNT_WIDTH = $clog2(IMAGE_BUFFER_BYTES + 1) + 1;
  localparam int BURST_COUNT_WIDTH = 4;
  localparam int BEAT_INDEX_WIDTH = 4;
  localparam int CREDITS_PER_COLUMN = 2;
  localparam int MAX_OUTSTANDING_BURSTS = 4;
  localparam int MAP_BUFFER_BEATS = 8;
  localparam int BIT_IMAGE_BEATS = FRAME_HEIGHT * ((FRAME_WIDTH + THIN_WORD_WIDTH - 1) / THIN_WORD_WIDTH);
  localparam int BIT_IMAGE_BYTES = BIT_IMAGE_BEATS * BEAT_BYTES;
  localparam int BIT_COUNT_WIDTH = $clog2(BIT_IMAGE_BEATS + 1);
  localparam int BIT_BUFFER_WORDS = 32;
  localparam logic [2:0] SOURCE_MAP = 3'd4;
  localparam logic [2:0] SOURCE_BITS = 3'd5;
  localparam logic BIT_IMAGE_BINARY = 1'b0;
  localparam logic BIT_IMAGE_SKELETON = 1'b1;

  typedef logic [AXI_ADDR_WIDTH-1:0] address_t;
  typedef logic [BURST_COUNT_WIDTH-1:0] burst_count_t;

  // Configuration, fixed for the whole run
  address_t    image_base;
  address_t    map_base;
  address_t    odd_base;
  logic        quad;
  logic        thin;
  address_t    bin_base;
  address_t    skel_base;
  address_t    chosen_address;
  job_config_t job_config;

`ifdef FORMAL
  // Registers that hold their unconstrained initial value
  address_t    free_image_base_r;
  address_t    free_map_base_r;
  address_t    free_odd_base_r;
  address_t    free_chosen_address_r;
  job_config_t free_config;

  always_ff @(posedge i_clk) begin
    free_image_base_r     <= free_image_base_r;
    free_map_base_r       <= free_map_base_r;
    free_odd_base_r       <= free_odd_base_r;
    free_chosen_address_r <= free_chosen_address_r;
    free_config           <= free_config;
  end

  assign image_base     = free_image_base_r;
  assign map_base       = free_map_base_r;
  assign odd_base       = free_odd_base_r;
  assign quad           = free_config.quad;
  assign thin           = free_config.thin;
  assign bin_base       = free_config.bin_base;
  assign skel_base      = free_config.skel_base;
  assign chosen_address = free_chosen_address_r;
`else
  job_config_t free_config;

  assign free_config    = '0;
  assign image_base     = i_image_base;
  assign map_base       = i_map_base;
  assign odd_base       = i_odd_base;
  assign quad           = i_quad;
  assign thin           = i_thin;
  assign bin_base       = i_bin_base;
  assign skel_base      = i_skel_base;
  assign chosen_address = i_chosen_address;
`endif

  always_comb begin
    job_config            = free_config;
    job_config.width      = SIZE_WIDTH'(FRAME_WIDTH);
    job_config.height     = SIZE_WIDTH'(FRAME_HEIGHT);
    job_config.image_base = image_base;
    job_config.map_base   = map_base;
    job_config.odd_base   = odd_base;
    job_config.quad       = quad;
    job_config.thin       = thin;
    job_config.bin_base   = bin_base;
    job_config.skel_base  = skel_base;
  end

  // Write master
  logic                               busy;
  logic                               error_valid;
  error_report_t                      error_report;
  logic                               credit_return;
  logic                               odd_credit_return;
  logic                               bmap_valid;
  bmap_request_t                      bmap_request;
  logic                               bmap_read_valid;
  logic          [  AXI_ID_WIDTH-1:0] awid;
  address_t                           awaddr;
  logic          [ AXI_LEN_WIDTH-1:0] awlen;
  logic          [               2:0] awsize;
  logic          [               1:0] awburst;
  logic          [               3:0] awcache;
  logic          [               2:0] awprot;
  logic                               awvalid;
  logic          [AXI_DATA_WIDTH-1:0] wdata;
  logic          [AXI_STRB_WIDTH-1:0] wstrb;
  logic                               wlast;
  logic                               wvalid;
  logic                               bready;
  logic                               bin_ready;
  logic                               skel_ready;

  ngb_wdma u_wdma (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_start            (i_start),
      .i_map_start        (i_map_start),
      .i_abort            (i_abort),
      .i_config           (job_config),
      .o_busy             (busy),
      .o_error_valid      (error_valid),
      .o_error            (error_report),
      .i_pixel_valid      (i_pixel_valid),
      .i_pixel            (i_pixel),
      .o_credit_return    (credit_return),
      .i_odd_valid        (i_odd_valid),
      .i_odd_pixel        (i_odd_pixel),
      .o_odd_credit_return(odd_credit_return),
      .i_bin_valid        (i_bin_valid),
      .i_bin_data         (i_bin_data),
      .o_bin_ready        (bin_ready),
      .i_skel_valid       (i_skel_valid),
      .i_skel_data        (i_skel_data),
      .o_skel_ready       (skel_ready),
      .o_bmap_valid       (bmap_valid),
      .o_bmap_request     (bmap_request),
      .i_bmap_grant       (i_bmap_grant),
      .i_bmap_read_valid  (bmap_read_valid),
      .i_bmap_read_data   (i_bmap_read_data),
      .o_awid             (awid),
      .o_awaddr           (awaddr),
      .o_awlen            (awlen),
      .o_awsize           (awsize),
      .o_awburst          (awburst),
      .o_awcache          (awcache),
      .o_awprot           (awprot),
      .o_awvalid          (awvalid),
      .i_awready          (i_awready),
      .o_wdata            (wdata),
      .o_wstrb            (wstrb),
      .o_wlast            (wlast),
      .o_wvalid           (wvalid),
      .i_wready           (i_wready),
      .i_bid              (i_bid),
      .i_bresp            (i_bresp),
      .i_bvalid           (i_bvalid),
      .o_bready           (bready)
  );

  // Outputs the properties do not read
  logic unused_signals;
  assign unused_signals = ^{error_valid, error_report, awid, awsize, awburst, awcache, awprot, i_bid,
                            bmap_request.write, bmap_request.write_data, bmap_request.write_mask};

  // Place the chosen byte
  address_t                         chosen_beat_address;
  logic     [       BEAT_SHIFT-1:0] chosen_lane;
  address_t                         chosen_even_offset;
  address_t                         chosen_odd_offset;
  address_t                         chosen_image_offset;
  address_t                         chosen_map_offset;
  logic                             chosen_in_even;
  logic                             chosen_in_odd;
  logic                             chosen_in_image;
  logic                             chosen_image;
  logic                             chosen_row;
  logic     [                  1:0] chosen_queue;
  logic     [                  2:0] chosen_source;
  logic                             chosen_in_map;
  logic     [BLOCK_INDEX_WIDTH-1:0] chosen_record;
  logic     [                  1:0] chosen_record_lane;
  address_t                         chosen_bin_offset;
  address_t                         chosen_skel_offset;
  logic                             chosen_in_bin;
  logic                             chosen_in_skel;
  logic                             chosen_in_bits;
  logic                             chosen_bit_image;
  address_t                         chosen_bit_offset;
  logic     [  BIT_COUNT_WIDTH-1:0] chosen_bit_word;
  logic                             chosen_in_job;

  assign chosen_beat_address = {chosen_address[AXI_ADDR_WIDTH-1:BEAT_SHIFT], BEAT_SHIFT'(0)};
  assign chosen_lane = chosen_address[BEAT_SHIFT-1:0];
  assign chosen_even_offset = chosen_address - image_base;
  assign chosen_odd_offset = chosen_address - odd_base;
  assign chosen_map_offset = chosen_address - map_base;
  // The odd image exists only in quad mode, image 1 is the odd image
  assign chosen_in_even = chosen_even_offset < address_t'(IMAGE_BYTES);
  assign chosen_in_odd = quad && (chosen_odd_offset < address_t'(IMAGE_BYTES));
  assign chosen_in_image = chosen_in_even || chosen_in_odd;
  assign chosen_image = chosen_in_odd;
  assign chosen_image_offset = chosen_image ? chosen_odd_offset : chosen_even_offset;
  assign chosen_row = chosen_image_offset[$clog2(FRAME_WIDTH)];
  assign chosen_queue = {chosen_image, chosen_row};
  // The bit images exist only with thinning, image 1 is the skeleton
  assign chosen_bin_offset = chosen_address - bin_base;
  assign chosen_skel_offset = chosen_address - skel_base;
  assign chosen_in_bin = thin && (chosen_bin_offset < address_t'(BIT_IMAGE_BYTES));
  assign chosen_in_skel = thin && (chosen_skel_offset < address_t'(BIT_IMAGE_BYTES));
  assign chosen_in_bits = chosen_in_bin || chosen_in_skel;
  assign chosen_bit_image = chosen_in_skel;
  assign chosen_bit_offset = chosen_bit_image ? chosen_skel_offset : chosen_bin_offset;
  assign chosen_bit_word = BIT_COUNT_WIDTH'(chosen_bit_offset >> BEAT_SHIFT);
  assign chosen_source = chosen_in_image ? {1'b0, chosen_queue} :
      (chosen_in_bits ? SOURCE_BITS : SOURCE_MAP);
  assign chosen_in_map = chosen_map_offset < address_t'(MAP_BYTES);
  assign chosen_record = BLOCK_INDEX_WIDTH'(chosen_map_offset >> 2);
  assign chosen_record_lane = chosen_map_offset[1:0];
  assign chosen_in_job = chosen_in_image || chosen_in_map || chosen_in_bits;

  // Track the job
  logic job_r;
  logic aborted_r;
  logic failed_r;
  logic map_started_r;
  logic job_end;
  logic response;
  logic response_error;

  assign response = i_bvalid && bready;
  assign response_error = response && i_bresp[1];
  assign job_end = job_r && !busy;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_r         <= 1'b0;
      aborted_r     <= 1'b0;
      failed_r      <= 1'b0;
      map_started_r <= 1'b0;
    end else if (i_start) begin
      job_r         <= 1'b1;
      aborted_r     <= 1'b0;
      failed_r      <= 1'b0;
      map_started_r <= 1'b0;
    end else begin
      if (job_end) begin
        job_r <= 1'b0;
      end
      if (i_abort) begin
        aborted_r <= 1'b1;
      end
      if (response_error) begin
        failed_r <= 1'b1;
      end
      if (i_map_start) begin
        map_started_r <= 1'b1;
      end
    end
  end

  // Follow each lane of the filter, its credits and the address of its next byte
  logic     [1:0]                         lane_valid;
  logic     [1:0][       PIXEL_WIDTH-1:0] lane_pixel;
  logic     [1:0]                         lane_credit_return;
  logic     [1:0][ PIXEL_COUNT_WIDTH-1:0] pixel_count_r;
  logic     [1:0][CREDIT_COUNT_WIDTH-1:0] credit_r;
  address_t [1:0]                         pixel_address_r;
  logic     [1:0][         COL_WIDTH-1:0] pixel_col_r;
  logic     [1:0]                         pixel_odd_r;
  logic     [1:0]                         lane_done;
  logic                                   pixel_chosen;
  logic                                   filter_done;

  assign lane_valid = {i_odd_valid, i_pixel_valid};
  assign lane_pixel = {i_odd_pixel, i_pixel};
  assign lane_credit_return = {odd_credit_return, credit_return};
  assign lane_done[0] = pixel_count_r[0] == PIXEL_COUNT_WIDTH'(IMAGE_BYTES);
  assign lane_done[1] = !quad || pixel_count_r[1] == PIXEL_COUNT_WIDTH'(IMAGE_BYTES);
  assign filter_done = lane_done == 2'b11;
  assign pixel_chosen = chosen_in_image && lane_valid[chosen_image] &&
      (pixel_address_r[chosen_image] == chosen_address);

  always_ff @(posedge i_clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (!i_rst_n || i_start) begin
        pixel_count_r[lane]   <= '0;
        credit_r[lane]        <= CREDIT_COUNT_WIDTH'(IMAGE_BUFFER_BYTES);
        pixel_address_r[lane] <= (lane == 0) ? image_base : odd_base;
        pixel_col_r[lane]     <= '0;
        pixel_odd_r[lane]     <= 1'b0;
      end else begin
        credit_r[lane] <= credit_r[lane] +
            (lane_credit_return[lane] ? CREDIT_COUNT_WIDTH'(CREDIT_RETURN_BYTES) : '0) -
            ((lane_valid[lane] && !pixel_odd_r[lane]) ? CREDIT_COUNT_WIDTH'(CREDITS_PER_COLUMN) :
             '0);
        if (lane_valid[lane]) begin
          pixel_count_r[lane] <= pixel_count_r[lane] + 1'b1;
          pixel_odd_r[lane]   <= !pixel_odd_r[lane];
          if (!pixel_odd_r[lane]) begin
            // Go down to the odd row
            pixel_address_r[lane] <= pixel_address_r[lane] + address_t'(FRAME_WIDTH);
          end else if (32'(pixel_col_r[lane]) == FRAME_WIDTH - 1) begin
            // Go to the first column of the next strip
            pixel_address_r[lane] <= pixel_address_r[lane] + 1'b1;
            pixel_col_r[lane]     <= '0;
          end else begin
            // Go up to the next column of the even row
            pixel_address_r[lane] <= pixel_address_r[lane] - address_t'(FRAME_WIDTH) + 1'b1;
            pixel_col_r[lane]     <= pixel_col_r[lane] + 1'b1;
          end
        end
      end
    end
  end

  // Answer block map reads one cycle after the grant
  logic                         bmap_read_valid_r;
  logic [BLOCK_INDEX_WIDTH-1:0] bmap_read_address_r;
  logic                         record_chosen;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bmap_read_valid_r <= 1'b0;
    end else begin
      bmap_read_valid_r <= bmap_valid && i_bmap_grant;
    end
    bmap_read_address_r <= bmap_request.address;
  end

  assign bmap_read_valid = bmap_read_valid_r;
  assign record_chosen = bmap_read_valid_r && chosen_in_map &&
      (bmap_read_address_r == chosen_record);

  // Follow the words of each bit image, the binary image 0 and the skeleton 1
  logic [1:0]                      bit_valid;
  logic [1:0][THIN_WORD_WIDTH-1:0] bit_data;
  logic [1:0]                      bit_ready;
  logic [1:0]                      bit_take;
  logic [1:0][BIT_COUNT_WIDTH-1:0] bit_count_r;
  logic [1:0]                      bit_held_r;
  logic [1:0][THIN_WORD_WIDTH-1:0] bit_data_r;
  logic                            bit_chosen;

  assign bit_valid = {i_skel_valid, i_bin_valid};
  assign bit_data = {i_skel_data, i_bin_data};
  assign bit_ready = {skel_ready, bin_ready};
  assign bit_take = bit_valid & bit_ready;
  assign bit_chosen = chosen_in_bits && bit_take[chosen_bit_image] &&
      (bit_count_r[chosen_bit_image] == chosen_bit_word);

  always_ff @(posedge i_clk) begin
    for (int image = 0; image < 2; image++) begin
      if (!i_rst_n || i_start) begin
        bit_count_r[image] <= '0;
        bit_held_r[image]  <= 1'b0;
      end else begin
        if (bit_take[image]) begin
          bit_count_r[image] <= bit_count_r[image] + 1'b1;
        end
        bit_held_r[image] <= bit_valid[image] && !bit_ready[image];
      end
      bit_data_r[image] <= bit_data[image];
    end
  end

  // Capture the byte expected at the chosen address
  logic                   expected_valid_r;
  logic [PIXEL_WIDTH-1:0] expected_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      expected_valid_r <= 1'b0;
    end else if (pixel_chosen && !expected_valid_r) begin
      expected_valid_r <= 1'b1;
      expected_r       <= lane_pixel[chosen_image];
    end else if (record_chosen && !expected_valid_r) begin
      expected_valid_r <= 1'b1;
      expected_r       <= i_bmap_read_data[PIXEL_WIDTH*chosen_record_lane+:PIXEL_WIDTH];
    end else if (bit_chosen && !expected_valid_r) begin
      expected_valid_r <= 1'b1;
      expected_r       <= bit_data[chosen_bit_image][PIXEL_WIDTH*chosen_lane+:PIXEL_WIDTH];
    end
  end

  // Count bursts on the address, data and response channels
  logic                                aw_held_r;
  logic                                aw_new;
  logic                                aw_covers_chosen;
  logic         [BEAT_INDEX_WIDTH-1:0] aw_chosen_beat;
  burst_count_t                        aw_presented_r;
  burst_count_t                        aw_accepted_r;
  burst_count_t                        w_bursts_r;
  logic         [BEAT_INDEX_WIDTH-1:0] w_beat_r;
  burst_count_t                        b_count_r;
  burst_count_t                        responses_owed;
  logic                                w_transfer;

  assign aw_new = awvalid && !aw_held_r;
  assign aw_covers_chosen = (chosen_beat_address - awaddr) <
      ((address_t'(awlen) + 1'b1) << BEAT_SHIFT);
  assign aw_chosen_beat = BEAT_INDEX_WIDTH'((chosen_beat_address - awaddr) >> BEAT_SHIFT);
  assign w_transfer = wvalid && i_wready;

  // A burst is owed a response once its address and its last beat are through
  always_comb begin
    if ((aw_accepted_r - w_bursts_r) < burst_count_t'(8)) begin
      responses_owed = w_bursts_r - b_count_r;
    end else begin
      responses_owed = aw_accepted_r - b_count_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_held_r      <= 1'b0;
      aw_presented_r <= '0;
      aw_accepted_r  <= '0;
      w_bursts_r     <= '0;
      w_beat_r       <= '0;
      b_count_r      <= '0;
    end else begin
      aw_held_r <= awvalid && !i_awready;
      if (aw_new) begin
        aw_presented_r <= aw_presented_r + 1'b1;
      end
      if (awvalid && i_awready) begin
        aw_accepted_r <= aw_accepted_r + 1'b1;
      end
      if (w_transfer) begin
        if (wlast) begin
          w_bursts_r <= w_bursts_r + 1'b1;
          w_beat_r   <= '0;
        end else begin
          w_beat_r <= w_beat_r + 1'b1;
        end
      end
      if (response) begin
        b_count_r <= b_count_r + 1'b1;
      end
    end
  end

  // Follow the burst that covers the chosen byte
  logic                                target_valid_r;
  burst_count_t                        target_burst_r;
  logic         [BEAT_INDEX_WIDTH-1:0] target_beat_r;
  logic                                target_valid;
  burst_count_t                        target_burst;
  logic         [BEAT_INDEX_WIDTH-1:0] target_beat;
  logic                                covered_r;
  logic                                written_r;
  logic                                w_on_target;
  logic                                chosen_write;
  logic         [     PIXEL_WIDTH-1:0] chosen_write_data;

  always_comb begin
    target_valid = target_valid_r;
    target_burst = target_burst_r;
    target_beat  = target_beat_r;
    if (!target_valid_r && aw_new && aw_covers_chosen) begin
      target_valid = 1'b1;
      target_burst = aw_presented_r;
      target_beat  = aw_chosen_beat;
    end
  end

  assign w_on_target = w_transfer && target_valid && (w_bursts_r == target_burst) &&
      (w_beat_r == target_beat);
  assign chosen_write = w_on_target && wstrb[chosen_lane];
  assign chosen_write_data = wdata[PIXEL_WIDTH*chosen_lane+:PIXEL_WIDTH];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      target_valid_r <= 1'b0;
      covered_r      <= 1'b0;
      written_r      <= 1'b0;
    end else begin
      if (aw_new && aw_covers_chosen) begin
        covered_r <= 1'b1;
      end
      target_valid_r <= target_valid && !w_on_target;
      target_burst_r <= target_burst;
      target_beat_r  <= target_beat;
      if (chosen_write) begin
        written_r <= 1'b1;
      end
    end
  end

  // Name each violation, one expression each
  logic covered_twice;
  logic written_twice;
  logic written_outside;
  logic written_wrong;
  logic missing_at_end;
  logic data_before_address;
  logic credit_overflow;
  logic [1:0] lane_credit_overflow;

  assign covered_twice = aw_new && aw_covers_chosen && covered_r;
  assign written_twice = chosen_write && written_r;
  assign written_outside = chosen_write && !chosen_in_job;
  assign written_wrong = chosen_write && chosen_in_job &&
      (!expected_valid_r || chosen_write_data != expected_r);
  assign missing_at_end = job_end && !aborted_r && !failed_r && chosen_in_job && !written_r;
  assign data_before_address = w_transfer && (w_bursts_r == aw_presented_r) && !aw_new;
  assign lane_credit_overflow[0] = credit_r[0] > CREDIT_COUNT_WIDTH'(IMAGE_BUFFER_BYTES);
  assign lane_credit_overflow[1] = credit_r[1] > CREDIT_COUNT_WIDTH'(IMAGE_BUFFER_BYTES);
  assign credit_overflow = lane_credit_overflow != '0;

  // A bit image is aligned, does not wrap and shares no beat with the images and the map
  function automatic logic bits_apart(input address_t base, input address_t image_base,
                                      input address_t odd_base, input address_t map_base,
                                      input logic quad);
    return base[BEAT_SHIFT-1:0] == '0 && base <= address_t'(-BIT_IMAGE_BYTES) &&
        (base - image_base >= address_t'(IMAGE_BYTES)) &&
        (image_base - base >= address_t'(BIT_IMAGE_BYTES)) &&
        (base - map_base >= address_t'(MAP_BEAT_BYTES)) &&
        (map_base - base >= address_t'(BIT_IMAGE_BYTES)) &&
        (!quad || ((base - odd_base >= address_t'(IMAGE_BYTES)) &&
                   (odd_base - base >= address_t'(BIT_IMAGE_BYTES))));
  endfunction

  // Environment rules, one expression each
  logic start_legal;
  logic map_start_legal;
  logic abort_legal;
  logic pixel_legal;
  logic odd_pixel_legal;
  logic response_legal;
  logic buffers_apart;
  logic record_stable;
  logic bits_legal;

  // The sequencer starts an idle unit, never together with an abort
  assign start_legal = !i_start || (!busy && !job_r && !i_abort);
  // The drain starts once, after the last byte, and never after an abort
  assign map_start_legal = !i_map_start || (job_r && filter_done && !map_started_r && !aborted_r);
  assign abort_legal = !i_abort || !i_start;
  // Each lane sends its bytes in order while it holds credit, and stops at an abort. The
  // odd lane sends only in quad mode.
  assign pixel_legal = !i_pixel_valid ||
      (job_r && !aborted_r && pixel_count_r[0] != PIXEL_COUNT_WIDTH'(IMAGE_BYTES) &&
       (pixel_odd_r[0] || credit_r[0] >= CREDIT_COUNT_WIDTH'(CREDITS_PER_COLUMN)));
  assign odd_pixel_legal = !i_odd_valid ||
      (quad && job_r && !aborted_r && pixel_count_r[1] != PIXEL_COUNT_WIDTH'(IMAGE_BYTES) &&
       (pixel_odd_r[1] || credit_r[1] >= CREDIT_COUNT_WIDTH'(CREDITS_PER_COLUMN)));
  // The slave answers a burst only after its address and its last beat
  assign response_legal = !i_bvalid || (responses_owed != '0);
  // The images and the map do not share a beat and do not wrap at 4 GB
  assign buffers_apart = image_base[BEAT_SHIFT-1:0] == '0 && map_base[BEAT_SHIFT-1:0] == '0 &&
      image_base <= address_t'(-IMAGE_BYTES) && map_base <= address_t'(-MAP_BEAT_BYTES) &&
      (map_base - image_base >= address_t'(IMAGE_BYTES)) &&
      (image_base - map_base >= address_t'(MAP_BEAT_BYTES)) &&
      (!quad || (odd_base[BEAT_SHIFT-1:0] == '0 && odd_base <= address_t'(-IMAGE_BYTES) &&
                 (odd_base - image_base >= address_t'(IMAGE_BYTES)) &&
                 (image_base - odd_base >= address_t'(IMAGE_BYTES)) &&
                 (map_base - odd_base >= address_t'(IMAGE_BYTES)) &&
                 (odd_base - map_base >= address_t'(MAP_BEAT_BYTES)))) &&
      (!thin || (bits_apart(
      bin_base, image_base, odd_base, map_base, quad
  ) && bits_apart(
      skel_base, image_base, odd_base, map_base, quad
  ) && (skel_base - bin_base >= address_t'(BIT_IMAGE_BYTES)) &&
      (bin_base - skel_base >= address_t'(BIT_IMAGE_BYTES))));
  // The thinning unit sends the binary image, then the skeleton, in order and only with
  // thinning, and holds a word until it is taken unless the job stops
  assign bits_legal =
      (!i_bin_valid || (thin && job_r && !aborted_r &&
                        bit_count_r[0] != BIT_COUNT_WIDTH'(BIT_IMAGE_BEATS))) &&
      (!i_skel_valid || (thin && job_r && !aborted_r &&
                         bit_count_r[0] == BIT_COUNT_WIDTH'(BIT_IMAGE_BEATS) &&
                         bit_count_r[1] != BIT_COUNT_WIDTH'(BIT_IMAGE_BEATS))) &&
      (!bit_held_r[0] || u_wdma.stopping_r || (i_bin_valid && i_bin_data == bit_data_r[0])) &&
      (!bit_held_r[1] || u_wdma.stopping_r || (i_skel_valid && i_skel_data == bit_data_r[1]));
  // The block map returns the same record on every read
  assign record_stable = !record_chosen || !expected_valid_r || !chosen_in_map ||
      (i_bmap_read_data[PIXEL_WIDTH*chosen_record_lane+:PIXEL_WIDTH] == expected_r);

  // Proof helpers. Image beats are counted per row queue in the order the write master
  // plans them, queue 0 for even rows and queue 1 for odd rows of the enhanced image,
  // queues 2 and 3 the same for the odd image. A helper invariant holds on every
  // reachable cycle and lets the induction close.
  localparam int WIDTH_SHIFT = $clog2(FRAME_WIDTH);
  localparam int ROW_BEATS = FRAME_WIDTH / BEAT_BYTES;
  localparam int STRIP_ROWS = FRAME_HEIGHT / 2;
  localparam int QUEUE_BEATS = STRIP_ROWS * ROW_BEATS;
  localparam int MAP_TOTAL_BEATS = MAP_BEAT_BYTES / BEAT_BYTES;
  localparam int POSITION_WIDTH = 16;

  typedef logic [POSITION_WIDTH-1:0] position_t;

  // Queue and position of an image beat from its offset
  function automatic position_t beat_position(input address_t offset);
    address_t row;
    row = offset >> WIDTH_SHIFT;
    return position_t'((row >> 1) * ROW_BEATS) + position_t'(offset[WIDTH_SHIFT-1:BEAT_SHIFT]);
  endfunction

  function automatic logic beat_queue(input address_t offset);
    return offset[WIDTH_SHIFT];
  endfunction

  // Planned position of each queue and of the map
  position_t       plan_position          [4];
  position_t       presented_position     [4];
  logic            plan_shape_ok          [4];
  address_t        aw_even_offset;
  address_t        aw_odd_offset;
  address_t        aw_image_offset;
  logic            aw_in_even;
  logic            aw_in_odd;
  logic            aw_in_image;
  logic      [1:0] aw_queue;
  logic            aw_in_map;
  address_t        aw_map_offset;
  position_t       aw_beats;
  position_t       map_position;
  position_t       map_presented_position;
  logic            map_shape_ok;
  address_t        aw_bin_offset;
  address_t        aw_skel_offset;
  logic            aw_in_bin;
  logic            aw_in_skel;
  logic            aw_in_bits;
  logic            aw_bit_image;
  address_t        aw_bit_offset;
  position_t       bits_position          [2];
  position_t       bits_presented_position[2];
  logic            bits_shape_ok;
  logic            bits_consistent;

  assign aw_even_offset = awaddr - image_base;
  assign aw_odd_offset = awaddr - odd_base;
  assign aw_map_offset = awaddr - map_base;
  assign aw_in_even = aw_even_offset < address_t'(IMAGE_BYTES);
  assign aw_in_odd = quad && (aw_odd_offset < address_t'(IMAGE_BYTES));
  assign aw_in_image = aw_in_even || aw_in_odd;
  assign aw_image_offset = aw_in_odd ? aw_odd_offset : aw_even_offset;
  assign aw_queue = {aw_in_odd, beat_queue(aw_image_offset)};
  assign aw_in_map = aw_map_offset < address_t'(MAP_BEAT_BYTES);
  assign aw_beats = position_t'(awlen) + 1'b1;
  assign aw_bin_offset = awaddr - bin_base;
  assign aw_skel_offset = awaddr - skel_base;
  assign aw_in_bin = thin && (aw_bin_offset < address_t'(BIT_IMAGE_BYTES));
  assign aw_in_skel = thin && (aw_skel_offset < address_t'(BIT_IMAGE_BYTES));
  assign aw_in_bits = aw_in_bin || aw_in_skel;
  assign aw_bit_image = aw_in_skel;
  assign aw_bit_offset = aw_bit_image ? aw_skel_offset : aw_bin_offset;

  // Planned position of each bit image, the binary image planned in full before the skeleton
  always_comb begin
    if (!thin) begin
      bits_position[0] = '0;
      bits_position[1] = '0;
      bits_shape_ok = u_wdma.u_bits.plan_done_r;
    end else if (u_wdma.u_bits.plan_done_r) begin
      bits_position[0] = position_t'(BIT_IMAGE_BEATS);
      bits_position[1] = position_t'(BIT_IMAGE_BEATS);
      bits_shape_ok = u_wdma.u_bits.plan_image_r == BIT_IMAGE_SKELETON;
    end else begin
      bits_position[0] = position_t'(BIT_IMAGE_BEATS);
      bits_position[1] = position_t'(BIT_IMAGE_BEATS - 32'(u_wdma.u_bits.plan_beats_left_r));
      if (u_wdma.u_bits.plan_image_r == BIT_IMAGE_BINARY) begin
        bits_position[0] = bits_position[1];
        bits_position[1] = '0;
      end
      bits_shape_ok = u_wdma.u_bits.plan_beats_left_r != '0 &&
          32'(u_wdma.u_bits.plan_beats_left_r) <= BIT_IMAGE_BEATS &&
          u_wdma.u_bits.plan_address_r ==
          ((u_wdma.u_bits.plan_image_r == BIT_IMAGE_BINARY) ? bin_base : skel_base) +
          address_t'((BIT_IMAGE_BEATS - 32'(u_wdma.u_bits.plan_beats_left_r)) * BEAT_BYTES);
    end
    for (int image = 0; image < 2; image++) begin
      bits_presented_position[image] = bits_position[image] -
          ((aw_new && aw_in_bits && 32'(aw_bit_image) == image) ? aw_beats : '0);
    end
  end

  always_comb begin
    for (int queue = 0; queue < 4; queue++) begin
      if (queue >= 2 && !quad) begin
        // Nothing is planned for the odd image without quad mode
        plan_position[queue] = '0;
        plan_shape_ok[queue] = u_wdma.plan_done_r[queue];
      end else if (u_wdma.plan_done_r[queue]) begin
        plan_position[queue] = position_t'(QUEUE_BEATS);
        plan_shape_ok[queue] = 1'b1;
      end else begin
        plan_position[queue] =
            position_t'((STRIP_ROWS - 1 - 32'(u_wdma.plan_rows_left_r[queue])) * ROW_BEATS) +
            position_t'(ROW_BEATS - 32'(u_wdma.plan_beats_left_r[queue]));
        plan_shape_ok[queue] = u_wdma.plan_beats_left_r[queue] != '0 &&
            32'(u_wdma.plan_beats_left_r[queue]) <= ROW_BEATS &&
            32'(u_wdma.plan_rows_left_r[queue]) < STRIP_ROWS &&
            u_wdma.plan_address_r[queue] == ((queue >= 2) ? odd_base : image_base) +
            address_t'((2 * (STRIP_ROWS - 1 - 32'(u_wdma.plan_rows_left_r[queue])) + queue % 2) *
                       FRAME_WIDTH) +
            address_t'((ROW_BEATS - 32'(u_wdma.plan_beats_left_r[queue])) * BEAT_BYTES);
      end
      presented_position[queue] = plan_position[queue] -
          ((aw_new && aw_in_image && aw_queue == 2'(queue)) ? aw_beats : '0);
    end
    if (!u_wdma.map_active_r) begin
      map_position = '0;
      map_shape_ok = !u_wdma.map_plan_done_r;
    end else if (u_wdma.map_plan_done_r) begin
      map_position = position_t'(MAP_TOTAL_BEATS);
      map_shape_ok = 1'b1;
    end else begin
      map_position = position_t'(MAP_TOTAL_BEATS - 32'(u_wdma.map_beats_left_r));
      map_shape_ok = u_wdma.map_beats_left_r != '0 &&
          32'(u_wdma.map_beats_left_r) <= MAP_TOTAL_BEATS &&
          32'(u_wdma.map_records_r) == MAP_RECORDS &&
          u_wdma.map_address_r == map_base + address_t'(map_position) * BEAT_BYTES;
    end
    map_presented_position = map_position - ((aw_new && aw_in_map) ? aw_beats : '0);
  end

  // A new burst that leaves both images and the map
  logic aw_outside;

  assign aw_outside = aw_new &&
      !((aw_even_offset <= address_t'(IMAGE_BYTES) - (address_t'(aw_beats) << BEAT_SHIFT) &&
         aw_even_offset < address_t'(IMAGE_BYTES)) ||
        (quad && aw_odd_offset <= address_t'(IMAGE_BYTES) - (address_t'(aw_beats) << BEAT_SHIFT) &&
         aw_odd_offset < address_t'(IMAGE_BYTES)) ||
        (aw_map_offset <= address_t'(MAP_BEAT_BYTES) - (address_t'(aw_beats) << BEAT_SHIFT) &&
         aw_map_offset < address_t'(MAP_BEAT_BYTES)) ||
        (thin && aw_bin_offset <= address_t'(BIT_IMAGE_BYTES) - (address_t'(aw_beats) << BEAT_SHIFT) &&
         aw_bin_offset < address_t'(BIT_IMAGE_BYTES)) ||
        (thin && aw_skel_offset <= address_t'(BIT_IMAGE_BYTES) - (address_t'(aw_beats) << BEAT_SHIFT) &&
         aw_skel_offset < address_t'(BIT_IMAGE_BYTES)));

  // Every burst queued for the data channel names a row queue in use, the map or, with
  // thinning, the bit images
  logic sources_legal;

  always_comb begin
    sources_legal = 1'b1;
    for (int entry = 0; entry < MAX_OUTSTANDING_BURSTS; entry++) begin
      logic [2:0] source;
      source = u_wdma.u_burst_fifo.storage_r[u_wdma.u_burst_fifo.read_pointer_r+entry[1:0]][
          BEAT_INDEX_WIDTH+:3];
      if (entry < 32'(u_wdma.write_burst_count) &&
          (source > SOURCE_BITS || (!quad && source[1]) || (!thin && source == SOURCE_BITS))) begin
        sources_legal = 1'b0;
      end
    end
  end

  // Helper invariants, each true on every reachable cycle
  logic plan_consistent;
  logic aw_consistent;
  logic covered_consistent;
  logic channel_counts_consistent;

  assign plan_consistent = !(u_wdma.busy_r || job_r) ||
      (plan_shape_ok[0] && plan_shape_ok[1] && plan_shape_ok[2] && plan_shape_ok[3] &&
       map_shape_ok && bits_shape_ok && bits_consistent && job_r &&
       (!u_wdma.map_active_r || 32'(u_wdma.map_records_r) == MAP_RECORDS) &&
       sources_legal && (quad ||
       (u_wdma.ready_words_r[2] == '0 && u_wdma.ready_words_r[3] == '0 &&
        u_wdma.stored_words_r[2] == '0 && u_wdma.stored_words_r[3] == '0 &&
        u_wdma.g_credit[1].credit_pending_r == '0 && u_wdma.g_credit[1].beat_balance_r == '0)));

  // The burst that holds the chosen beat is still queued for the data channel
  burst_count_t       target_distance;
  logic         [1:0] target_slot;
  logic               target_consistent;
  logic               end_consistent;

  assign target_distance = target_burst_r - w_bursts_r;
  assign target_slot = u_wdma.u_burst_fifo.read_pointer_r + 2'(target_distance);
  assign target_consistent = (w_beat_r == u_wdma.write_beat_r) &&
      (u_wdma.write_pending ?
          (u_wdma.u_burst_fifo.storage_r[u_wdma.u_burst_fifo.read_pointer_r][BEAT_INDEX_WIDTH-1:0]
           >= w_beat_r) : (w_beat_r == '0)) &&
      (!(u_wdma.busy_r || job_r) || (
      (w_beat_r == u_wdma.write_beat_r) &&
      (!chosen_in_job || covered_r == (target_valid_r || written_r)) &&
      !(target_valid_r && written_r) &&
      (chosen_in_job || !written_r) &&
      (!target_valid_r ||
       (covered_r && 32'(target_distance) < 32'(u_wdma.write_burst_count) &&
        (target_distance != '0 || w_beat_r <= target_beat_r) &&
        u_wdma.u_burst_fifo.storage_r[target_slot][BEAT_INDEX_WIDTH-1:0] >= target_beat_r &&
        u_wdma.u_burst_fifo.storage_r[target_slot][BEAT_INDEX_WIDTH+:3] == chosen_source))));
  // A job ends with all bursts planned and answered unless it stopped on an abort or error
  assign end_consistent =
      (!u_wdma.busy_r || !u_wdma.stopping_r || aborted_r || failed_r) &&
      (!job_r || u_wdma.busy_r ||
       (u_wdma.stopping_r ||
        (u_wdma.plan_done_r == '1 && u_wdma.map_plan_done_r && u_wdma.u_bits.plan_done_r)));
  // A new address is the burst just planned, within one row or the map
  assign aw_consistent = !aw_new ||
      (u_wdma.busy_r && awaddr[BEAT_SHIFT-1:0] == '0 && 32'(awlen) < 16 &&
       ((aw_in_image &&
         32'(aw_image_offset[WIDTH_SHIFT-1:BEAT_SHIFT]) + 32'(aw_beats) <= ROW_BEATS &&
         beat_position(
      aw_image_offset
  ) + aw_beats == plan_position[aw_queue]) ||
      (aw_in_map && u_wdma.map_active_r &&
       position_t'(aw_map_offset >> BEAT_SHIFT) + aw_beats == map_position) ||
      (aw_in_bits && 32'(aw_bit_image) * BIT_IMAGE_BEATS + 32'(aw_bit_offset >> BEAT_SHIFT) +
       32'(aw_beats) == 32'(bits_position[0]) + 32'(bits_position[1]))));
  // The chosen beat was covered exactly when it lies before the presented position
  assign covered_consistent = !(u_wdma.busy_r || job_r) ||
      (covered_r == (chosen_in_image ?
          (beat_position(
      chosen_image_offset
  ) < presented_position[chosen_queue]) :
      chosen_in_bits ? (position_t'(chosen_bit_word) < bits_presented_position[chosen_bit_image]) :
      ((chosen_beat_address - map_base) < address_t'(MAP_BEAT_BYTES)) ? (
      position_t'((chosen_beat_address - map_base) >> BEAT_SHIFT) < map_presented_position) : 1'b0))
      ;
  // Bursts issued, presented, accepted and answered agree with the address queue
  assign channel_counts_consistent =
      ((aw_presented_r + burst_count_t'(aw_new)) ==
       (aw_accepted_r + burst_count_t'(awvalid))) &&
      (burst_count_t'(u_wdma.outstanding_count) ==
       (aw_presented_r + burst_count_t'(aw_new) - b_count_r)) &&
      (32'(u_wdma.outstanding_count) <= MAX_OUTSTANDING_BURSTS) &&
      ((aw_accepted_r - b_count_r) <= burst_count_t'(MAX_OUTSTANDING_BURSTS)) &&
      ((w_bursts_r - b_count_r) <= burst_count_t'(MAX_OUTSTANDING_BURSTS)) &&
      (burst_count_t'(u_wdma.write_burst_count) ==
       (aw_presented_r + burst_count_t'(aw_new) - w_bursts_r)) &&
      (32'(u_wdma.write_burst_count) <= MAX_OUTSTANDING_BURSTS) &&
      ((u_wdma.u_burst_fifo.write_pointer_r - u_wdma.u_burst_fifo.read_pointer_r) ==
       2'(u_wdma.write_burst_count)) &&
      ((u_wdma.u_address_fifo.write_pointer_r - u_wdma.u_address_fifo.read_pointer_r) ==
       2'(u_wdma.outstanding_count)) &&
      (u_wdma.busy_r || (!awvalid && u_wdma.outstanding_empty && u_wdma.write_burst_empty));

  // A new address matches the newest burst queued for the data channel
  logic newest_consistent;

  assign newest_consistent =
      ((aw_presented_r - w_bursts_r) <= burst_count_t'(MAX_OUTSTANDING_BURSTS)) &&
      (!aw_new || 32'(u_wdma.write_burst_count) != 1 || w_beat_r == '0) &&
      (!aw_new ||
       (u_wdma.u_burst_fifo.storage_r[u_wdma.u_burst_fifo.write_pointer_r - 1'b1] ==
        {(aw_in_image ? {1'b0, aw_queue} : (aw_in_bits ? SOURCE_BITS : SOURCE_MAP)),
         awlen[BEAT_INDEX_WIDTH-1:0]}));

  // Bytes the write master took per image, words it completed and beats it sent per queue
  int taken_bytes[2];
  int queue_bytes[4];
  int completed_words[4];
  int sent_beats[4];
  int queued_beats[4];
  int beats_before_target;
  int queued_map_beats;
  int queued_bits_beats;
  int filter_columns[2];
  int fewer_sent[2];
  int chosen_index;
  int chosen_position;
  logic buffer_consistent;
  logic credit_consistent;
  logic chosen_data_consistent;

  always_comb begin
    for (int image = 0; image < 2; image++) begin
      taken_bytes[image] = 32'(u_wdma.input_strip_r[image]) * 2 * FRAME_WIDTH +
          2 * 32'(u_wdma.input_col_r[image]) + 32'(u_wdma.input_row_r[image]);
      queue_bytes[2*image] = (taken_bytes[image] + 1) / 2;
      queue_bytes[2*image+1] = taken_bytes[image] / 2;
    end
    for (int queue = 0; queue < 4; queue++) begin
      completed_words[queue] = queue_bytes[queue] / BEAT_BYTES;
      sent_beats[queue] = completed_words[queue] - 32'(u_wdma.stored_words_r[queue]);
      queued_beats[queue] = 0;
    end
    // Count beats still queued on the data channel, per queue, and those ahead of the chosen beat
    beats_before_target = 0;
    queued_map_beats = 0;
    queued_bits_beats = 0;
    for (int entry = 0; entry < MAX_OUTSTANDING_BURSTS; entry++) begin
      logic [                 1:0] slot;
      logic [                 2:0] source;
      logic [BEAT_INDEX_WIDTH-1:0] last_beat;
      int                          remaining;
      slot = u_wdma.u_burst_fifo.read_pointer_r + entry[1:0];
      {source, last_beat} = u_wdma.u_burst_fifo.storage_r[slot];
      remaining = 32'(last_beat) + 1 - ((entry == 0) ? 32'(u_wdma.write_beat_r) : 0);
      if (entry < 32'(u_wdma.write_burst_count)) begin
        for (int queue = 0; queue < 4; queue++) begin
          if (source == 3'(queue)) begin
            queued_beats[queue] += remaining;
          end
        end
        if (source == SOURCE_MAP) begin
          queued_map_beats += remaining;
        end
        if (source == SOURCE_BITS) begin
          queued_bits_beats += remaining;
        end
        if (entry < 32'(target_distance) && source == chosen_source) begin
          beats_before_target += remaining;
        end
      end
    end
    for (int image = 0; image < 2; image++) begin
      filter_columns[image] = (32'(pixel_count_r[image]) + 1) / 2;
      fewer_sent[image] = (sent_beats[2*image] < sent_beats[2*image+1]) ? sent_beats[2*image] :
          sent_beats[2*image+1];
    end
    chosen_index = 32'(chosen_image_offset >> (WIDTH_SHIFT + 1)) * 2 * FRAME_WIDTH +
        2 * 32'(chosen_image_offset[WIDTH_SHIFT-1:0]) + 32'(chosen_image_offset[WIDTH_SHIFT]);
    chosen_position = 32'(beat_position(chosen_image_offset));
  end

  // Bit-image words taken, given to bursts, sent and buffered agree with the planner, the
  // words of both images making one sequence
  int   bits_taken;
  int   bits_planned;
  int   bits_sent;
  int   chosen_bit_index;
  logic bits_input_consistent;
  logic bits_pointers_consistent;

  always_comb begin
    bits_taken = 32'(bit_count_r[0]) + 32'(bit_count_r[1]);
    bits_planned = 32'(bits_position[0]) + 32'(bits_position[1]);
    bits_sent = bits_planned - queued_bits_beats;
    chosen_bit_index = 32'(chosen_bit_image) * BIT_IMAGE_BEATS + 32'(chosen_bit_word);
  end

  assign bits_input_consistent =
      32'(bit_count_r[0]) <= BIT_IMAGE_BEATS && 32'(bit_count_r[1]) <= BIT_IMAGE_BEATS &&
      (bit_count_r[1] == '0 || 32'(bit_count_r[0]) == BIT_IMAGE_BEATS) &&
      (u_wdma.u_bits.input_done_r == (32'(bit_count_r[1]) == BIT_IMAGE_BEATS)) &&
      (u_wdma.u_bits.input_done_r ||
       ((u_wdma.u_bits.input_image_r == (32'(bit_count_r[0]) == BIT_IMAGE_BEATS)) &&
        32'(u_wdma.u_bits.input_words_left_r) ==
        BIT_IMAGE_BEATS - 32'(bit_count_r[u_wdma.u_bits.input_image_r])));
  assign bits_pointers_consistent =
      bits_planned <= bits_taken &&
      32'(u_wdma.u_bits.ready_words_r) == bits_taken - bits_planned &&
      32'(u_wdma.u_bits.stored_words_r) == bits_taken - bits_sent &&
      32'(u_wdma.u_bits.stored_words_r) <= BIT_BUFFER_WORDS &&
      32'(u_wdma.u_bits.write_pointer_r) == bits_taken % BIT_BUFFER_WORDS &&
      32'(u_wdma.u_bits.read_copies[0]) == bits_sent % BIT_BUFFER_WORDS &&
      32'(u_wdma.u_bits.read_copies[1]) == bits_sent % BIT_BUFFER_WORDS &&
      32'(u_wdma.u_bits.read_copies[2]) == bits_sent % BIT_BUFFER_WORDS &&
      32'(u_wdma.u_bits.read_copies[3]) == bits_sent % BIT_BUFFER_WORDS;
  // The bit images share one buffer, so a new bit-image burst ends where both planners stand,
  // and the head burst of the data channel is never past its last beat
  assign bits_consistent =
      (u_wdma.write_pending ?
       (u_wdma.u_burst_fifo.storage_r[u_wdma.u_burst_fifo.read_pointer_r][BEAT_INDEX_WIDTH-1:0] >=
        u_wdma.write_beat_r) : (u_wdma.write_beat_r == '0)) &&
      (!thin ?
       (bit_count_r == '0 && bit_held_r == '0 && u_wdma.u_bits.input_done_r &&
        u_wdma.u_bits.stored_words_r == '0 && u_wdma.u_bits.ready_words_r == '0 &&
        queued_bits_beats == 0) :
       (bits_input_consistent && bits_pointers_consistent));

  // The chosen bit-image byte waits in its buffer slot from the cycle it is taken until it is sent
  logic [PIXEL_WIDTH-1:0] chosen_bit_slot_byte;
  logic                   chosen_bits_consistent;

  assign chosen_bit_slot_byte = u_wdma.u_bits.buffer_r[chosen_bit_index[4:0]][PIXEL_WIDTH*chosen_lane+:PIXEL_WIDTH];
  assign chosen_bits_consistent = !u_wdma.busy_r || !chosen_in_bits || (
      (expected_valid_r == (chosen_bit_index < bits_taken)) &&
      (!target_valid_r ||
       (chosen_bit_index == bits_sent + beats_before_target + 32'(target_beat_r) -
        ((target_distance == '0) ? 32'(w_beat_r) : 0))) &&
      (chosen_bit_index >= bits_taken || chosen_bit_index < bits_sent ||
       chosen_bit_slot_byte == expected_r));

  // Queues: pointers, counts and planned beats of each image agree with the bytes taken
  // and beats sent
  logic [1:0] image_buffer_consistent;
  logic [1:0] image_credit_consistent;

  always_comb begin
    for (int image = 0; image < 2; image++) begin
      image_buffer_consistent[image] =
          (u_wdma.stopping_r ? (taken_bytes[image] <= 32'(pixel_count_r[image])) :
                               (taken_bytes[image] == 32'(pixel_count_r[image]))) &&
          (32'(u_wdma.input_col_r[image]) < FRAME_WIDTH) &&
          (32'(u_wdma.input_strip_r[image]) <= STRIP_ROWS) &&
          (pixel_odd_r[image] == pixel_count_r[image][0]) &&
          (32'(pixel_col_r[image]) == (32'(pixel_count_r[image]) / 2) % FRAME_WIDTH) &&
          (pixel_address_r[image] == ((image == 0) ? image_base : odd_base) +
           address_t'((32'(pixel_count_r[image]) / (2 * FRAME_WIDTH)) * 2 * FRAME_WIDTH) +
           address_t'(32'(pixel_odd_r[image]) * FRAME_WIDTH) + address_t'(pixel_col_r[image]));
      for (int queue = 2 * image; queue < 2 * image + 2; queue++) begin
        image_buffer_consistent[image] &=
            (32'(u_wdma.stored_words_r[queue]) <= completed_words[queue]) &&
            ((queue_bytes[queue] + BEAT_BYTES - 1) / BEAT_BYTES <= sent_beats[queue] + 32) &&
            (32'(u_wdma.write_pointer_r[queue]) == completed_words[queue] % 32) &&
            (32'(u_wdma.read_copies[queue][0]) == sent_beats[queue] % 32) &&
            (32'(u_wdma.read_copies[queue][1]) == sent_beats[queue] % 32) &&
            (32'(u_wdma.read_copies[queue][2]) == sent_beats[queue] % 32) &&
            (32'(u_wdma.read_copies[queue][3]) == sent_beats[queue] % 32) &&
            (32'(u_wdma.ready_words_r[queue]) + 32'(plan_position[queue]) ==
             completed_words[queue]) &&
            (sent_beats[queue] + queued_beats[queue] == 32'(plan_position[queue]));
      end
      image_buffer_consistent[image] = !u_wdma.busy_r || image_buffer_consistent[image];
    end
  end

  // Credits held by each lane, owed by the write master and freed by sent beat pairs
  assign image_credit_consistent[0] = !u_wdma.busy_r ?
      (u_wdma.g_credit[0].credit_pending_r == '0 && !lane_credit_overflow[0]) : (
      (32'(credit_r[0]) + 2 * filter_columns[0] + 8 * 32'(u_wdma.g_credit[0].credit_pending_r) ==
       IMAGE_BUFFER_BYTES + 16 * fewer_sent[0]) &&
      (32'(u_wdma.g_credit[0].beat_balance_r) == sent_beats[0] - sent_beats[1]));
  assign image_credit_consistent[1] = !u_wdma.busy_r ?
      (u_wdma.g_credit[1].credit_pending_r == '0 && !lane_credit_overflow[1]) : (
      (32'(credit_r[1]) + 2 * filter_columns[1] + 8 * 32'(u_wdma.g_credit[1].credit_pending_r) ==
       IMAGE_BUFFER_BYTES + 16 * fewer_sent[1]) &&
      (32'(u_wdma.g_credit[1].beat_balance_r) == sent_beats[2] - sent_beats[3]));
  assign buffer_consistent = image_buffer_consistent == 2'b11;
  assign credit_consistent = image_credit_consistent == 2'b11;

  // The chosen byte waits in its buffer slot from the cycle it is taken until it is sent
  logic chosen_capture_consistent;
  logic chosen_target_consistent;
  logic chosen_slot_consistent;

  assign chosen_capture_consistent =
      (expected_valid_r == (chosen_index < 32'(pixel_count_r[chosen_image]))) &&
      (32'(pixel_count_r[chosen_image]) <= IMAGE_BYTES);
  assign chosen_target_consistent = !target_valid_r ||
      (chosen_position == sent_beats[chosen_queue] + beats_before_target + 32'(target_beat_r) -
       ((target_distance == '0) ? 32'(w_beat_r) : 0));
  logic [PIXEL_WIDTH-1:0] chosen_slot_byte;
  assign chosen_slot_byte = chosen_image ?
      u_wdma.odd_buffer_r[chosen_row][chosen_position[4:0]][PIXEL_WIDTH*chosen_lane+:PIXEL_WIDTH] :
      u_wdma.image_buffer_r[chosen_row][chosen_position[4:0]][PIXEL_WIDTH*chosen_lane+:PIXEL_WIDTH];
  assign chosen_slot_consistent = chosen_index >= taken_bytes[chosen_image] ||
      chosen_position < sent_beats[chosen_queue] || chosen_slot_byte == expected_r;
  assign chosen_data_consistent = !u_wdma.busy_r || !chosen_in_image ||
      (chosen_capture_consistent && chosen_target_consistent && chosen_slot_consistent);

  // Map records requested, received, buffered and sent agree with the planned map beats
  int chosen_map_beat;
  logic map_consistent;
  logic chosen_map_consistent;
  logic [PIXEL_WIDTH-1:0] chosen_map_byte;

  assign chosen_map_beat = 32'(chosen_record) / 2;
  assign chosen_map_byte = u_wdma.map_buffer_r[chosen_map_beat[2:0]][PIXEL_WIDTH*chosen_lane+:PIXEL_WIDTH];

  assign map_consistent = !u_wdma.busy_r || (
      (u_wdma.map_active_r ||
       (u_wdma.map_request_r == '0 && u_wdma.map_receive_r == '0 && u_wdma.map_sent_r == '0 &&
        u_wdma.map_ready_beats_r == '0 && !bmap_read_valid_r && !u_wdma.map_plan_done_r)) &&
      (32'(u_wdma.map_request_r) == 32'(u_wdma.map_receive_r) + 32'(bmap_read_valid_r)) &&
      (!bmap_read_valid_r || 32'(bmap_read_address_r) == 32'(u_wdma.map_receive_r)) &&
      (32'(u_wdma.map_request_r) <= MAP_RECORDS) &&
      ((32'(u_wdma.map_request_r) + 1) / 2 <= 32'(u_wdma.map_sent_r) + MAP_BUFFER_BEATS) &&
      (32'(u_wdma.map_ready_beats_r) + 32'(map_position) == 32'(u_wdma.map_receive_r) / 2) &&
      (32'(u_wdma.map_sent_r) + queued_map_beats == 32'(map_position)));

  assign chosen_map_consistent = !u_wdma.busy_r || !chosen_in_map || (
      (expected_valid_r == (32'(chosen_record) < 32'(u_wdma.map_receive_r))) &&
      (!target_valid_r ||
       (chosen_map_beat == 32'(u_wdma.map_sent_r) + beats_before_target + 32'(target_beat_r) -
        ((target_distance == '0) ? 32'(w_beat_r) : 0))) &&
      (32'(chosen_record) >= 32'(u_wdma.map_receive_r) ||
       chosen_map_beat < 32'(u_wdma.map_sent_r) || chosen_map_byte == expected_r));

`ifdef FORMAL
  // Start in reset
  ngb_formal_reset u_reset (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  assume property (@(posedge i_clk) !i_rst_n || start_legal);
  assume property (@(posedge i_clk) !i_rst_n || map_start_legal);
  assume property (@(posedge i_clk) !i_rst_n || abort_legal);
  assume property (@(posedge i_clk) !i_rst_n || pixel_legal);
  assume property (@(posedge i_clk) !i_rst_n || odd_pixel_legal);
  assume property (@(posedge i_clk) !i_rst_n || response_legal);
  assume property (@(posedge i_clk) buffers_apart);
  assume property (@(posedge i_clk) !i_rst_n || record_stable);
  assume property (@(posedge i_clk) !i_rst_n || bits_legal);

`ifdef NGB_FORMAL_QUAD_BMC
  // Reach the first burst of the odd image within a few steps. The filter sends odd bytes only,
  // in every cycle it may, and the slave takes every address and beat at once. A bounded search
  // can then place the odd image so that a 4 KB page splits its first row after one beat, which
  // is buffered after 16 bytes of the lane instead of 128.
  assume property (@(posedge i_clk) quad && chosen_in_odd && !thin);
  assume property (@(posedge i_clk) !i_pixel_valid && !i_map_start && !i_abort && !i_bvalid);
  assume property (@(posedge i_clk) i_awready && i_wready);
  assume property (@(posedge i_clk) i_odd_valid ==
                   (job_r && !aborted_r && pixel_count_r[1] != PIXEL_COUNT_WIDTH'(IMAGE_BYTES) &&
                    (pixel_odd_r[1] || credit_r[1] >= CREDIT_COUNT_WIDTH'(CREDITS_PER_COLUMN))));

  // Count the odd bytes the write master holds, taken less those of odd-image beats sent
  logic [CREDIT_COUNT_WIDTH:0] odd_held_r;
  logic                        odd_beat_sent;
  logic                        odd_credit_beyond_space;

  assign odd_beat_sent = w_transfer &&
      (u_wdma.u_burst_fifo.storage_r[u_wdma.u_burst_fifo.read_pointer_r][BEAT_INDEX_WIDTH+:3] ==
       3'd2 ||
       u_wdma.u_burst_fifo.storage_r[u_wdma.u_burst_fifo.read_pointer_r][BEAT_INDEX_WIDTH+:3] ==
       3'd3);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      odd_held_r <= '0;
    end else begin
      odd_held_r <= odd_held_r + (CREDIT_COUNT_WIDTH + 1)'(i_odd_valid) -
          (odd_beat_sent ? (CREDIT_COUNT_WIDTH + 1)'(BEAT_BYTES) : '0);
    end
  end

  // The odd lane never holds more credit than the buffer has free space
  assign odd_credit_beyond_space =
      (CREDIT_COUNT_WIDTH + 1)'(credit_r[1]) + odd_held_r >
      (CREDIT_COUNT_WIDTH + 1)'(IMAGE_BUFFER_BYTES);

`ifdef NGB_FORMAL_QUAD_DATA
  // Check the odd image's data only, so that the credit logic drops out of the search
  assert property (@(posedge i_clk) !i_rst_n || !written_wrong);
`else
  // Check the odd lane's credits only, so that the buffers drop out of the search
  assert property (@(posedge i_clk) !i_rst_n || !lane_credit_overflow[1]);
  assert property (@(posedge i_clk) !i_rst_n || !odd_credit_beyond_space);
`endif
`else
  // Prove each address burst stays inside and covers the chosen beat at most once
  assert property (@(posedge i_clk) !i_rst_n || !covered_twice);
  assert property (@(posedge i_clk) !i_rst_n || !aw_outside);
  assert property (@(posedge i_clk) !i_rst_n || plan_consistent);
  assert property (@(posedge i_clk) !i_rst_n || aw_consistent);
  assert property (@(posedge i_clk) !i_rst_n || covered_consistent);
  assert property (@(posedge i_clk) !i_rst_n || channel_counts_consistent);

`ifdef NGB_FORMAL_WRITE
  // Prove the chosen byte is written once, only inside and by the end of the job
  assert property (@(posedge i_clk) !i_rst_n || !written_twice);
  assert property (@(posedge i_clk) !i_rst_n || !written_outside);
  assert property (@(posedge i_clk) !i_rst_n || !missing_at_end);
  assert property (@(posedge i_clk) !i_rst_n || !data_before_address);
  assert property (@(posedge i_clk) !i_rst_n || target_consistent);
  assert property (@(posedge i_clk) !i_rst_n || end_consistent);
  assert property (@(posedge i_clk) !i_rst_n || newest_consistent);
`endif

`ifdef NGB_FORMAL_DATA_IMAGE
  // Split the data proof, this task follows a chosen byte of one image only
  assume property (@(posedge i_clk) chosen_in_image);
`ifdef NGB_FORMAL_ODD_IMAGE
  localparam int FOLLOWED_IMAGE = 1;
  assume property (@(posedge i_clk) chosen_in_odd);
`else
  localparam int FOLLOWED_IMAGE = 0;
  assume property (@(posedge i_clk) chosen_in_even);
`endif
`endif
`ifdef NGB_FORMAL_EVEN_ROW
  // Split the image data proof by the row of the chosen byte, to keep each run short
  assume property (@(posedge i_clk) !beat_queue(chosen_image_offset));
`endif
`ifdef NGB_FORMAL_ODD_ROW
  assume property (@(posedge i_clk) beat_queue(chosen_image_offset));
`endif
`ifdef NGB_FORMAL_DATA_MAP
  // Split the data proof, this task follows a chosen byte of the map only
  assume property (@(posedge i_clk) chosen_in_map);
`endif
`ifdef NGB_FORMAL_DATA_BITS
  // Split the data proof, this task follows a chosen byte of the bit images only
  assume property (@(posedge i_clk) chosen_in_bits);
`endif

`ifdef NGB_FORMAL_DATA_IMAGE
  // Prove a chosen image byte carries the right data and credits stay within the buffer
  assert property (@(posedge i_clk) !i_rst_n || !written_wrong);
  // Check the lane and queues of the followed image only, the other task proves the other
  assert property (@(posedge i_clk) !i_rst_n || !lane_credit_overflow[FOLLOWED_IMAGE]);
  assert property (@(posedge i_clk) !i_rst_n || image_buffer_consistent[FOLLOWED_IMAGE]);
  assert property (@(posedge i_clk) !i_rst_n || image_credit_consistent[FOLLOWED_IMAGE]);
  assert property (@(posedge i_clk) !i_rst_n || chosen_data_consistent);
`endif

`ifdef NGB_FORMAL_DATA_MAP
  // Prove a chosen map byte carries the right data
  assert property (@(posedge i_clk) !i_rst_n || !written_wrong);
  assert property (@(posedge i_clk) !i_rst_n || map_consistent);
  assert property (@(posedge i_clk) !i_rst_n || chosen_map_consistent);
`endif

`ifdef NGB_FORMAL_DATA_BITS
  // Prove a chosen bit-image byte carries the word of the thinning unit
  assert property (@(posedge i_clk) !i_rst_n || !written_wrong);
  assert property (@(posedge i_clk) !i_rst_n || chosen_bits_consistent);
`endif
`endif
`else
  // The one-expression forms serve the proof only
  logic unused_proof_signals;
  assign unused_proof_signals = ^{covered_twice, written_twice, written_outside, written_wrong,
                                  missing_at_end, data_before_address, aw_outside};

  // Count property failures and the cycles that exercise each property
  `include "ngb_formal_checks.svh"
  `NGB_FORMAL_CHECK_COUNTER(31)

  initial begin
    u_checks.name[0]  = "chosen beat covered by one burst";
    u_checks.name[1]  = "chosen byte written once";
    u_checks.name[2]  = "no write outside images, bit images and map";
    u_checks.name[3]  = "chosen byte has the right data";
    u_checks.name[4]  = "chosen byte written by the end";
    u_checks.name[5]  = "data never ahead of its address";
    u_checks.name[6]  = "credits never above the buffer";
    u_checks.name[7]  = "environment: start";
    u_checks.name[8]  = "environment: map start";
    u_checks.name[9]  = "environment: abort";
    u_checks.name[10] = "environment: filter bytes";
    u_checks.name[11] = "environment: write responses";
    u_checks.name[12] = "environment: buffers apart";
    u_checks.name[13] = "environment: block map records";
    u_checks.name[14] = "helper: plan consistent";
    u_checks.name[15] = "helper: new address consistent";
    u_checks.name[16] = "helper: coverage consistent";
    u_checks.name[17] = "helper: channel counts consistent";
    u_checks.name[18] = "helper: chosen burst consistent";
    u_checks.name[19] = "helper: job end consistent";
    u_checks.name[20] = "helper: buffer queues consistent";
    u_checks.name[21] = "helper: credits consistent";
    u_checks.name[22] = "helper: chosen image byte consistent";
    u_checks.name[23] = "helper: map records consistent";
    u_checks.name[24] = "helper: chosen map byte consistent";
    u_checks.name[25] = "helper: newest burst consistent";
    u_checks.name[26] = "environment: odd filter bytes";
    u_checks.name[27] = "helper: queued bursts name queues in use";
    u_checks.name[28] = "environment: bit-image words";
    u_checks.name[29] = "helper: bit images consistent";
    u_checks.name[30] = "helper: chosen bit-image byte consistent";
  end

  // Mark the cycles in which each antecedent holds
  assign check_triggered[0]  = aw_new && aw_covers_chosen;
  assign check_triggered[1]  = chosen_write;
  assign check_triggered[2]  = w_transfer;
  assign check_triggered[3]  = chosen_write;
  assign check_triggered[4]  = job_end && !aborted_r && !failed_r;
  assign check_triggered[5]  = w_transfer;
  assign check_triggered[6]  = credit_return || odd_credit_return;
  assign check_triggered[7]  = i_start;
  assign check_triggered[8]  = i_map_start;
  assign check_triggered[9]  = i_abort;
  assign check_triggered[10] = i_pixel_valid;
  assign check_triggered[11] = response;
  assign check_triggered[12] = i_start;
  assign check_triggered[13] = record_chosen;
  assign check_triggered[14] = busy;
  assign check_triggered[15] = aw_new;
  assign check_triggered[16] = busy;
  assign check_triggered[17] = busy;
  assign check_triggered[18] = target_valid_r;
  assign check_triggered[19] = job_end;
  assign check_triggered[20] = busy;
  assign check_triggered[21] = busy;
  assign check_triggered[22] = busy && chosen_in_image;
  assign check_triggered[23] = busy && u_wdma.map_active_r;
  assign check_triggered[24] = busy && chosen_in_map;
  assign check_triggered[25] = aw_new;
  assign check_triggered[26] = i_odd_valid;
  assign check_triggered[27] = wvalid;
  assign check_triggered[28] = i_bin_valid || i_skel_valid;
  assign check_triggered[29] = busy && thin;
  assign check_triggered[30] = busy && chosen_in_bits;

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (aw_new && aw_covers_chosen) |-> !covered_r)
  else begin
    u_checks.count_failure(0);
    $display("ngb_formal_wdma: beat of %h covered by two bursts", chosen_address);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) chosen_write |-> !written_r)
  else begin
    u_checks.count_failure(1);
    $display("ngb_formal_wdma: byte %h written twice", chosen_address);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) chosen_write |-> chosen_in_job)
  else begin
    u_checks.count_failure(2);
    $display("ngb_formal_wdma: byte %h written outside images, bit images and map", chosen_address);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (chosen_write && chosen_in_job) |->
                   (expected_valid_r && chosen_write_data == expected_r))
  else begin
    u_checks.count_failure(3);
    $display("ngb_formal_wdma: byte %h written with %h, expected %h", chosen_address,
             chosen_write_data, expected_r);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (job_end && !aborted_r && !failed_r && chosen_in_job) |->
                   written_r)
  else begin
    u_checks.count_failure(4);
    $display("ngb_formal_wdma: job ended without writing byte %h", chosen_address);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   w_transfer |-> (w_bursts_r != aw_presented_r || aw_new))
  else begin
    u_checks.count_failure(5);
    $display("ngb_formal_wdma: write data before its address");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (credit_return || odd_credit_return) |=> !credit_overflow)
  else begin
    u_checks.count_failure(6);
    $display("ngb_formal_wdma: credits above the buffer size");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> start_legal)
  else u_checks.count_failure(7);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_map_start |-> map_start_legal)
  else u_checks.count_failure(8);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |-> abort_legal)
  else u_checks.count_failure(9);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pixel_valid |-> pixel_legal)
  else u_checks.count_failure(10);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_bvalid |-> response_legal)
  else u_checks.count_failure(11);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> buffers_apart)
  else u_checks.count_failure(12);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) record_chosen |-> record_stable)
  else u_checks.count_failure(13);

  // Check the proof helpers
  assert property (@(posedge i_clk) disable iff (!i_rst_n) plan_consistent)
  else u_checks.count_failure(14);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) aw_consistent)
  else u_checks.count_failure(15);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) covered_consistent)
  else u_checks.count_failure(16);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) channel_counts_consistent)
  else u_checks.count_failure(17);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) target_consistent)
  else u_checks.count_failure(18);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) end_consistent)
  else u_checks.count_failure(19);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) buffer_consistent)
  else u_checks.count_failure(20);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) credit_consistent)
  else u_checks.count_failure(21);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) chosen_data_consistent)
  else u_checks.count_failure(22);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) map_consistent)
  else u_checks.count_failure(23);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) chosen_map_consistent)
  else u_checks.count_failure(24);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) newest_consistent)
  else u_checks.count_failure(25);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_odd_valid |-> odd_pixel_legal)
  else u_checks.count_failure(26);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) sources_legal)
  else u_checks.count_failure(27);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) bits_legal)
  else u_checks.count_failure(28);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(busy || job_r) || bits_consistent)
  else u_checks.count_failure(29);

  assert property (@(posedge i_clk) disable iff (!i_rst_n) chosen_bits_consistent)
  else u_checks.count_failure(30);
`endif

endmodule
