// Write master unit test

module tb_wdma;
  import ngb_pkg::*;
  import ngb_unit_pkg::*;
  import ngb_unit_axi_pkg::*;

  localparam int SEED = 5;
  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int STRIP_OVERHEAD = 28;

  logic                                 clk;
  logic                                 rst_n;
  logic                                 start;
  logic                                 map_start;
  logic                                 abort;
  job_config_t                          job_config;
  logic                                 busy;
  logic                                 error_valid;
  error_report_t                        error_report;
  logic                                 pixel_valid;
  logic           [    PIXEL_WIDTH-1:0] pixel;
  logic                                 credit_return;
  logic                                 odd_valid;
  logic           [    PIXEL_WIDTH-1:0] odd_pixel;
  logic                                 odd_credit_return;
  logic                                 bmap_valid;
  bmap_request_t                        bmap_request;
  logic                                 bmap_grant;
  logic                                 bmap_read_valid;
  logic           [   RECORD_WIDTH-1:0] bmap_read_data;
  logic           [   AXI_ID_WIDTH-1:0] awid;
  logic           [ AXI_ADDR_WIDTH-1:0] awaddr;
  logic           [  AXI_LEN_WIDTH-1:0] awlen;
  logic           [                2:0] awsize;
  logic           [                1:0] awburst;
  logic           [                3:0] awcache;
  logic           [                2:0] awprot;
  logic                                 awvalid;
  logic                                 awready;
  logic           [ AXI_DATA_WIDTH-1:0] wdata;
  logic           [ AXI_STRB_WIDTH-1:0] wstrb;
  logic                                 wlast;
  logic                                 wvalid;
  logic                                 wready;
  logic           [                1:0] bresp;
  logic                                 bvalid;
  logic                                 bready;
  logic                                 bin_valid;
  logic           [THIN_WORD_WIDTH-1:0] bin_data;
  logic                                 bin_ready;
  logic                                 skel_valid;
  logic           [THIN_WORD_WIDTH-1:0] skel_data;
  logic                                 skel_ready;

  // Random sources of the filter model, the block map and the write slave, repeatable for one seed
  ngb_unit_random                       filter_random;
  ngb_unit_random                       grant_random;
  ngb_unit_random                       slave_random;
  ngb_unit_random                       thin_random;

  ngb_unit_clock u_clock (
      .o_clk  (clk),
      .o_rst_n(rst_n)
  );

  ngb_wdma u_dut (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_start            (start),
      .i_map_start        (map_start),
      .i_abort            (abort),
      .i_config           (job_config),
      .o_busy             (busy),
      .o_error_valid      (error_valid),
      .o_error            (error_report),
      .i_pixel_valid      (pixel_valid),
      .i_pixel            (pixel),
      .o_credit_return    (credit_return),
      .i_odd_valid        (odd_valid),
      .i_odd_pixel        (odd_pixel),
      .o_odd_credit_return(odd_credit_return),
      .i_bin_valid        (bin_valid),
      .i_bin_data         (bin_data),
      .o_bin_ready        (bin_ready),
      .i_skel_valid       (skel_valid),
      .i_skel_data        (skel_data),
      .o_skel_ready       (skel_ready),
      .o_bmap_valid       (bmap_valid),
      .o_bmap_request     (bmap_request),
      .i_bmap_grant       (bmap_grant),
      .i_bmap_read_valid  (bmap_read_valid),
      .i_bmap_read_data   (bmap_read_data),
      .o_awid             (awid),
      .o_awaddr           (awaddr),
      .o_awlen            (awlen),
      .o_awsize           (awsize),
      .o_awburst          (awburst),
      .o_awcache          (awcache),
      .o_awprot           (awprot),
      .o_awvalid          (awvalid),
      .i_awready          (awready),
      .o_wdata            (wdata),
      .o_wstrb            (wstrb),
      .o_wlast            (wlast),
      .o_wvalid           (wvalid),
      .i_wready           (wready),
      .i_bid              ('0),
      .i_bresp            (bresp),
      .i_bvalid           (bvalid),
      .o_bready           (bready)
  );

  // Job geometry of the running test
  int width;
  int height;
  int records;
  logic quad;
  logic [AXI_ADDR_WIDTH-1:0] image_base;
  logic [AXI_ADDR_WIDTH-1:0] odd_base;
  logic [AXI_ADDR_WIDTH-1:0] map_base;
  int job_number;
  longint unsigned cycle;
  // Bit images of a thinning job, binary image 0 and skeleton 1
  logic thin;
  logic [AXI_ADDR_WIDTH-1:0] bin_base;
  logic [AXI_ADDR_WIDTH-1:0] skel_base;
  int row_words;
  int bit_words;
  ngb_unit_errors checker_errors = new("error", 12);

  // Expected image byte and map record
  function automatic logic [7:0] image_byte(input int row, input int col);
    logic [31:0] mixed;
    mixed = (32'(job_number) * 32'h0001_0003 + 32'(row) * 32'h0000_9E37 + 32'(col)) * 32'h9E37_79B1;
    return mixed[23:16];
  endfunction

  function automatic logic [7:0] odd_byte(input int row, input int col);
    logic [31:0] mixed;
    mixed = (32'(job_number) * 32'h0007_0001 + 32'(row) * 32'h0000_7F4B + 32'(col)) * 32'h85EB_CA6B;
    return mixed[15:8];
  endfunction

  // Expected byte of an image, 0 the enhanced image and 1 the odd image
  function automatic logic [7:0] expected_byte(input int image, input int row, input int col);
    return (image == 0) ? image_byte(row, col) : odd_byte(row, col);
  endfunction

  // Expected word of a bit image
  function automatic logic [63:0] bit_word(input int image, input int index);
    logic [31:0] low;
    logic [31:0] high;
    low  = (32'(job_number) * 32'h0005_0009 + 32'(image) * 32'h0100_0193 + 32'(index)) *
        32'h9E37_79B1;
    high = (low ^ 32'h5BD1_E995) * 32'h85EB_CA6B;
    return {high, low};
  endfunction

  function automatic logic [31:0] map_record(input int index);
    return (32'(index) * 32'h2545_F491) ^ (32'(job_number) << 24);
  endfunction

  // Filter model: credits of both lanes, column steps, pipeline latency and lane gaps
  int unsigned pacing_random_percent;
  int unsigned pipeline_latency;
  int unsigned gap_percent;
  int unsigned foreground_percent;
  int unsigned max_kernels;
  int credit[2];
  int lowest_credit[2];
  int credit_pulses[2];
  int bytes_emitted[2];
  int columns_issued;
  int step_wait;
  int overhead_left;
  int credit_stall_cycles;
  longint unsigned ideal_filter_cycles;
  logic filter_running;
  typedef struct {
    longint unsigned emit_cycle;
    int row;
    int col;
  } byte_t;
  byte_t lane_queue[2][$];

  // Queue the two bytes of a column on one lane
  function automatic void queue_column(input int lane, input int row, input int col,
                                       input longint unsigned emit_cycle);
    byte_t entry;
    entry.col = col;
    for (int half = 0; half < 2; half++) begin
      entry.row = row + half;
      entry.emit_cycle = emit_cycle + 64'(half);
      lane_queue[lane].push_back(entry);
    end
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n || start) begin
      pixel_valid <= 1'b0;
      odd_valid   <= 1'b0;
      columns_issued = 0;
      step_wait = 0;
      overhead_left = 0;
      credit_stall_cycles = 0;
      ideal_filter_cycles = 0;
      for (int lane = 0; lane < 2; lane++) begin
        credit[lane] = IMAGE_BUFFER_BYTES;
        lowest_credit[lane] = IMAGE_BUFFER_BYTES;
        credit_pulses[lane] = 0;
        bytes_emitted[lane] = 0;
        lane_queue[lane].delete();
      end
    end else begin
      // Take credits back
      if (credit_return) begin
        credit[0] += CREDIT_RETURN_BYTES;
        credit_pulses[0]++;
        if (credit[0] > IMAGE_BUFFER_BYTES) begin
          checker_errors.add_at(cycle, "credit above the buffer size");
        end
      end
      if (odd_credit_return) begin
        credit[1] += CREDIT_RETURN_BYTES;
        credit_pulses[1]++;
        if (!quad) begin
          checker_errors.add_at(cycle, "odd credit returned without quad mode");
        end
        if (credit[1] > IMAGE_BUFFER_BYTES) begin
          checker_errors.add_at(cycle, "odd credit above the buffer size");
        end
      end
      // Start a column step when the last one is over and both lanes have credit
      if (filter_running && columns_issued < width * height / 2) begin
        if (step_wait != 0) begin
          step_wait--;
        end else if (overhead_left != 0) begin
          overhead_left--;
        end else if (pacing_random_percent == 0 || filter_random.range(
                99, 0
            ) < pacing_random_percent) begin
          if (credit[0] >= 2 && (!quad || credit[1] >= 2)) begin
            int row;
            int col;
            int step_cycles;
            longint unsigned emit_cycle;
            row = 2 * (columns_issued / width);
            col = columns_issued % width;
            emit_cycle = cycle + 64'(pipeline_latency);
            step_cycles = 2;
            if (!quad) begin
              queue_column(0, row, col, emit_cycle);
            end else if (filter_random.range(99, 0) >= foreground_percent) begin
              // Background step, both lanes in the same two cycles
              queue_column(0, row, col, emit_cycle);
              queue_column(1, row, col, emit_cycle);
            end else begin
              // Foreground step, even rows then odd rows after the last kernel
              step_cycles = 4 * int'(filter_random.range(max_kernels, 1));
              queue_column(0, row, col, emit_cycle + 64'(step_cycles - 4));
              queue_column(1, row, col, emit_cycle + 64'(step_cycles - 2));
            end
            credit[0] -= 2;
            if (quad) credit[1] -= 2;
            for (int lane = 0; lane < 2; lane++) begin
              if (credit[lane] < lowest_credit[lane]) lowest_credit[lane] = credit[lane];
            end
            ideal_filter_cycles += 64'(step_cycles);
            columns_issued++;
            step_wait = step_cycles - 1;
            if (col == width - 1) begin
              overhead_left = STRIP_OVERHEAD;
              ideal_filter_cycles += 64'(STRIP_OVERHEAD);
            end
          end else begin
            credit_stall_cycles++;
          end
        end
      end
      // Hand bytes over in order on each lane, with random gaps
      pixel_valid <= 1'b0;
      odd_valid   <= 1'b0;
      for (int lane = 0; lane < 2; lane++) begin
        if (lane_queue[lane].size() != 0 && cycle >= lane_queue[lane][0].emit_cycle &&
            (gap_percent == 0 || filter_random.range(
                99, 0
            ) >= gap_percent)) begin
          byte_t entry;
          entry = lane_queue[lane].pop_front();
          bytes_emitted[lane]++;
          if (lane == 0) begin
            pixel_valid <= 1'b1;
            pixel <= image_byte(entry.row, entry.col);
          end else begin
            odd_valid <= 1'b1;
            odd_pixel <= odd_byte(entry.row, entry.col);
          end
        end
      end
    end
  end

  // Block map model, grant combinational from valid
  int unsigned grant_percent;
  logic grant_enable;
  int map_requests;
  assign bmap_grant = bmap_valid && grant_enable;

  always @(posedge clk) begin
    grant_enable <= (grant_random.range(99, 0) < grant_percent);
    bmap_read_valid <= 1'b0;
    if (rst_n && bmap_valid && bmap_grant) begin
      if (bmap_request.write) checker_errors.add_at(cycle, "map request is a write");
      if (int'(bmap_request.address) != map_requests) begin
        checker_errors.add_at(cycle, $sformatf(
                              "map request %0d expected %0d", bmap_request.address, map_requests));
      end
      map_requests++;
      bmap_read_valid <= 1'b1;
      bmap_read_data  <= map_record(int'(bmap_request.address));
    end
  end

  // Thinning unit model: the binary image, then the skeleton, one word a cycle with an idle
  // cycle after each row, valid held until ready
  int unsigned thin_gap_percent;
  int thin_pass_gap;
  int thin_start_delay;
  logic thin_go;
  longint unsigned thin_start_cycle;
  logic thin_stopped;
  logic thin_finished;
  int thin_image;
  int thin_word;
  int thin_row_word;
  int thin_wait;
  int words_taken[2];
  int thin_stall[2];
  longint unsigned thin_first_cycle[2];
  longint unsigned thin_last_cycle[2];
  logic stop_seen_q;
  int ready_after_stop;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      bin_valid  <= 1'b0;
      skel_valid <= 1'b0;
      thin_stopped = 1'b0;
      thin_finished = 1'b0;
      thin_image = 0;
      thin_word = 0;
      thin_row_word = 0;
      thin_wait = 0;
      for (int image = 0; image < 2; image++) begin
        words_taken[image] = 0;
        thin_stall[image] = 0;
        thin_first_cycle[image] = 0;
        thin_last_cycle[image] = 0;
      end
    end else begin
      logic presenting;
      logic taken;
      presenting = (thin_image == 0) ? bin_valid : skel_valid;
      taken = (bin_valid && bin_ready) || (skel_valid && skel_ready);
      if ((bin_valid && !bin_ready) || (skel_valid && !skel_ready)) begin
        thin_stall[thin_image]++;
      end
      if (stop_seen_q && (bin_ready || skel_ready)) begin
        ready_after_stop++;
        checker_errors.add_at(cycle, "bit-image ready after a stop");
      end
      if ((bin_ready || skel_ready) && !thin) begin
        checker_errors.add_at(cycle, "bit-image ready without thinning");
      end
      if (bin_ready && skel_ready) begin
        checker_errors.add_at(cycle, "both bit-image streams ready");
      end
      if (abort) begin
        thin_stopped = 1'b1;
      end
      if (taken) begin
        words_taken[thin_image]++;
        thin_last_cycle[thin_image] = cycle;
        thin_word++;
        thin_row_word++;
        if (thin_row_word == row_words) begin
          thin_row_word = 0;
          thin_wait = 1;
        end
        if (thin_word == bit_words) begin
          thin_word = 0;
          if (thin_image == 0) begin
            thin_image = 1;
            thin_wait  = 1 + thin_pass_gap;
          end else begin
            thin_finished = 1'b1;
          end
        end
      end
      // Hold an untaken word, otherwise offer the next one
      if (!(presenting && !taken)) begin
        bin_valid  <= 1'b0;
        skel_valid <= 1'b0;
        if (thin_go && cycle >= thin_start_cycle && !thin_stopped && !thin_finished) begin
          if (thin_wait != 0) begin
            thin_wait--;
          end else if (thin_gap_percent == 0 || thin_random.range(99, 0) >= thin_gap_percent) begin
            if (thin_word == 0) begin
              thin_first_cycle[thin_image] = cycle + 1;
            end
            if (thin_image == 0) begin
              bin_valid <= 1'b1;
              bin_data  <= bit_word(0, thin_word);
            end else begin
              skel_valid <= 1'b1;
              skel_data  <= bit_word(1, thin_word);
            end
          end
        end
      end
    end
    stop_seen_q <= stop_seen;
  end

  // Write slave settings
  int unsigned awready_percent;
  logic [AXI_ADDR_WIDTH-1:0] first_aw_address;
  int unsigned wready_percent;
  int unsigned stall_percent_per_mille;
  int unsigned min_response_latency;
  int unsigned max_response_latency;
  logic [AXI_ADDR_WIDTH-1:0] error_address[$];
  logic [1:0] error_response[$];

  typedef struct {
    logic [AXI_ADDR_WIDTH-1:0] address;
    int beats;
    int beat;
    logic [1:0] response;
    longint unsigned ready_cycle;
  } burst_t;

  typedef struct {
    logic [AXI_DATA_WIDTH-1:0] data;
    logic [AXI_STRB_WIDTH-1:0] strobe;
    logic last;
  } beat_t;

  burst_t address_queue[$];
  burst_t response_queue[$];
  beat_t data_queue[$];
  int outstanding;
  int max_outstanding_seen;
  int aw_count;
  int aw_after_stop;
  int stall_cycles_left;
  int stall_count;
  logic stop_seen;
  ngb_unit_axi_hold aw_hold = new("AW");
  logic wvalid_q;
  beat_t wbeat_q;
  logic awvalid_seen;
  logic [AXI_ADDR_WIDTH-1:0] failed_bursts[$];
  byte unsigned image_written[2][];
  byte unsigned map_written[];
  byte unsigned bit_written[2][];
  int bus_log;

  // Bit image that holds an address, 0 binary, 1 skeleton, or -1 for none
  function automatic int bit_image_of(input logic [AXI_ADDR_WIDTH-1:0] address);
    if (thin && address - bin_base < 32'(bit_words * 8)) return 0;
    if (thin && address - skel_base < 32'(bit_words * 8)) return 1;
    return -1;
  endfunction

  // Image that holds an address, 0 enhanced, 1 odd, or -1 for none
  function automatic int image_of(input logic [AXI_ADDR_WIDTH-1:0] address);
    if (address - image_base < 32'(width * height)) return 0;
    if (quad && address - odd_base < 32'(width * height)) return 1;
    return -1;
  endfunction

  function automatic logic regions_overlap();
    longint image_start = longint'(image_base);
    longint odd_start = longint'(odd_base);
    longint map_start_address = longint'(map_base);
    longint image_bytes = longint'(width * height);
    longint map_bytes = longint'(records * 4);
    longint starts[5];
    longint sizes[5];
    if ((image_start < map_start_address + map_bytes && map_start_address < image_start + image_bytes) ||
        (odd_start < map_start_address + map_bytes && map_start_address < odd_start + image_bytes) ||
        (odd_start < image_start + image_bytes && image_start < odd_start + image_bytes)) begin
      return 1'b1;
    end
    if (!thin) return 1'b0;
    // Check the bit images against each other and the rest
    starts = '{image_start, odd_start, map_start_address, longint'(bin_base), longint'(skel_base)};
    sizes = '{
        image_bytes,
        image_bytes,
        map_bytes,
        longint'(bit_words * 8),
        longint'(bit_words * 8)
    };
    for (int first = 3; first < 5; first++) begin
      for (int second = 0; second < first; second++) begin
        if (starts[first] < starts[second] + sizes[second] &&
            starts[second] < starts[first] + sizes[first]) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  function automatic logic [AXI_ADDR_WIDTH-1:0] base_of(input int image);
    return (image == 0) ? image_base : odd_base;
  endfunction

  // Position of a byte in the filter's output order
  function automatic int output_index(input int row, input int col);
    return (row / 2) * 2 * width + 2 * col + (row % 2);
  endfunction

  // Check that all data of a burst has arrived before its address
  task automatic check_burst_buffered(input logic [AXI_ADDR_WIDTH-1:0] address, input int beats);
    int offset;
    int last_byte;
    int image;
    image = image_of(address);
    if (bit_image_of(address) >= 0) begin
      image  = bit_image_of(address);
      offset = int'(address - ((image == 0) ? bin_base : skel_base));
      if (offset + beats * 8 > bit_words * 8) begin
        checker_errors.add_at(cycle, "bit-image burst past the image end");
      end else if (offset / 8 + beats > words_taken[image]) begin
        checker_errors.add_at(cycle, $sformatf(
                              "bit-image address %h issued before its words", address));
      end
    end else if (image >= 0) begin
      offset = int'(address - base_of(image));
      last_byte = offset + beats * 8 - 1;
      if (last_byte >= width * height || offset / width != last_byte / width) begin
        checker_errors.add_at(cycle, "image burst crosses a row end");
      end else if (output_index(last_byte / width, last_byte % width) >= bytes_emitted[image]) begin
        checker_errors.add_at(cycle, $sformatf("address %h issued before its data", address));
      end
    end else begin
      offset = int'(address - map_base);
      last_byte = offset + beats * 8 - 1;
      if (offset < 0 || offset >= records * 4) begin
        checker_errors.add_at(cycle, $sformatf("burst at %h outside images and map", address));
      end else if (last_byte / 4 >= map_requests + 1 && last_byte / 4 < records) begin
        checker_errors.add_at(cycle, $sformatf("map address %h issued before its records", address
                              ));
      end
    end
  endtask

  // Record the bytes of one beat
  task automatic write_beat(input logic [AXI_ADDR_WIDTH-1:0] address, input beat_t beat);
    for (int lane = 0; lane < 8; lane++) begin
      if (beat.strobe[lane]) begin
        int offset;
        int image;
        int bit_image;
        image = image_of(address + 32'(lane));
        bit_image = bit_image_of(address + 32'(lane));
        if (bit_image >= 0) begin
          logic [63:0] expected_word;
          offset = int'(address + 32'(lane) - ((bit_image == 0) ? bin_base : skel_base));
          expected_word = bit_word(bit_image, offset / 8);
          if (bit_written[bit_image][offset] != 0) begin
            checker_errors.add_at(cycle, $sformatf(
                                  "bit image %0d byte %0d written twice", bit_image, offset));
          end
          bit_written[bit_image][offset]++;
          if (beat.data[8*lane+:8] != expected_word[8*(offset%8)+:8]) begin
            checker_errors.add_at(cycle, $sformatf(
                                  "bit image %0d byte %0d is %h expected %h",
                                  bit_image,
                                  offset,
                                  beat.data[8*lane+:8],
                                  expected_word[8*(offset%8)+:8]
                                  ));
          end
        end else if (image >= 0) begin
          logic [7:0] expected;
          offset   = int'(address + 32'(lane) - base_of(image));
          expected = expected_byte(image, offset / width, offset % width);
          if (image_written[image][offset] != 0) begin
            checker_errors.add_at(cycle, $sformatf("image %0d byte %0d written twice", image, offset
                                  ));
          end
          image_written[image][offset]++;
          if (beat.data[8*lane+:8] != expected) begin
            checker_errors.add_at(cycle, $sformatf(
                                  "image %0d byte %0d is %h expected %h",
                                  image,
                                  offset,
                                  beat.data[8*lane+:8],
                                  expected
                                  ));
          end
        end else begin
          offset = int'(address + 32'(lane) - map_base);
          if (offset >= 0 && offset < records * 4) begin
            logic [31:0] expected_record;
            expected_record = map_record(offset / 4);
            if (map_written[offset] != 0) begin
              checker_errors.add_at(cycle, $sformatf("map byte %0d written twice", offset));
            end
            map_written[offset]++;
            if (beat.data[8*lane+:8] != expected_record[8*(offset%4)+:8]) begin
              checker_errors.add_at(cycle, $sformatf(
                                    "map byte %0d is %h expected %h",
                                    offset,
                                    beat.data[8*lane+:8],
                                    expected_record[8*(offset%4)+:8]
                                    ));
            end
          end else begin
            checker_errors.add_at(
                cycle, $sformatf("byte written outside images and map at %h", address + 32'(lane)));
          end
        end
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      awready <= 1'b0;
      wready  <= 1'b0;
      bvalid  <= 1'b0;
      aw_hold.clear();
      wvalid_q <= 1'b0;
      awvalid_seen <= 1'b0;
      stall_cycles_left = 0;
    end else begin
      // Check channel stability
      aw_hold.check(checker_errors, cycle, awvalid, awready, awaddr, awlen);
      if (wvalid_q && (!wvalid || wdata != wbeat_q.data || wstrb != wbeat_q.strobe ||
                       wlast != wbeat_q.last)) begin
        checker_errors.add_at(cycle, "W changed before WREADY");
      end
      wvalid_q <= wvalid && !wready;
      wbeat_q.data <= wdata;
      wbeat_q.strobe <= wstrb;
      wbeat_q.last <= wlast;
      // Check data is buffered when an address first appears
      if (awvalid && !awvalid_seen) begin
        check_burst_buffered(awaddr, 32'(awlen) + 1);
      end
      awvalid_seen <= awvalid && !awready;
      // Log the channels when asked
      if (bus_log != 0) begin
        if (awvalid && awready) $fdisplay(bus_log, "%0d AW %h %0d", cycle, awaddr, awlen);
        if (wvalid && wready) $fdisplay(bus_log, "%0d W %h %h %0d", cycle, wdata, wstrb, wlast);
        if (bvalid && bready) $fdisplay(bus_log, "%0d B %0d", cycle, bresp);
        if (credit_return) $fdisplay(bus_log, "%0d CREDIT", cycle);
        if (odd_credit_return) $fdisplay(bus_log, "%0d ODD_CREDIT", cycle);
        if (!busy) $fdisplay(bus_log, "%0d IDLE", cycle);
      end
      // Take a response
      if (bvalid && bready) begin
        void'(response_queue.pop_front());
        outstanding--;
      end
      // Take an address
      if (awvalid && awready) begin
        burst_t burst;
        aw_count++;
        if (aw_count == 1) first_aw_address = awaddr;
        if (stop_seen) aw_after_stop++;
        check_axi_address(checker_errors, cycle, "AW", awaddr, awlen, awsize, awburst, awcache,
                          awprot, awid);
        burst.address = awaddr;
        burst.beats = int'(awlen) + 1;
        burst.beat = 0;
        burst.response = 2'b00;
        foreach (error_address[entry]) begin
          int offset;
          offset = int'(error_address[entry] - awaddr);
          if (offset >= 0 && offset < burst.beats * 8) begin
            burst.response = error_response[entry];
          end
        end
        address_queue.push_back(burst);
        outstanding++;
        if (outstanding > max_outstanding_seen) max_outstanding_seen = outstanding;
        if (outstanding > 4) checker_errors.add_at(cycle, "more than 4 bursts outstanding");
      end
      // Take a data beat
      if (wvalid && wready) begin
        beat_t beat;
        beat.data   = wdata;
        beat.strobe = wstrb;
        beat.last   = wlast;
        data_queue.push_back(beat);
      end
      // Match data to addresses in order
      while (address_queue.size() != 0 && data_queue.size() != 0) begin
        beat_t beat;
        logic [AXI_ADDR_WIDTH-1:0] beat_address;
        logic is_last;
        beat = data_queue.pop_front();
        beat_address = address_queue[0].address + 32'(address_queue[0].beat) * 8;
        is_last = (address_queue[0].beat == address_queue[0].beats - 1);
        if (beat.last != is_last) begin
          checker_errors.add_at(cycle, $sformatf(
                                "WLAST wrong in burst at %h", address_queue[0].address));
        end
        if (beat.strobe != 8'hFF && !(beat.strobe == 8'h0F && records % 2 == 1 &&
                                      beat_address == map_base + 32'(records / 2) * 8)) begin
          checker_errors.add_at(cycle, $sformatf("strobe %h at %h", beat.strobe, beat_address));
        end
        if (beat_address == map_base + 32'(records / 2) * 8 && records % 2 == 1 &&
            beat.strobe != 8'h0F) begin
          checker_errors.add_at(cycle, "last map beat of an odd count not strobed 0x0F");
        end
        write_beat(beat_address, beat);
        address_queue[0].beat++;
        if (is_last) begin
          burst_t done;
          done = address_queue.pop_front();
          done.ready_cycle = cycle +
              64'(slave_random.range(max_response_latency, min_response_latency));
          response_queue.push_back(done);
        end
      end
      // Long stalls of address and data channels
      if (stall_cycles_left == 0 && slave_random.range(999, 0) < stall_percent_per_mille) begin
        stall_cycles_left = slave_random.range(800, 100);
        stall_count++;
      end
      if (stall_cycles_left != 0) begin
        stall_cycles_left--;
        awready <= 1'b0;
        wready  <= 1'b0;
      end else begin
        awready <= (slave_random.range(99, 0) < awready_percent);
        wready  <= (slave_random.range(99, 0) < wready_percent);
      end
      // Respond in order, the taken response is already removed
      if (!(bvalid && !bready)) begin
        if (response_queue.size() != 0 && cycle >= response_queue[0].ready_cycle) begin
          bvalid <= 1'b1;
          bresp  <= response_queue[0].response;
          if (response_queue[0].response != 2'b00) begin
            failed_bursts.push_back(response_queue[0].address);
          end
        end else begin
          bvalid <= 1'b0;
          bresp  <= 2'bxx;
        end
      end
    end
  end

  // Error reports
  error_report_t reports[$];
  always @(posedge clk) begin
    if (rst_n && error_valid) begin
      reports.push_back(error_report);
      stop_seen <= 1'b1;
    end
  end

  ngb_unit_tally tally = new("wdma");

  task automatic set_slave(input int unsigned aw_percent, input int unsigned w_percent,
                           input int unsigned stall_per_mille, input int unsigned latency_low,
                           input int unsigned latency_high);
    awready_percent = aw_percent;
    wready_percent = w_percent;
    stall_percent_per_mille = stall_per_mille;
    min_response_latency = latency_low;
    max_response_latency = latency_high;
  endtask

  task automatic clear_state();
    job_number++;
    checker_errors.clear();
    reports.delete();
    failed_bursts.delete();
    error_address.delete();
    error_response.delete();
    aw_count = 0;
    aw_after_stop = 0;
    max_outstanding_seen = 0;
    map_requests = 0;
    stall_count = 0;
    stop_seen = 1'b0;
    ready_after_stop = 0;
  endtask

  // Abort once this many words of a bit image are taken, image -1 for none
  int abort_word_image = -1;
  int abort_word;

  // Run one job; abort_cycle < 0 means none, abort_on_error pulses abort after a report
  task automatic run_job(input int job_width, input int job_height,
                         input logic [AXI_ADDR_WIDTH-1:0] job_image_base,
                         input logic [AXI_ADDR_WIDTH-1:0] job_map_base, input int abort_cycle,
                         input logic abort_on_error, output int cycles, output logic timed_out);
    int   error_cycle;
    int   map_step;
    logic map_started;
    width = job_width;
    height = job_height;
    records = (width / 16) * (height / 16);
    image_base = job_image_base;
    map_base = job_map_base;
    row_words = (width + 63) / 64;
    bit_words = height * row_words;
    image_written[0] = new[width * height];
    image_written[1] = new[width * height];
    map_written = new[records * 4];
    bit_written[0] = new[bit_words * 8];
    bit_written[1] = new[bit_words * 8];
    if (regions_overlap()) begin
      checker_errors.add("test setup: images and map overlap");
    end
    job_config = '0;
    job_config.quad = quad;
    job_config.width = SIZE_WIDTH'(width);
    job_config.height = SIZE_WIDTH'(height);
    job_config.image_base = image_base;
    job_config.odd_base = odd_base;
    job_config.map_base = map_base;
    job_config.thin = thin;
    job_config.bin_base = bin_base;
    job_config.skel_base = skel_base;
    // Fields the write master does not read
    job_config.thin_threshold = 8'hA5;
    job_config.thin_max_iterations = 4'd15;
    thin_go = 1'b0;
    @(negedge clk);
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    filter_running = 1'b1;
    map_started = 1'b0;
    map_step = -1;
    error_cycle = -1;
    timed_out = 1'b0;
    cycles = 1;
    for (int step = 0;; step++) begin
      if (step == abort_cycle || (abort_cycle == ABORT_IN_MAP && map_step >= 0 &&
                                  step == map_step + MAP_ABORT_DELAY)) begin
        abort = 1'b1;
        stop_seen = 1'b1;
        filter_running = 1'b0;
      end
      if (abort_on_error && error_cycle >= 0 && step == error_cycle + 2) begin
        abort = 1'b1;
      end
      if (thin && abort_word_image >= 0 && !stop_seen &&
          words_taken[abort_word_image] >= abort_word) begin
        abort = 1'b1;
        stop_seen = 1'b1;
        filter_running = 1'b0;
      end
      // Start the thinning unit once the filter has handed over every byte
      if (thin && !thin_go && bytes_emitted[0] == width * height &&
          (!quad || bytes_emitted[1] == width * height)) begin
        thin_go = 1'b1;
        thin_start_cycle = cycle + 64'(thin_start_delay);
      end
      // Start the map once the filter has handed over every byte and the bit images
      if (!map_started && !stop_seen && bytes_emitted[0] == width * height &&
          (!quad || bytes_emitted[1] == width * height) && (!thin || thin_finished)) begin
        repeat (2) @(negedge clk);
        cycles += 2;
        map_start   = 1'b1;
        map_started = 1'b1;
        map_step    = step;
      end
      @(negedge clk);
      cycles++;
      abort = 1'b0;
      map_start = 1'b0;
      if (stop_seen && error_cycle < 0) begin
        error_cycle = step;
        filter_running = 1'b0;
      end
      if (!busy) begin
        break;
      end
      if (step > WATCHDOG_CYCLES) begin
        timed_out = 1'b1;
        break;
      end
    end
    filter_running = 1'b0;
    repeat (5) @(negedge clk);
  endtask

  // Count bytes written once, and bytes left unwritten
  function automatic int unwritten_bytes();
    int missing = 0;
    foreach (image_written[0][offset]) missing += int'(image_written[0][offset] == 0);
    if (quad) begin
      foreach (image_written[1][offset]) missing += int'(image_written[1][offset] == 0);
    end
    foreach (map_written[offset]) missing += int'(map_written[offset] == 0);
    if (thin) begin
      foreach (bit_written[0][offset]) missing += int'(bit_written[0][offset] == 0);
      foreach (bit_written[1][offset]) missing += int'(bit_written[1][offset] == 0);
    end
    return missing;
  endfunction

  task automatic judge(input string name, input logic ok, input string detail);
    tally.judge(name, ok && checker_errors.count == 0, detail, $sformatf(
                "%s (%0d checker errors)", detail, checker_errors.count));
  endtask

  // Write whole images and map and check every byte. A budget run also checks that no column
  // waits for write space and that the job ends within the strip formula plus the drain.
  task automatic test_job(input string name, input int job_width, input int job_height,
                          input logic [AXI_ADDR_WIDTH-1:0] job_image_base,
                          input logic [AXI_ADDR_WIDTH-1:0] job_odd_base,
                          input logic [AXI_ADDR_WIDTH-1:0] job_map_base, input logic with_budget);
    int cycles;
    int budget_cycles;
    logic timed_out;
    int missing;
    string detail;
    logic credits_ok;
    clear_state();
    odd_base = job_odd_base;
    run_job(job_width, job_height, job_image_base, job_map_base, -1, 1'b0, cycles, timed_out);
    missing = unwritten_bytes();
    // Allow the map, the last responses and, in quad mode, the last 16-beat bursts of the two
    // odd rows, which leave after the last byte like those of the enhanced image
    budget_cycles = int'(ideal_filter_cycles) + int'(pipeline_latency) + records + 100 +
        (quad ? 2 * 16 : 0);
    detail = $sformatf("%0dx%0d, %0d records, %0d cycles", width, height, records, cycles);
    if (with_budget) begin
      detail = {detail, $sformatf(" (budget %0d)", budget_cycles)};
    end
    detail = {
      detail,
      $sformatf(
          ", %0d bursts, %0d unwritten, max outstanding %0d",
          aw_count,
          missing,
          max_outstanding_seen
      )
    };
    detail = {
      detail,
      $sformatf(
          ", %0d/%0d credit pulses, lowest credit %0d/%0d bytes, %0d credit stall cycles",
          credit_pulses[0],
          credit_pulses[1],
          lowest_credit[0],
          lowest_credit[1],
          credit_stall_cycles
      )
    };
    detail = {detail, $sformatf(", %0d long stalls", stall_count)};
    credits_ok = credit[0] == IMAGE_BUFFER_BYTES && credit_pulses[0] == width * height / 8;
    if (quad) begin
      credits_ok &= credit[1] == IMAGE_BUFFER_BYTES && credit_pulses[1] == width * height / 8;
    end else begin
      credits_ok &= credit_pulses[1] == 0;
    end
    judge(name,
          !timed_out && missing == 0 && reports.size() == 0 && outstanding == 0 &&
          address_queue.size() == 0 && data_queue.size() == 0 && credits_ok &&
          (!with_budget || (cycles <= budget_cycles && credit_stall_cycles == 0)),
          detail);
  endtask

  // Fail bursts while others are in flight
  localparam logic [AXI_ADDR_WIDTH-1:0] ERROR_IMAGE_BASE = 32'h0100_0F00;
  localparam logic [AXI_ADDR_WIDTH-1:0] ERROR_ODD_BASE = 32'h0180_0F40;
  localparam logic [AXI_ADDR_WIDTH-1:0] ERROR_MAP_BASE = 32'h0200_0F80;
  localparam logic [AXI_ADDR_WIDTH-1:0] ERROR_BIN_BASE = 32'h0280_0FC8;
  localparam logic [AXI_ADDR_WIDTH-1:0] ERROR_SKEL_BASE = 32'h0290_0FF0;

  task automatic test_error(input string name, input int job_width, input int job_height,
                            input logic [AXI_ADDR_WIDTH-1:0] addresses[$],
                            input logic [1:0] response, input logic abort_on_error,
                            input int min_reports);
    int   cycles;
    logic timed_out;
    logic ok;
    clear_state();
    foreach (addresses[entry]) begin
      error_address.push_back(addresses[entry]);
      error_response.push_back(response);
    end
    odd_base = ERROR_ODD_BASE;
    run_job(job_width, job_height, ERROR_IMAGE_BASE, ERROR_MAP_BASE, -1, abort_on_error, cycles,
            timed_out);
    ok = !timed_out && outstanding == 0 && address_queue.size() == 0 &&
        data_queue.size() == 0 && reports.size() >= min_reports && aw_after_stop <= 1 &&
        reports.size() == failed_bursts.size() && ready_after_stop == 0;
    foreach (reports[entry]) begin
      if (entry < failed_bursts.size()) begin
        ok &= reports[entry].cause == CAUSE_WRITE && reports[entry].address == failed_bursts[entry];
      end
    end
    judge(name, ok, $sformatf(
          {
            "%0d reports, first address %h, %0d failed bursts, %0d bursts, ",
            "%0d issued after the report, %0d cycles"
          },
          reports.size(),
          (reports.size() != 0) ? reports[0].address : '0,
          failed_bursts.size(),
          aw_count,
          aw_after_stop,
          cycles
          ));
  endtask

  // Abort while bursts are in flight, at a step or a few cycles after the map starts
  localparam int ABORT_IN_MAP = -2;
  localparam int MAP_ABORT_DELAY = 6;

  task automatic test_abort(input string name, input int job_width, input int job_height,
                            input int abort_cycle);
    int   cycles;
    logic timed_out;
    clear_state();
    odd_base  = 32'h0340_0000;
    bin_base  = 32'h0350_0FF8;
    skel_base = 32'h0360_0FC0;
    run_job(job_width, job_height, 32'h0300_0000, 32'h0300_8000, abort_cycle, 1'b0, cycles,
            timed_out);
    judge(name,
          !timed_out && outstanding == 0 && address_queue.size() == 0 &&
          data_queue.size() == 0 && reports.size() == 0 && aw_after_stop <= 1,
          $sformatf(
          "abort at %0d, busy fell after %0d cycles, %0d bursts, %0d issued after abort",
          abort_cycle,
          cycles,
          aw_count,
          aw_after_stop
          ));
  endtask

  // Set the mode of the next jobs and the foreground share and kernels of quad mode
  task automatic set_quad(input logic on, input int unsigned foreground,
                          input int unsigned kernels);
    quad = on;
    foreground_percent = foreground;
    max_kernels = kernels;
  endtask

  // Fill both lanes in the same cycles, so that both images have their first burst ready at
  // once, and check that the enhanced image takes the first turn
  task automatic test_first_turn(input string name);
    int   cycles;
    logic timed_out;
    int   missing;
    clear_state();
    set_quad(1'b1, 0, 1);
    odd_base = 32'h0900_2000;
    run_job(64, 64, 32'h0900_0000, 32'h0900_4000, -1, 1'b0, cycles, timed_out);
    missing = unwritten_bytes();
    judge(name, !timed_out && missing == 0 && image_of(first_aw_address) == 0, $sformatf(
          "first AW at %h in image %0d, %0d unwritten, %0d cycles",
          first_aw_address,
          image_of(
              first_aw_address
          ),
          missing,
          cycles
          ));
  endtask

  // Write both bit images after the images and map and check every byte. Each pass takes at
  // most H * (ceil(W / 64) + 1) + 32 cycles, the first W cycles more for the image bursts still
  // queued when it starts, and the skeleton pass is never held up by the buffer.
  task automatic test_thin_job(
      input string name, input int job_width, input int job_height,
      input logic [AXI_ADDR_WIDTH-1:0] job_image_base,
      input logic [AXI_ADDR_WIDTH-1:0] job_odd_base, input logic [AXI_ADDR_WIDTH-1:0] job_map_base,
      input logic [AXI_ADDR_WIDTH-1:0] job_bin_base, input logic [AXI_ADDR_WIDTH-1:0] job_skel_base,
      input logic with_bound);
    int   cycles;
    logic timed_out;
    int   missing;
    int   bound;
    int   pass_cycles[2];
    logic ok;
    clear_state();
    odd_base  = job_odd_base;
    bin_base  = job_bin_base;
    skel_base = job_skel_base;
    run_job(job_width, job_height, job_image_base, job_map_base, -1, 1'b0, cycles, timed_out);
    missing = unwritten_bytes();
    bound = bit_words + height + 32;
    pass_cycles[0] = int'(thin_last_cycle[0] - thin_start_cycle) + 1;
    pass_cycles[1] = int'(thin_last_cycle[1] - thin_first_cycle[1]) + 2;
    ok = !timed_out && missing == 0 && reports.size() == 0 && outstanding == 0 &&
        address_queue.size() == 0 && data_queue.size() == 0 && words_taken[0] == bit_words &&
        words_taken[1] == bit_words;
    if (with_bound) begin
      ok &= pass_cycles[0] <= bound + width && pass_cycles[1] <= bound && thin_stall[1] == 0;
    end
    judge(name, ok, $sformatf(
          {
            "%0dx%0d, %0d words per image, passes %0d and %0d cycles (bound %0d, first %0d), ",
            "%0d and %0d stall cycles, %0d bursts, %0d unwritten, %0d cycles"
          },
          width,
          height,
          bit_words,
          pass_cycles[0],
          pass_cycles[1],
          bound,
          bound + width,
          thin_stall[0],
          thin_stall[1],
          aw_count,
          missing,
          cycles
          ));
  endtask

  // Abort once a number of words of one bit image is taken
  task automatic test_thin_abort(input string name, input int job_width, input int job_height,
                                 input int image, input int words);
    int   cycles;
    logic timed_out;
    clear_state();
    odd_base = 32'h0340_0000;
    bin_base = 32'h0350_0FF8;
    skel_base = 32'h0360_0FC0;
    abort_word_image = image;
    abort_word = words;
    run_job(job_width, job_height, 32'h0300_0000, 32'h0300_8000, -1, 1'b0, cycles, timed_out);
    abort_word_image = -1;
    judge(name,
          !timed_out && outstanding == 0 && address_queue.size() == 0 &&
          data_queue.size() == 0 && reports.size() == 0 && aw_after_stop <= 1 &&
          ready_after_stop == 0 && words_taken[image] >= words,
          $sformatf(
          "abort after %0d words of image %0d, %0d and %0d taken, busy fell after %0d cycles, %0d bursts, %0d issued after abort",
          words,
          image,
          words_taken[0],
          words_taken[1],
          cycles,
          aw_count,
          aw_after_stop
          ));
  endtask

  logic [AXI_ADDR_WIDTH-1:0] failing[$];

  // Print a section title, and mark it in the bus log
  task automatic section(input string title);
    $display("%s", title);
    if (bus_log != 0) $fdisplay(bus_log, "%0d SECTION %s", cycle, title);
  endtask

  initial begin
    string bus_log_name;
    filter_random = new(SEED);
    grant_random = new(SEED, 1);
    slave_random = new(SEED, 2);
    thin_random = new(SEED, 3);
    bus_log = 0;
    if ($value$plusargs("bus_log=%s", bus_log_name)) begin
      bus_log = $fopen(bus_log_name, "w");
    end
    cycle = 0;
    job_number = 0;
    start = 1'b0;
    map_start = 1'b0;
    abort = 1'b0;
    filter_running = 1'b0;
    job_config = '0;
    first_aw_address = '0;
    thin = 1'b0;
    thin_go = 1'b0;
    thin_start_cycle = 0;
    thin_start_delay = 2;
    thin_pass_gap = 0;
    thin_gap_percent = 0;
    bin_base = '0;
    skel_base = '0;
    pipeline_latency = 12;
    pacing_random_percent = 0;
    gap_percent = 0;
    grant_percent = 100;
    set_quad(1'b0, 0, 1);
    set_slave(100, 100, 0, 2, 2);
    clear_state();

    u_clock.reset(5);
    repeat (2) @(negedge clk);

    // Run the jobs without quad mode first, so that their bus log compares alone
    section("Throughput with an always-ready slave");
    test_job("ready_256x400", 256, 400, 32'h0001_0000, 32'h0003_1000, 32'h0003_0000, 1'b1);
    test_job("ready_64x64_page", 64, 64, 32'h0000_0FC8, 32'h0000_1FC8, 32'h0000_2FF8, 1'b1);
    test_job("ready_256x400_page", 256, 400, 32'h0004_0F08, 32'h0006_2F08, 32'h0006_0FF0, 1'b1);
    pipeline_latency = 80;
    test_job("ready_256x400_filter_latency_80", 256, 400, 32'h0008_0F08, 32'h000A_2F08,
             32'h000A_0FF0, 1'b1);
    pipeline_latency = 12;

    section("Random backpressure and long stalls");
    set_slave(60, 70, 3, 1, 30);
    grant_percent = 60;
    test_job("random_64x64", 64, 64, 32'h1000_0FE0, 32'h1000_2000, 32'h1000_3FF0, 1'b0);
    test_job("random_80x80_odd_map", 80, 80, 32'h1100_0F10, 32'h1100_2F10, 32'h1100_4FE8, 1'b0);
    test_job("random_256x64", 256, 64, 32'h1200_0E08, 32'h1200_4E08, 32'h1200_8F00, 1'b0);
    test_job("random_112x80_odd_map", 112, 80, 32'h1300_0008, 32'h1300_3008, 32'h1300_6FF8, 1'b0);
    pacing_random_percent = 70;
    pipeline_latency = 40;
    test_job("random_pacing_256x400", 256, 400, 32'h1400_0FF8, 32'h1402_0FF8, 32'h1404_0000, 1'b0);
    pacing_random_percent = 0;
    pipeline_latency = 12;

    section("Write errors");
    set_slave(80, 80, 0, 5, 40);
    test_error("slverr_image", 128, 128, '{ERROR_IMAGE_BASE + 6000}, 2'b10, 1'b1, 1);
    test_error("decerr_image_no_abort", 256, 64, '{ERROR_IMAGE_BASE + 3000}, 2'b11, 1'b0, 1);
    // Fail a whole strip so that several failing bursts are in flight
    failing.delete();
    for (int offset = 8192; offset < 8192 + 512; offset += 32) begin
      failing.push_back(ERROR_IMAGE_BASE + offset);
    end
    test_error("failing_bursts_in_flight", 256, 128, failing, 2'b10, 1'b1, 2);
    test_error("decerr_map", 80, 80, '{ERROR_MAP_BASE + 40}, 2'b11, 1'b1, 1);
    test_error("slverr_first_burst", 64, 64, '{ERROR_IMAGE_BASE}, 2'b10, 1'b1, 1);
    set_slave(60, 70, 0, 1, 30);
    test_job("job_after_errors", 80, 64, 32'h0500_0000, 32'h0500_2000, 32'h0500_4000, 1'b0);

    section("Abort");
    set_slave(70, 70, 2, 1, 30);
    test_abort("abort_image", 256, 128, 3000);
    test_abort("abort_early", 64, 64, 5);
    test_abort("abort_map", 64, 64, 32 * (2 * 64 + 28) + 30);
    set_slave(100, 100, 0, 2, 2);
    test_job("job_after_abort", 64, 80, 32'h0600_0FF0, 32'h0600_5000, 32'h0600_4000, 1'b0);

    section("Quad mode with an always-ready slave");
    grant_percent = 100;
    set_quad(1'b1, 100, 1);
    test_job("quad_ready_256x400", 256, 400, 32'h2001_0000, 32'h2003_0000, 32'h2005_0000, 1'b1);
    test_job("quad_ready_64x64_page", 64, 64, 32'h2000_0FC8, 32'h2000_1FE0, 32'h2000_2FF8, 1'b1);
    test_job("quad_ready_80x80_odd_map", 80, 80, 32'h2010_0F10, 32'h2010_2F88, 32'h2010_4FE8, 1'b1);
    test_job("quad_ready_256x400_page", 256, 400, 32'h2004_0F08, 32'h2006_0FF8, 32'h2008_0FF0,
             1'b1);
    set_quad(1'b1, 0, 1);
    test_job("quad_ready_256x400_background", 256, 400, 32'h2008_0F08, 32'h200A_0F80, 32'h200C_0FF0,
             1'b1);
    set_quad(1'b1, 60, 1);
    test_job("quad_ready_256x400_mixed", 256, 400, 32'h200C_0000, 32'h200E_0808, 32'h2010_0FF0,
             1'b1);
    set_quad(1'b1, 80, 4);
    test_job("quad_ready_256x400_blend", 256, 400, 32'h2010_8000, 32'h2013_0F08, 32'h2015_0000,
             1'b1);
    pipeline_latency = 80;
    set_quad(1'b1, 100, 1);
    test_job("quad_ready_256x400_filter_latency_80", 256, 400, 32'h2018_0F08, 32'h201A_0F08,
             32'h201C_0FF0, 1'b1);
    pipeline_latency = 12;

    section("Quad mode with random backpressure, lane gaps and long stalls");
    set_slave(60, 70, 3, 1, 30);
    grant_percent = 60;
    gap_percent   = 30;
    set_quad(1'b1, 70, 1);
    test_job("quad_random_64x64", 64, 64, 32'h3000_0FE0, 32'h3000_2FF0, 32'h3000_3FF0, 1'b0);
    test_job("quad_random_80x80_odd_map", 80, 80, 32'h3100_0F10, 32'h3100_2F58, 32'h3100_4FE8,
             1'b0);
    set_quad(1'b1, 70, 3);
    test_job("quad_random_256x400", 256, 400, 32'h3200_0FF8, 32'h3202_0F00, 32'h3204_0000, 1'b0);
    set_slave(100, 25, 0, 1, 10);
    test_job("quad_w_backpressure_112x80", 112, 80, 32'h3300_0008, 32'h3300_3F08, 32'h3300_6FF8,
             1'b0);
    set_slave(20, 100, 0, 1, 10);
    test_job("quad_aw_backpressure_112x80", 112, 80, 32'h3400_0008, 32'h3400_3F08, 32'h3400_6FF8,
             1'b0);
    set_slave(90, 90, 0, 60, 120);
    test_job("quad_slow_responses_80x80", 80, 80, 32'h3500_0F10, 32'h3500_2F58, 32'h3500_4FE8,
             1'b0);
    pacing_random_percent = 70;
    pipeline_latency = 40;
    set_slave(60, 70, 3, 1, 30);
    test_job("quad_random_pacing_256x64", 256, 64, 32'h3600_0FF8, 32'h3601_0FF8, 32'h3604_0000,
             1'b0);
    pacing_random_percent = 0;
    pipeline_latency = 12;
    gap_percent = 0;

    section("Quad mode write errors");
    set_quad(1'b1, 70, 1);
    set_slave(80, 80, 0, 5, 40);
    test_error("quad_slverr_odd_image", 128, 128, '{ERROR_ODD_BASE + 6000}, 2'b10, 1'b1, 1);
    test_error("quad_decerr_odd_image_no_abort", 256, 64, '{ERROR_ODD_BASE + 3000}, 2'b11, 1'b0, 1);
    test_error("quad_slverr_image", 128, 128, '{ERROR_IMAGE_BASE + 6000}, 2'b10, 1'b1, 1);
    // Fail a strip of both images so that failing bursts of each are in flight
    failing.delete();
    for (int offset = 8192; offset < 8192 + 512; offset += 32) begin
      failing.push_back(ERROR_IMAGE_BASE + offset);
      failing.push_back(ERROR_ODD_BASE + offset);
    end
    test_error("quad_failing_bursts_both_images", 256, 128, failing, 2'b10, 1'b1, 4);
    test_error("quad_decerr_map", 80, 80, '{ERROR_MAP_BASE + 40}, 2'b11, 1'b1, 1);
    test_error("quad_slverr_first_odd_burst", 64, 64, '{ERROR_ODD_BASE}, 2'b10, 1'b1, 1);

    section("Quad mode abort");
    set_slave(70, 70, 2, 1, 30);
    gap_percent = 20;
    test_abort("quad_abort_image", 256, 128, 3000);
    test_abort("quad_abort_early", 64, 64, 5);
    test_abort("quad_abort_map", 64, 64, ABORT_IN_MAP);
    gap_percent = 0;
    set_slave(100, 100, 0, 2, 2);
    test_job("quad_job_after_abort", 64, 80, 32'h0700_0FF0, 32'h0700_5008, 32'h0700_4000, 1'b0);
    test_first_turn("quad_first_turn_64x64");

    section("Quad mode clear after quad jobs");
    set_quad(1'b0, 0, 1);
    set_slave(60, 70, 0, 1, 30);
    test_job("plain_after_quad_80x80", 80, 80, 32'h0800_0F10, 32'h0800_2F58, 32'h0800_4FE8, 1'b0);

    // Thinning jobs come last, so that the bus log of the jobs above compares with a write
    // master that has no bit images
    section("Thinning with an always-ready slave");
    thin = 1'b1;
    grant_percent = 100;
    set_slave(100, 100, 0, 2, 2);
    test_thin_job("thin_ready_64x64_page", 64, 64, 32'h4000_0000, 32'h4000_2000, 32'h4000_3000,
                  32'h4000_4FF8, 32'h4000_5F88, 1'b1);
    test_thin_job("thin_ready_80x80_page", 80, 80, 32'h4100_0F10, 32'h4100_5000, 32'h4100_3FE8,
                  32'h4100_6F80, 32'h4100_8FF8, 1'b1);
    test_thin_job("thin_ready_144x96", 144, 96, 32'h4200_0000, 32'h4201_0000, 32'h4202_0000,
                  32'h4203_0FC8, 32'h4204_0E08, 1'b1);
    test_thin_job("thin_ready_256x400_page", 256, 400, 32'h4300_0F08, 32'h4304_0000, 32'h4302_0FF0,
                  32'h4306_0FF8, 32'h4308_0F80, 1'b1);
    test_thin_job("thin_ready_64x400", 64, 400, 32'h4400_0000, 32'h4401_0000, 32'h4402_0000,
                  32'h4403_0008, 32'h4404_0FF0, 1'b1);
    thin_pass_gap = 300;
    test_thin_job("thin_ready_144x400_pass_gap", 144, 400, 32'h4500_0000, 32'h4502_0000,
                  32'h4504_0000, 32'h4506_0F40, 32'h4508_0FF8, 1'b1);
    thin_pass_gap = 0;
    set_quad(1'b1, 100, 1);
    test_thin_job("thin_quad_ready_256x400_page", 256, 400, 32'h4600_0F08, 32'h4602_0FF8,
                  32'h4604_0FF0, 32'h4606_0FF8, 32'h4608_0FF8, 1'b1);
    test_thin_job("thin_quad_ready_80x80", 80, 80, 32'h4700_0F10, 32'h4700_2F88, 32'h4700_4FE8,
                  32'h4700_6FF8, 32'h4700_7F00, 1'b1);
    set_quad(1'b1, 0, 1);
    test_thin_job("thin_quad_ready_256x400_background", 256, 400, 32'h4800_0000, 32'h4802_0000,
                  32'h4804_0000, 32'h4806_0FF8, 32'h4808_0FF8, 1'b1);
    set_quad(1'b0, 0, 1);

    section("Thinning with random backpressure, stream gaps and long stalls");
    set_slave(60, 70, 3, 1, 30);
    grant_percent = 60;
    thin_gap_percent = 25;
    thin_pass_gap = 40;
    test_thin_job("thin_random_64x64", 64, 64, 32'h5000_0FE0, 32'h5000_2000, 32'h5000_3FF0,
                  32'h5000_4FF8, 32'h5000_5FC0, 1'b0);
    test_thin_job("thin_random_80x80", 80, 80, 32'h5100_0F10, 32'h5100_2F10, 32'h5100_4FE8,
                  32'h5100_6FF8, 32'h5100_7FF0, 1'b0);
    test_thin_job("thin_random_144x160", 144, 160, 32'h5200_0E08, 32'h5201_0E08, 32'h5202_0F00,
                  32'h5203_0F88, 32'h5204_0FF8, 1'b0);
    test_thin_job("thin_random_256x400", 256, 400, 32'h5300_0FF8, 32'h5302_0FF8, 32'h5304_0000,
                  32'h5306_0FF8, 32'h5308_0F08, 1'b0);
    set_quad(1'b1, 70, 3);
    gap_percent = 30;
    test_thin_job("thin_quad_random_144x96", 144, 96, 32'h5400_0FF8, 32'h5401_0F00, 32'h5402_0FF0,
                  32'h5403_0FF8, 32'h5404_0FC8, 1'b0);
    gap_percent = 0;
    set_quad(1'b0, 0, 1);
    set_slave(100, 25, 0, 1, 10);
    test_thin_job("thin_w_backpressure_80x80", 80, 80, 32'h5500_0000, 32'h5500_4000, 32'h5500_8000,
                  32'h5500_9FF8, 32'h5500_AF80, 1'b0);
    set_slave(20, 100, 0, 1, 10);
    test_thin_job("thin_aw_backpressure_256x64", 256, 64, 32'h5600_0000, 32'h5600_8000,
                  32'h5601_0000, 32'h5601_4FF8, 32'h5601_8F88, 1'b0);
    set_slave(90, 90, 0, 60, 120);
    test_thin_job("thin_slow_responses_144x80", 144, 80, 32'h5700_0000, 32'h5700_8000,
                  32'h5701_0000, 32'h5701_4FF8, 32'h5701_8FF0, 1'b0);
    thin_gap_percent = 0;
    thin_pass_gap = 0;

    section("Thinning write errors");
    set_slave(80, 80, 0, 5, 40);
    grant_percent = 100;
    bin_base = ERROR_BIN_BASE;
    skel_base = ERROR_SKEL_BASE;
    test_error("thin_slverr_binary", 144, 96, '{ERROR_BIN_BASE + 800}, 2'b10, 1'b1, 1);
    test_error("thin_decerr_binary_no_abort", 256, 64, '{ERROR_BIN_BASE + 1000}, 2'b11, 1'b0, 1);
    test_error("thin_slverr_first_binary_burst", 64, 64, '{ERROR_BIN_BASE}, 2'b10, 1'b1, 1);
    test_error("thin_decerr_skeleton", 80, 80, '{ERROR_SKEL_BASE + 320}, 2'b11, 1'b1, 1);
    test_error("thin_slverr_skeleton_no_abort", 256, 128, '{ERROR_SKEL_BASE + 3000}, 2'b10, 1'b0,
               1);
    // Fail every burst of the skeleton so that several failing bursts are in flight
    failing.delete();
    for (int offset = 0; offset < 64 * 8; offset += 8) begin
      failing.push_back(ERROR_SKEL_BASE + offset);
    end
    test_error("thin_failing_skeleton_bursts", 64, 64, failing, 2'b11, 1'b1, 2);
    set_slave(60, 70, 0, 1, 30);
    test_thin_job("thin_job_after_errors", 80, 64, 32'h0500_0000, 32'h0500_2000, 32'h0500_4000,
                  32'h0500_5FF8, 32'h0500_6F00, 1'b0);

    section("Thinning abort");
    set_slave(70, 70, 2, 1, 30);
    thin_gap_percent = 20;
    test_abort("thin_abort_filter", 256, 128, 3000);
    test_thin_abort("thin_abort_binary", 144, 96, 0, 150);
    test_thin_abort("thin_abort_binary_first_word", 64, 64, 0, 1);
    test_thin_abort("thin_abort_skeleton", 256, 64, 1, 100);
    test_thin_abort("thin_abort_skeleton_last_word", 80, 80, 1, 159);
    thin_gap_percent = 0;
    set_slave(100, 100, 0, 2, 2);
    test_thin_job("thin_job_after_abort", 64, 80, 32'h0600_0FF0, 32'h0600_5000, 32'h0600_4000,
                  32'h0600_6FF8, 32'h0600_7F80, 1'b1);

    section("Thinning clear after thinning jobs");
    thin = 1'b0;
    set_slave(60, 70, 0, 1, 30);
    test_job("plain_after_thin_80x80", 80, 80, 32'h0800_0F10, 32'h0800_2F58, 32'h0800_4FE8, 1'b0);
    set_quad(1'b1, 70, 1);
    test_job("quad_after_thin_80x80", 80, 80, 32'h0900_0F10, 32'h0900_2F58, 32'h0900_4FE8, 1'b0);
    set_quad(1'b0, 0, 1);

    if (bus_log != 0) $fclose(bus_log);
    tally.finish();
  end

endmodule
