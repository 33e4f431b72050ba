// Image and map write master
module ngb_wdma
  import ngb_pkg::*;
#(
    parameter int MAX_OUTSTANDING  = 4,
    parameter int MAP_BUFFER_BEATS = 8,
    parameter int BIT_BUFFER_WORDS = 32
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_start,
    input  logic                                i_map_start,
    input  logic                                i_abort,
    input  job_config_t                         i_config,
    output logic                                o_busy,
    output logic                                o_error_valid,
    output error_report_t                       o_error,
    // Output bytes from the filter
    input  logic                                i_pixel_valid,
    input  logic          [    PIXEL_WIDTH-1:0] i_pixel,
    output logic                                o_credit_return,
    // Odd bytes from the filter
    input  logic                                i_odd_valid,
    input  logic          [    PIXEL_WIDTH-1:0] i_odd_pixel,
    output logic                                o_odd_credit_return,
    // Bit images from the thinning unit
    input  logic                                i_bin_valid,
    input  logic          [THIN_WORD_WIDTH-1:0] i_bin_data,
    output logic                                o_bin_ready,
    input  logic                                i_skel_valid,
    input  logic          [THIN_WORD_WIDTH-1:0] i_skel_data,
    output logic                                o_skel_ready,
    // Block map reads
    output logic                                o_bmap_valid,
    output bmap_request_t                       o_bmap_request,
    input  logic                                i_bmap_grant,
    input  logic                                i_bmap_read_valid,
    input  logic          [   RECORD_WIDTH-1:0] i_bmap_read_data,
    // AXI4 write address
    output logic          [   AXI_ID_WIDTH-1:0] o_awid,
    output logic          [ AXI_ADDR_WIDTH-1:0] o_awaddr,
    output logic          [  AXI_LEN_WIDTH-1:0] o_awlen,
    output logic          [                2:0] o_awsize,
    output logic          [                1:0] o_awburst,
    output logic          [                3:0] o_awcache,
    output logic          [                2:0] o_awprot,
    output logic                                o_awvalid,
    input  logic                                i_awready,
    // AXI4 write data
    output logic          [ AXI_DATA_WIDTH-1:0] o_wdata,
    output logic          [ AXI_STRB_WIDTH-1:0] o_wstrb,
    output logic                                o_wlast,
    output logic                                o_wvalid,
    input  logic                                i_wready,
    // AXI4 write response
    input  logic          [   AXI_ID_WIDTH-1:0] i_bid,
    input  logic          [                1:0] i_bresp,
    input  logic                                i_bvalid,
    output logic                                o_bready
);

  // Bursts are counted in 8-byte beats
  localparam int BEAT_BYTES = AXI_DATA_WIDTH / 8;
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int MAX_BURST_BEATS = 16;
  localparam int BURST_BEAT_WIDTH = $clog2(MAX_BURST_BEATS);
  localparam int PAGE_BEATS = 4096 / BEAT_BYTES;
  localparam int BEAT_COUNT_WIDTH = 10;
  // One queue per row of a strip and image, each image buffer in two halves
  localparam int ROWS = 2;
  localparam int IMAGES = 2;
  localparam int QUEUES = IMAGES * ROWS;
  localparam int QUEUE_WORDS = IMAGE_BUFFER_BYTES / (ROWS * BEAT_BYTES);
  localparam int QUEUE_POINTER_WIDTH = $clog2(QUEUE_WORDS);
  localparam int QUEUE_COUNT_WIDTH = QUEUE_POINTER_WIDTH + 1;
  localparam int QUEUE_INDEX_WIDTH = $clog2(QUEUES);
  localparam int ROW_INDEX_WIDTH = $clog2(ROWS);
  localparam int IMAGE_INDEX_WIDTH = $clog2(IMAGES);
  localparam int IMAGE_EVEN = 0;
  // Each read pointer is kept in one copy per slice of the beat
  localparam int READ_SLICES = 4;
  localparam int SLICE_WIDTH = AXI_DATA_WIDTH / READ_SLICES;
  localparam int IMAGE_ODD = 1;
  localparam int ROW_FIRST = 0;
  localparam int ROW_SECOND = 1;
  // Map records, two to a beat
  localparam int MAP_POINTER_WIDTH = $clog2(MAP_BUFFER_BEATS);
  localparam int RECORD_BYTES = RECORD_WIDTH / 8;
  localparam logic [AXI_STRB_WIDTH-1:0] LOW_RECORD_STROBE = AXI_STRB_WIDTH'({RECORD_BYTES{1'b1}});
  localparam int MAP_COUNT_WIDTH = MAP_POINTER_WIDTH + 1;
  localparam int RECORD_COUNT_WIDTH = BLOCK_INDEX_WIDTH + 1;
  localparam int MAP_BEAT_WIDTH = RECORD_COUNT_WIDTH - 1;
  localparam int BLOCK_SHIFT = $clog2(BLOCK_SIZE);
  // Credits owed to the filter, two for each pair of row beats of one image
  localparam int CREDIT_WIDTH = 7;
  localparam int CREDITS_PER_PAIR = 2;
  localparam int OUTSTANDING_WIDTH = $clog2(MAX_OUTSTANDING + 1);
  localparam int BITS_BURST_WIDTH = $clog2(MAX_BURST_BEATS + 1);

  typedef logic [BEAT_COUNT_WIDTH-1:0] beats_t;
  typedef logic [QUEUE_POINTER_WIDTH-1:0] queue_pointer_t;
  typedef logic [QUEUE_COUNT_WIDTH-1:0] queue_count_t;

  // Queue number, the image above the row
  typedef struct packed {
    logic [IMAGE_INDEX_WIDTH-1:0] image;
    logic [ROW_INDEX_WIDTH-1:0]   row;
  } queue_index_t;

  // Burst sources, the four row queues by image and row, the map, then the bit images
  typedef enum logic [2:0] {
    SOURCE_EVEN_FIRST  = 3'd0,
    SOURCE_EVEN_SECOND = 3'd1,
    SOURCE_ODD_FIRST   = 3'd2,
    SOURCE_ODD_SECOND  = 3'd3,
    SOURCE_MAP         = 3'd4,
    SOURCE_BITS        = 3'd5
  } source_e;

  // Burst waiting for its write data
  typedef struct packed {
    source_e                     source;
    logic [BURST_BEAT_WIDTH-1:0] last_beat;
  } burst_t;

  // Control state
  logic                                    busy_r;
  logic                                    stopping_r;
  // Image buffers and input position of each image
  logic           [    AXI_DATA_WIDTH-1:0] image_buffer_r    [            ROWS] [QUEUE_WORDS];
  logic           [    AXI_DATA_WIDTH-1:0] odd_buffer_r      [            ROWS] [QUEUE_WORDS];
  logic           [         COL_WIDTH-1:0] input_col_r       [          IMAGES];
  logic           [            IMAGES-1:0] input_row_r;
  logic           [         ROW_WIDTH-1:0] input_strip_r     [          IMAGES];
  queue_pointer_t                          write_pointer_r   [          QUEUES];
  queue_pointer_t                          read_copies       [          QUEUES] [READ_SLICES];
  queue_count_t                            ready_words_r     [          QUEUES];
  queue_count_t                            stored_words_r    [          QUEUES];
  // Image burst planners
  logic           [    AXI_ADDR_WIDTH-1:0] plan_address_r    [          QUEUES];
  beats_t                                  plan_beats_left_r [          QUEUES];
  logic           [         ROW_WIDTH-1:0] plan_rows_left_r  [          QUEUES];
  logic           [            QUEUES-1:0] plan_done_r;
  logic                                    odd_turn_r;
  // Map buffer, reads and planner
  logic           [    AXI_DATA_WIDTH-1:0] map_buffer_r      [MAP_BUFFER_BEATS];
  logic                                    map_active_r;
  logic                                    map_plan_done_r;
  logic           [RECORD_COUNT_WIDTH-1:0] map_records_r;
  logic           [RECORD_COUNT_WIDTH-1:0] map_request_r;
  logic           [RECORD_COUNT_WIDTH-1:0] map_receive_r;
  logic           [    MAP_BEAT_WIDTH-1:0] map_sent_r;
  logic           [   MAP_COUNT_WIDTH-1:0] map_ready_beats_r;
  logic           [    AXI_ADDR_WIDTH-1:0] map_address_r;
  beats_t                                  map_beats_left_r;
  // Address channel and write data sequencing
  logic                                    awvalid_r;
  logic           [    AXI_ADDR_WIDTH-1:0] awaddr_r;
  logic           [     AXI_LEN_WIDTH-1:0] awlen_r;
  logic           [  BURST_BEAT_WIDTH-1:0] write_beat_r;
  // Credits and error
  logic           [            IMAGES-1:0] credit_return;
  logic                                    error_valid_r;
  error_report_t                           error_r;

  // Combinational signals
  beats_t                                  row_beats;
  beats_t                                  image_burst_beats [          QUEUES];
  logic           [            QUEUES-1:0] image_ready;
  beats_t                                  map_burst_beats;
  logic                                    map_ready;
  logic           [            QUEUES-1:0] ready_in_turn;
  queue_index_t                            select_queue;
  logic                                    select_valid;
  source_e                                 select_source;
  logic           [    AXI_ADDR_WIDTH-1:0] select_address;
  beats_t                                  select_beats;
  logic                                    issue;
  logic                                    response;
  logic                                    response_error;
  logic                                    stop_now;
  logic           [            IMAGES-1:0] byte_take;
  logic           [            QUEUES-1:0] word_complete;
  queue_pointer_t                          input_word        [          IMAGES];
  logic                                    write_beat;
  burst_t                                  write_burst;
  logic                                    write_pending;
  logic                                    write_burst_done;
  logic           [            QUEUES-1:0] image_beat_sent;
  logic           [    AXI_DATA_WIDTH-1:0] queue_head        [          QUEUES];
  logic                                    map_beat_sent;
  logic                                    map_beat_complete;
  logic                                    map_last_record;
  logic           [RECORD_COUNT_WIDTH-1:0] map_block_count;
  logic           [    MAP_BEAT_WIDTH-1:0] map_beats_total;
  logic           [    MAP_BEAT_WIDTH-1:0] map_request_slot;
  logic           [    MAP_BEAT_WIDTH-1:0] map_receive_slot;
  logic           [    AXI_ADDR_WIDTH-1:0] response_address;
  logic           [ OUTSTANDING_WIDTH-1:0] outstanding_count;
  logic                                    outstanding_full;
  logic                                    outstanding_empty;
  logic           [ OUTSTANDING_WIDTH-1:0] write_burst_count;
  logic                                    write_burst_empty;
  logic                                    write_burst_full;
  logic                                    quiet;
  logic                                    image_issue;
  logic                                    bits_ready;
  logic           [    AXI_ADDR_WIDTH-1:0] bits_address;
  logic           [  BITS_BURST_WIDTH-1:0] bits_beats;
  logic                                    bits_plan_done;
  logic                                    bits_beat_sent;
  logic           [    AXI_DATA_WIDTH-1:0] bits_head;

  // Limit a burst by the 4 KB page and the burst size
  function automatic beats_t burst_limit(
      input beats_t left, input logic [11:BEAT_SHIFT] page_offset, input beats_t buffer_beats);
    beats_t beats;
    beats_t page_beats;
    page_beats = beats_t'(PAGE_BEATS) - beats_t'(page_offset);
    beats = left;
    if (page_beats < beats) begin
      beats = page_beats;
    end
    if (buffer_beats < beats) begin
      beats = buffer_beats;
    end
    return beats;
  endfunction

  // Number the queue of an image row
  function automatic int queue_of(input int image, input int row);
    return ROWS * image + row;
  endfunction

  assign row_beats = beats_t'(i_config.width[SIZE_WIDTH-1:BEAT_SHIFT]);
  assign map_block_count = RECORD_COUNT_WIDTH'(i_config.width[SIZE_WIDTH-1:BLOCK_SHIFT] *
                                                i_config.height[SIZE_WIDTH-1:BLOCK_SHIFT]);
  assign map_beats_total = MAP_BEAT_WIDTH'((map_records_r + 1'b1) >> 1);

  // Decode responses and stop requests
  assign o_bready = busy_r;
  assign response = i_bvalid && busy_r;
  assign response_error = response && i_bresp[1];
  assign stop_now = response_error || i_abort;

  // Find the bursts whose data is all buffered
  always_comb begin
    for (int queue = 0; queue < QUEUES; queue++) begin
      image_burst_beats[queue] = burst_limit(plan_beats_left_r[queue], plan_address_r[queue][
                                             11:BEAT_SHIFT], beats_t'(MAX_BURST_BEATS));
      image_ready[queue] = !plan_done_r[queue] &&
          (beats_t'(ready_words_r[queue]) >= image_burst_beats[queue]);
    end
    map_burst_beats = burst_limit(
      map_beats_left_r,
      map_address_r[11:BEAT_SHIFT],
      beats_t'((MAP_BUFFER_BEATS < MAX_BURST_BEATS) ? MAP_BUFFER_BEATS : MAX_BURST_BEATS)
    );
    map_ready = map_active_r && !map_plan_done_r &&
        (beats_t'(map_ready_beats_r) >= map_burst_beats);
  end

  // Pick the next burst, the two images in turn and the first row of each ahead
  assign ready_in_turn = odd_turn_r ? {image_ready[ROWS-1:0], image_ready[QUEUES-1:ROWS]} :
      image_ready;

  always_comb begin
    select_queue = '0;
    for (int rank = QUEUES - 1; rank >= 0; rank--) begin
      if (ready_in_turn[rank]) begin
        // Undo the swap of the images on the odd image's turn
        select_queue       = queue_index_t'(QUEUE_INDEX_WIDTH'(rank));
        select_queue.image = select_queue.image ^ odd_turn_r;
      end
    end
    select_valid   = 1'b1;
    select_source  = source_e'(select_queue);
    select_address = plan_address_r[0];
    select_beats   = image_burst_beats[0];
    // Select by constant indices, so the planner registers stay flops in the proof
    for (int queue = 1; queue < QUEUES; queue++) begin
      if (32'(select_queue) == queue) begin
        select_address = plan_address_r[queue];
        select_beats   = image_burst_beats[queue];
      end
    end
    // Take the bit images ahead of the map
    if (image_ready == '0 && bits_ready) begin
      select_source  = SOURCE_BITS;
      select_address = bits_address;
      select_beats   = beats_t'(bits_beats);
    end else if (image_ready == '0) begin
      select_source  = SOURCE_MAP;
      select_address = map_address_r;
      select_beats   = map_burst_beats;
      select_valid   = map_ready;
    end
  end

  assign image_issue = issue && (image_ready != '0);

  // Give the other image the next turn after an image burst
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !busy_r) begin
      odd_turn_r <= 1'b0;
    end else if (image_issue) begin
      odd_turn_r <= (select_queue.image == IMAGE_INDEX_WIDTH'(IMAGE_EVEN));
    end
  end

  assign issue = busy_r && !stopping_r && !stop_now && select_valid &&
      (!awvalid_r || i_awready) && (!outstanding_full || response);

  // Keep the address of every burst until its response
  ngb_fifo #(
      .WIDTH(AXI_ADDR_WIDTH),
      .DEPTH(MAX_OUTSTANDING)
  ) u_address_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (issue),
      .i_push_data(select_address),
      .i_pop      (response),
      .o_head     (response_address),
      .o_count    (outstanding_count),
      .o_empty    (outstanding_empty),
      .o_full     (outstanding_full)
  );

  // Queue bursts for the write data channel in address order
  ngb_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(MAX_OUTSTANDING)
  ) u_burst_fifo (
      .i_clk      (i_clk),
      .i_rst_n    (i_rst_n),
      .i_push     (issue),
      .i_push_data({select_source, BURST_BEAT_WIDTH'(select_beats - 1'b1)}),
      .i_pop      (write_burst_done),
      .o_head     (write_burst),
      .o_count    (write_burst_count),
      .o_empty    (write_burst_empty),
      .o_full     (write_burst_full)
  );

  assign write_pending = !write_burst_empty;

  // Sequence the job
  assign quiet = outstanding_empty && (credit_return == '0) && (map_request_r == map_receive_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r     <= 1'b0;
      stopping_r <= 1'b0;
    end else if (!busy_r) begin
      if (i_start) begin
        busy_r     <= 1'b1;
        stopping_r <= 1'b0;
      end
    end else begin
      if (stop_now) begin
        stopping_r <= 1'b1;
      end
      // Finish when all is written or the drain is over
      if (quiet && (stopping_r || (plan_done_r == '1 && map_plan_done_r && bits_plan_done))) begin
        busy_r <= 1'b0;
      end
    end
  end

  // Pack bytes into the row queues, odd bytes only in quad mode
  assign byte_take[IMAGE_EVEN] = i_pixel_valid && busy_r && !stopping_r;
  assign byte_take[IMAGE_ODD]  = i_odd_valid && busy_r && !stopping_r && i_config.quad;
  always_comb begin
    for (int image = 0; image < IMAGES; image++) begin
      input_word[image] = input_row_r[image] ? write_pointer_r[ROWS*image+1] :
          write_pointer_r[ROWS*image];
      for (int row = 0; row < ROWS; row++) begin
        word_complete[ROWS*image+row] = byte_take[image] &&
            (32'(input_row_r[image]) == row) && (input_col_r[image][BEAT_SHIFT-1:0] == '1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (byte_take[IMAGE_EVEN]) begin
      image_buffer_r[input_row_r[IMAGE_EVEN]][input_word[IMAGE_EVEN]]
          [PIXEL_WIDTH*input_col_r[IMAGE_EVEN][BEAT_SHIFT-1:0]+:PIXEL_WIDTH] <= i_pixel;
    end
  end

  always_ff @(posedge i_clk) begin
    if (byte_take[IMAGE_ODD]) begin
      odd_buffer_r[input_row_r[IMAGE_ODD]][input_word[IMAGE_ODD]]
          [PIXEL_WIDTH*input_col_r[IMAGE_ODD][BEAT_SHIFT-1:0]+:PIXEL_WIDTH] <= i_odd_pixel;
    end
  end

  // Follow column, row and strip of each image's next byte
  always_ff @(posedge i_clk) begin
    for (int image = 0; image < IMAGES; image++) begin
      if (!i_rst_n || !busy_r) begin
        input_col_r[image]   <= '0;
        input_row_r[image]   <= 1'b0;
        input_strip_r[image] <= '0;
      end else if (byte_take[image]) begin
        input_row_r[image] <= !input_row_r[image];
        if (input_row_r[image]) begin
          if (SIZE_WIDTH'(input_col_r[image]) == i_config.width - 1'b1) begin
            input_col_r[image]   <= '0;
            input_strip_r[image] <= input_strip_r[image] + 1'b1;
          end else begin
            input_col_r[image] <= input_col_r[image] + 1'b1;
          end
        end
      end
    end
  end

  // Track words per queue
  always_ff @(posedge i_clk) begin
    for (int queue = 0; queue < QUEUES; queue++) begin
      if (!i_rst_n || !busy_r) begin
        write_pointer_r[queue] <= '0;
        ready_words_r[queue]   <= '0;
        stored_words_r[queue]  <= '0;
      end else begin
        if (word_complete[queue]) begin
          write_pointer_r[queue] <= write_pointer_r[queue] + 1'b1;
        end
        ready_words_r[queue] <= ready_words_r[queue] + queue_count_t'(word_complete[queue]) -
            ((issue && 32'(select_source) == queue) ? queue_count_t'(select_beats) : '0);
        stored_words_r[queue] <= stored_words_r[queue] + queue_count_t'(word_complete[queue]) -
            queue_count_t'(image_beat_sent[queue]);
      end
    end
  end

  // Copy each read pointer, one flop set per slice of the beat
  // One pointer would drive the read mux of all 64 bits of its queue. The keep attribute stops
  // synthesis from merging the identical copies back.
  for (genvar queue = 0; queue < QUEUES; queue++) begin : g_read_queue
    for (genvar slice = 0; slice < READ_SLICES; slice++) begin : g_read_slice
      queue_pointer_t read_pointer_r;

      (* keep *)
      always_ff @(posedge i_clk) begin
        if (!i_rst_n || !busy_r) begin
          read_pointer_r <= '0;
        end else if (image_beat_sent[queue]) begin
          read_pointer_r <= read_pointer_r + 1'b1;
        end
      end

      assign read_copies[queue][slice] = read_pointer_r;
    end
  end

  // Plan image bursts row by row
  always_ff @(posedge i_clk) begin
    for (int queue = 0; queue < QUEUES; queue++) begin
      if (!i_rst_n) begin
        plan_done_r[queue] <= 1'b1;
      end else if (!busy_r) begin
        // Plan no odd image without quad mode
        plan_done_r[queue] <= (queue / ROWS == IMAGE_ODD) && !i_config.quad;
        plan_address_r[queue]    <= ((queue / ROWS == IMAGE_ODD) ? i_config.odd_base :
            i_config.image_base) + ((queue % ROWS == 0) ? '0 : AXI_ADDR_WIDTH'(i_config.width));
        plan_beats_left_r[queue] <= row_beats;
        plan_rows_left_r[queue] <= ROW_WIDTH'(i_config.height[SIZE_WIDTH-1:1] - 1'b1);
      end else if (issue && 32'(select_source) == queue) begin
        if (select_beats == plan_beats_left_r[queue]) begin
          // Skip the other row of the strip
          plan_address_r[queue] <= plan_address_r[queue] +
              (AXI_ADDR_WIDTH'(select_beats) << BEAT_SHIFT) + AXI_ADDR_WIDTH'(i_config.width);
          plan_beats_left_r[queue] <= row_beats;
          if (plan_rows_left_r[queue] == '0) begin
            plan_done_r[queue] <= 1'b1;
          end else begin
            plan_rows_left_r[queue] <= plan_rows_left_r[queue] - 1'b1;
          end
        end else begin
          plan_address_r[queue] <= plan_address_r[queue] +
              (AXI_ADDR_WIDTH'(select_beats) << BEAT_SHIFT);
          plan_beats_left_r[queue] <= plan_beats_left_r[queue] - select_beats;
        end
      end
    end
  end

  // Buffer and plan the bit images
  ngb_wdma_bits #(
      .BUFFER_WORDS   (BIT_BUFFER_WORDS),
      .MAX_BURST_BEATS(MAX_BURST_BEATS)
  ) u_bits (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_busy         (busy_r),
      .i_stopping     (stopping_r),
      .i_thin         (i_config.thin),
      .i_width        (i_config.width),
      .i_height       (i_config.height),
      .i_bin_base     (i_config.bin_base),
      .i_skel_base    (i_config.skel_base),
      .i_bin_valid    (i_bin_valid),
      .i_bin_data     (i_bin_data),
      .o_bin_ready    (o_bin_ready),
      .i_skel_valid   (i_skel_valid),
      .i_skel_data    (i_skel_data),
      .o_skel_ready   (o_skel_ready),
      .o_burst_ready  (bits_ready),
      .o_burst_address(bits_address),
      .o_burst_beats  (bits_beats),
      .o_plan_done    (bits_plan_done),
      .i_issue        (issue && select_source == SOURCE_BITS),
      .i_beat_sent    (bits_beat_sent),
      .o_head         (bits_head)
  );

  // Request map records while the map buffer has room
  assign map_request_slot = MAP_BEAT_WIDTH'(map_request_r >> 1);
  assign map_receive_slot = MAP_BEAT_WIDTH'(map_receive_r >> 1);
  assign o_bmap_valid = busy_r && map_active_r && !stopping_r && (map_request_r < map_records_r) &&
      ((map_request_slot - map_sent_r) < MAP_BEAT_WIDTH'(MAP_BUFFER_BEATS));
  assign o_bmap_request.write = 1'b0;
  assign o_bmap_request.address = BLOCK_INDEX_WIDTH'(map_request_r);
  assign o_bmap_request.write_data = '0;
  assign o_bmap_request.write_mask = '0;

  assign map_last_record = (map_receive_r == map_records_r - 1'b1);
  assign map_beat_complete = i_bmap_read_valid && (map_receive_r[0] || map_last_record);

  // Store records, the unused half of an odd last beat reads as zero
  always_ff @(posedge i_clk) begin
    if (i_bmap_read_valid) begin
      if (map_receive_r[0]) begin
        map_buffer_r[map_receive_slot[MAP_POINTER_WIDTH-1:0]][RECORD_WIDTH+:RECORD_WIDTH] <=
            i_bmap_read_data;
      end else begin
        map_buffer_r[map_receive_slot[MAP_POINTER_WIDTH-1:0]] <= {
          {RECORD_WIDTH{1'b0}}, i_bmap_read_data
        };
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !busy_r) begin
      map_active_r      <= 1'b0;
      map_plan_done_r   <= 1'b0;
      map_request_r     <= '0;
      map_receive_r     <= '0;
      map_sent_r        <= '0;
      map_ready_beats_r <= '0;
    end else begin
      if (i_map_start && !map_active_r && !stopping_r) begin
        map_active_r     <= 1'b1;
        map_records_r    <= map_block_count;
        map_address_r    <= i_config.map_base;
        map_beats_left_r <= beats_t'((map_block_count + 1'b1) >> 1);
      end
      if (o_bmap_valid && i_bmap_grant) begin
        map_request_r <= map_request_r + 1'b1;
      end
      if (i_bmap_read_valid) begin
        map_receive_r <= map_receive_r + 1'b1;
      end
      if (map_beat_sent) begin
        map_sent_r <= map_sent_r + 1'b1;
      end
      map_ready_beats_r <= map_ready_beats_r + MAP_COUNT_WIDTH'(map_beat_complete) -
          ((issue && select_source == SOURCE_MAP) ? MAP_COUNT_WIDTH'(select_beats) : '0);
      if (issue && select_source == SOURCE_MAP) begin
        map_address_r    <= map_address_r + (AXI_ADDR_WIDTH'(select_beats) << BEAT_SHIFT);
        map_beats_left_r <= map_beats_left_r - select_beats;
        if (select_beats == map_beats_left_r) begin
          map_plan_done_r <= 1'b1;
        end
      end
    end
  end

  // Drive the write address channel
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awvalid_r <= 1'b0;
    end else if (issue) begin
      awvalid_r <= 1'b1;
    end else if (i_awready) begin
      awvalid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      awaddr_r <= select_address;
      awlen_r  <= AXI_LEN_WIDTH'(select_beats - 1'b1);
    end
  end

  assign o_awid    = '0;
  assign o_awaddr  = awaddr_r;
  assign o_awlen   = awlen_r;
  assign o_awsize  = AXI_SIZE_8_BYTES;
  assign o_awburst = AXI_BURST_INCR;
  assign o_awcache = AXI_CACHE_MODIFIABLE;
  assign o_awprot  = '0;
  assign o_awvalid = awvalid_r;

  // Send write data of the oldest burst
  assign write_beat = write_pending && i_wready;
  assign write_burst_done = write_beat && (write_beat_r == write_burst.last_beat);
  assign map_beat_sent = write_beat && (write_burst.source == SOURCE_MAP);
  assign bits_beat_sent = write_beat && (write_burst.source == SOURCE_BITS);
  always_comb begin
    for (int queue = 0; queue < QUEUES; queue++) begin
      image_beat_sent[queue] = write_beat && (32'(write_burst.source) == queue);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !busy_r) begin
      write_beat_r <= '0;
    end else if (write_burst_done) begin
      write_beat_r <= '0;
    end else if (write_beat) begin
      write_beat_r <= write_beat_r + 1'b1;
    end
  end

  // Read the head word of each row queue, each slice by its own pointer copy
  for (genvar queue = 0; queue < QUEUES; queue++) begin : g_queue_head
    localparam queue_index_t HEAD_QUEUE = queue_index_t'(QUEUE_INDEX_WIDTH'(queue));

    for (genvar slice = 0; slice < READ_SLICES; slice++) begin : g_head_slice
      assign queue_head[queue][slice*SLICE_WIDTH+:SLICE_WIDTH] =
          (HEAD_QUEUE.image == IMAGE_INDEX_WIDTH'(IMAGE_ODD)) ?
          odd_buffer_r[HEAD_QUEUE.row][read_copies[queue][slice]][slice*SLICE_WIDTH+:SLICE_WIDTH] :
          image_buffer_r[HEAD_QUEUE.row][read_copies[queue][slice]][slice*SLICE_WIDTH+:SLICE_WIDTH];
    end
  end

  always_comb begin
    o_wstrb = '1;
    case (write_burst.source)
      SOURCE_EVEN_FIRST, SOURCE_EVEN_SECOND, SOURCE_ODD_FIRST, SOURCE_ODD_SECOND: begin
        o_wdata = queue_head[QUEUE_INDEX_WIDTH'(write_burst.source)];
      end
      SOURCE_BITS: begin
        o_wdata = bits_head;
      end
      default: begin
        o_wdata = map_buffer_r[map_sent_r[MAP_POINTER_WIDTH-1:0]];
        // Write only the low record of an odd last beat
        if (map_records_r[0] && map_sent_r == map_beats_total - 1'b1) begin
          o_wstrb = LOW_RECORD_STROBE;
        end
      end
    endcase
  end

  assign o_wvalid = write_pending;
  assign o_wlast  = (write_beat_r == write_burst.last_beat);

  // Return two credits of an image for every pair of first and second row beats sent
  for (genvar image = 0; image < IMAGES; image++) begin : g_credit
    localparam int FIRST_QUEUE = queue_of(image, ROW_FIRST);
    localparam int SECOND_QUEUE = queue_of(image, ROW_SECOND);

    logic signed [CREDIT_WIDTH-1:0] beat_balance_r;
    logic        [CREDIT_WIDTH-1:0] credit_pending_r;
    logic                           credit_add;

    always_comb begin
      credit_add = 1'b0;
      if (image_beat_sent[FIRST_QUEUE] && beat_balance_r < 0) begin
        credit_add = 1'b1;
      end
      if (image_beat_sent[SECOND_QUEUE] && beat_balance_r > 0) begin
        credit_add = 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !busy_r) begin
        beat_balance_r   <= '0;
        credit_pending_r <= '0;
      end else begin
        if (image_beat_sent[FIRST_QUEUE]) begin
          beat_balance_r <= beat_balance_r + 1'b1;
        end else if (image_beat_sent[SECOND_QUEUE]) begin
          beat_balance_r <= beat_balance_r - 1'b1;
        end
        credit_pending_r <= credit_pending_r - CREDIT_WIDTH'(credit_pending_r != '0) +
            (credit_add ? CREDIT_WIDTH'(CREDITS_PER_PAIR) : '0);
      end
    end

    assign credit_return[image] = (credit_pending_r != '0);
  end

  assign o_credit_return     = credit_return[IMAGE_EVEN];
  assign o_odd_credit_return = credit_return[IMAGE_ODD];

  // Report every failing burst
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_valid_r <= 1'b0;
    end else begin
      error_valid_r <= response_error;
    end
  end

  always_ff @(posedge i_clk) begin
    if (response_error) begin
      error_r.cause   <= CAUSE_WRITE;
      error_r.address <= response_address;
    end
  end

  assign o_busy        = busy_r;
  assign o_error_valid = error_valid_r;
  assign o_error       = error_r;

  // Inputs not used by the write master
  logic unused_inputs;
  assign unused_inputs = ^{i_config.thin_threshold, i_config.thin_polarity,
                           i_config.thin_max_iterations, i_bid, i_bresp[0], i_config.blend, i_config.variance_threshold,
                           i_config.coherence_threshold, i_config.target_deviation,
                           i_config.default_frequency, i_config.output_shift,
                           i_config.output_offset, i_config.fill_value, i_config.frame_base,
                           i_config.height[0], input_strip_r[IMAGE_EVEN],
                           input_strip_r[IMAGE_ODD], write_burst_full, i_config.odd_shift};

`ifndef SYNTHESIS
  // Check every read pointer copy equals the first
  for (genvar queue = 0; queue < QUEUES; queue++) begin : g_check_read_copies
    for (genvar slice = 1; slice < READ_SLICES; slice++) begin : g_check_slice
      assert property (@(posedge i_clk) disable iff (!i_rst_n)
                       read_copies[queue][slice] == read_copies[queue][0])
      else $error("ngb_wdma: read pointer copies of queue %0d disagree", queue);
    end
  end

  // Count bytes, credits and beats of each image for the checks
  int unsigned   check_bytes_in   [IMAGES];
  int unsigned   check_credits    [IMAGES];
  int unsigned   check_image_beats[IMAGES];
  logic          page_crossed;
  bmap_request_t bmap_request_q;

  always_ff @(posedge i_clk) begin
    for (int image = 0; image < IMAGES; image++) begin
      if (!i_rst_n || (!busy_r && i_start)) begin
        check_bytes_in[image]    <= 0;
        check_credits[image]     <= 0;
        check_image_beats[image] <= 0;
      end else begin
        check_bytes_in[image] <= check_bytes_in[image] + 32'(byte_take[image]);
        check_credits[image] <= check_credits[image] + 32'(credit_return[image]);
        check_image_beats[image] <= check_image_beats[image] +
            32'(image_beat_sent[ROWS*image+:ROWS] != '0);
      end
    end
  end

  assign page_crossed = (13'(o_awaddr[11:0]) + (13'(o_awlen) << BEAT_SHIFT)) >= 13'd4096;

  // Check address held until accepted
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_awvalid && !i_awready) |=> (o_awvalid && $stable(
      o_awaddr
  ) && $stable(
      o_awlen
  )))
  else $error("ngb_wdma: write address changed before accepted");

  // Check write data held until accepted
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_wvalid && !i_wready) |=> (o_wvalid && $stable(
      o_wdata
  ) && $stable(
      o_wstrb
  ) && $stable(
      o_wlast
  )))
  else $error("ngb_wdma: write data changed before accepted");

  // Check burst length, alignment and 4 KB page
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_awvalid |-> (o_awlen < AXI_LEN_WIDTH'(MAX_BURST_BEATS) && !page_crossed &&
                                  o_awaddr[BEAT_SHIFT-1:0] == '0))
  else $error("ngb_wdma: burst too long, unaligned or across 4 KB");

  // Check outstanding limit
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   32'(outstanding_count) <= MAX_OUTSTANDING)
  else $error("ngb_wdma: too many bursts outstanding");

  // Check the last beat flag against the burst length
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_wvalid |-> (write_beat_r <= write_burst.last_beat))
  else $error("ngb_wdma: write beat past the burst length");

  // Check no new address after error or abort
  assert property (@(posedge i_clk) disable iff (!i_rst_n) (stopping_r || stop_now) |-> !issue)
  else $error("ngb_wdma: burst issued after error or abort");

  // Check a response only for a burst whose data is all sent
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   response |-> (write_burst_count < outstanding_count &&
                                 !(outstanding_count == OUTSTANDING_WIDTH'(1) && awvalid_r)))
  else $error("ngb_wdma: write response before its burst");

  for (genvar image = 0; image < IMAGES; image++) begin : g_image_checks
    // Check a byte never lands on an unsent word
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     byte_take[image] |->
                     (32'(stored_words_r[ROWS*image+32'(input_row_r[image])]) < QUEUE_WORDS))
    else $error("ngb_wdma: image %0d buffer overflow", image);

    // Check sent words were complete
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     (image_beat_sent[ROWS*image] |-> stored_words_r[ROWS*image] != '0) and
                     (image_beat_sent[ROWS*image+1] |-> stored_words_r[ROWS*image+1] != '0))
    else $error("ngb_wdma: image %0d buffer underflow", image);

    // Check bytes beyond the frame
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     byte_take[image] |->
                     (input_strip_r[image] < ROW_WIDTH'(i_config.height[SIZE_WIDTH-1:1])))
    else $error("ngb_wdma: image %0d byte beyond the frame", image);

    // Check credits never run ahead of sent beats or taken bytes, nor behind the buffer size
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     check_credits[image] <= check_image_beats[image] &&
                     CREDIT_RETURN_BYTES * check_credits[image] <= check_bytes_in[image] &&
                     check_bytes_in[image] <=
                     IMAGE_BUFFER_BYTES + CREDIT_RETURN_BYTES * check_credits[image])
    else $error("ngb_wdma: image %0d credit count out of range", image);
  end

  // Check no odd byte arrives and no odd burst is planned without quad mode
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (busy_r && !i_config.quad) |->
                   (!i_odd_valid && plan_done_r[QUEUES-1:ROWS] == '1 &&
                    stored_words_r[queue_of(
      IMAGE_ODD, ROW_FIRST
  )] == '0 && stored_words_r[queue_of(
      IMAGE_ODD, ROW_SECOND
  )] == '0))
  else $error("ngb_wdma: odd image traffic without quad mode");

  // Check no odd credit owed or returned without quad mode
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (busy_r && !i_config.quad) |->
                   (g_credit[IMAGE_ODD].beat_balance_r == '0 &&
                    g_credit[IMAGE_ODD].credit_pending_r == '0 && !o_odd_credit_return))
  else $error("ngb_wdma: odd image credit without quad mode");

  // Check the images take turns, so a ready burst of one image never waits for two of the other
  logic check_last_odd_r;
  logic check_last_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !busy_r) begin
      check_last_valid_r <= 1'b0;
      check_last_odd_r   <= 1'b0;
    end else if (image_issue) begin
      check_last_valid_r <= 1'b1;
      check_last_odd_r   <= select_queue.image;
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   image_issue && check_last_valid_r &&
                   (select_queue.image == check_last_odd_r) |->
                   ((check_last_odd_r ? image_ready[ROWS-1:0] : image_ready[QUEUES-1:ROWS]) == '0))
  else
    $error(
        "ngb_wdma: image %0d issued twice while the other image had a ready burst",
        select_queue.image
    );

  // Check a record lands on a free map slot
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_bmap_read_valid |-> ((map_receive_slot - map_sent_r) <
                                          MAP_BEAT_WIDTH'(MAP_BUFFER_BEATS) &&
                                          map_receive_r < map_request_r))
  else $error("ngb_wdma: map buffer overflow or unrequested record");

  // Check map request held until granted
  always_ff @(posedge i_clk) bmap_request_q <= o_bmap_request;
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_bmap_valid && !i_bmap_grant) |=> (o_bmap_valid || stopping_r) &&
                   (!o_bmap_valid || o_bmap_request == bmap_request_q))
  else $error("ngb_wdma: map request dropped before grant");

  // Check bit-image bursts wait for ready image bursts and go ahead of the map
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (issue && select_source == SOURCE_BITS) |-> (image_ready == '0))
  else $error("ngb_wdma: bit-image burst ahead of an image burst");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (issue && select_source == SOURCE_MAP) |-> !bits_ready)
  else $error("ngb_wdma: map burst ahead of a bit-image burst");

  // Check a job without error or abort ends only after both bit images are written
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (busy_r && !stopping_r) |=> (busy_r || bits_plan_done))
  else $error("ngb_wdma: job ended before the bit images were written");

  // Check idle outputs
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !busy_r |-> (!o_awvalid && !o_wvalid && !o_credit_return &&
                                !o_odd_credit_return && !o_error_valid && !o_bmap_valid &&
                                !o_bin_ready && !o_skel_ready))
  else $error("ngb_wdma: output active while idle");
`endif

endmodule
