// Read master unit test

module tb_fill_axi;
  import ngb_pkg::*;
  import ngb_unit_pkg::*;
  import ngb_unit_axi_pkg::*;

  localparam int SEED = 7;
  localparam int KERNEL_BEATS = KERNEL_SET_WORDS * 2;
  localparam int MAX_BURSTS = 64;
  localparam int WATCHDOG_CYCLES = 200000;

  logic                                  clk;
  logic                                  rst_n;
  logic                                  start;
  logic                                  kload_start;
  logic                                  kload_odd;
  logic                                  abort;
  job_config_t                           job_config;
  logic           [  AXI_ADDR_WIDTH-1:0] kernel_base;
  logic                                  busy;
  logic                                  error_valid;
  error_report_t                         error_report;
  logic                                  fbuf_write_valid;
  logic           [       ROW_WIDTH-1:0] fbuf_write_row;
  logic           [  COL_WORD_WIDTH-1:0] fbuf_write_col_word;
  logic           [ FBUF_DATA_WIDTH-1:0] fbuf_write_data;
  logic                                  kernel_write_valid;
  logic           [KSRAM_ADDR_WIDTH-1:0] kernel_write_address;
  logic           [KSRAM_DATA_WIDTH-1:0] kernel_write_data;
  logic           [    AXI_ID_WIDTH-1:0] arid;
  logic           [  AXI_ADDR_WIDTH-1:0] araddr;
  logic           [   AXI_LEN_WIDTH-1:0] arlen;
  logic           [                 2:0] arsize;
  logic           [                 1:0] arburst;
  logic           [                 3:0] arcache;
  logic           [                 2:0] arprot;
  logic                                  arvalid;
  logic                                  arready;
  logic           [  AXI_DATA_WIDTH-1:0] rdata;
  logic           [                 1:0] rresp;
  logic                                  rlast;
  logic                                  rvalid;
  logic                                  rready;

  // Shared random source, repeatable for one seed
  ngb_unit_random                        random_source;

  ngb_unit_clock u_clock (
      .o_clk  (clk),
      .o_rst_n(rst_n)
  );

  ngb_fill_axi u_dut (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_start               (start),
      .i_kload_start         (kload_start),
      .i_kload_odd           (kload_odd),
      .i_abort               (abort),
      .i_config              (job_config),
      .i_kernel_base         (kernel_base),
      .o_busy                (busy),
      .o_error_valid         (error_valid),
      .o_error               (error_report),
      .o_fbuf_write_valid    (fbuf_write_valid),
      .o_fbuf_write_row      (fbuf_write_row),
      .o_fbuf_write_col_word (fbuf_write_col_word),
      .o_fbuf_write_data     (fbuf_write_data),
      .o_kernel_write_valid  (kernel_write_valid),
      .o_kernel_write_address(kernel_write_address),
      .o_kernel_write_data   (kernel_write_data),
      .o_arid                (arid),
      .o_araddr              (araddr),
      .o_arlen               (arlen),
      .o_arsize              (arsize),
      .o_arburst             (arburst),
      .o_arcache             (arcache),
      .o_arprot              (arprot),
      .o_arvalid             (arvalid),
      .i_arready             (arready),
      .i_rid                 ('0),
      .i_rdata               (rdata),
      .i_rresp               (rresp),
      .i_rlast               (rlast),
      .i_rvalid              (rvalid),
      .o_rready              (rready)
  );

  // Memory contents as a function of the address
  function automatic logic [7:0] memory_byte(input logic [AXI_ADDR_WIDTH-1:0] address);
    logic [31:0] mixed;
    mixed = address * 32'h9E37_79B1;
    return mixed[23:16] ^ address[7:0];
  endfunction

  function automatic logic [63:0] memory_beat(input logic [AXI_ADDR_WIDTH-1:0] address);
    logic [63:0] value;
    for (int lane = 0; lane < 8; lane++) begin
      value[8*lane+:8] = memory_byte(address + 32'(lane));
    end
    return value;
  endfunction

  // Slave settings for the running test
  int unsigned arready_percent;
  int unsigned rvalid_percent;
  int unsigned min_latency;
  int unsigned max_latency;
  logic [AXI_ADDR_WIDTH-1:0] error_address[$];
  logic [1:0] error_response[$];

  // Protocol faults of the slave, one per job
  typedef enum {
    FAULT_NONE,
    FAULT_EARLY_LAST,
    FAULT_MISSING_LAST,
    FAULT_STRAY
  } fault_e;

  fault_e fault_kind;
  logic [AXI_ADDR_WIDTH-1:0] fault_address;
  logic [1:0] fault_response;
  int unsigned stray_after_bursts;
  logic fault_applied;
  logic [AXI_ADDR_WIDTH-1:0] fault_burst_address;
  int unsigned fault_beat;
  logic stray_pending;
  logic stray_presented;
  int unsigned beats_before_stray;

  // Accepted bursts waiting for data
  typedef struct {
    logic [AXI_ADDR_WIDTH-1:0] address;
    int unsigned beats;
    int unsigned send_beats;
    int last_beat;
    longint unsigned ready_cycle;
    int error_beat;
    logic [1:0] response;
  } burst_t;

  burst_t bursts[$];
  longint unsigned cycle;
  int unsigned beat_index;
  int unsigned outstanding;
  int unsigned max_outstanding_seen;
  logic [AXI_ADDR_WIDTH-1:0] expected_address;
  ngb_unit_errors protocol_errors = new("protocol error");
  int unsigned ar_count;
  int unsigned ar_after_stop;
  int unsigned beats_received;
  logic stop_seen;
  ngb_unit_axi_hold ar_hold = new("AR");

  // Read slave with random backpressure, latency, error and protocol fault injection
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      arready <= 1'b0;
      rvalid  <= 1'b0;
      rlast   <= 1'b0;
      bursts.delete();
      beat_index = 0;
      outstanding = 0;
      stray_presented = 1'b0;
      ar_hold.clear();
    end else begin
      // Check address stability
      ar_hold.check(protocol_errors, cycle, arvalid, arready, araddr, arlen);
      // Take the data beat
      if (rvalid && rready && stray_presented) begin
        stray_presented = 1'b0;
        stray_pending   = 1'b0;
      end else if (rvalid && rready) begin
        beats_received++;
        beat_index++;
        if (beat_index == bursts[0].send_beats) begin
          void'(bursts.pop_front());
          beat_index = 0;
          outstanding--;
        end
      end
      // Accept an address
      if (arvalid && arready) begin
        burst_t burst;
        int offset;
        ar_count++;
        if (stop_seen) begin
          ar_after_stop++;
        end
        check_axi_address(protocol_errors, cycle, "AR", araddr, arlen, arsize, arburst, arcache,
                          arprot, arid);
        if (araddr != expected_address) begin
          protocol_errors.add_at(cycle, $sformatf("ARADDR %h expected %h", araddr, expected_address
                                 ));
        end
        expected_address = araddr + (32'(arlen) + 1) * 8;
        burst.address = araddr;
        burst.beats = 32'(arlen) + 1;
        burst.send_beats = burst.beats;
        burst.last_beat = int'(burst.beats) - 1;
        burst.ready_cycle = cycle + 64'(random_source.range(max_latency, min_latency));
        burst.error_beat = -1;
        burst.response = 2'b00;
        for (int entry = 0; entry < error_address.size(); entry++) begin
          offset = int'(error_address[entry] - araddr);
          if (offset >= 0 && offset < int'(burst.beats) * 8) begin
            burst.error_beat = int'((error_address[entry] - araddr) / 8);
            burst.response   = error_response[entry];
          end
        end
        // Break RLAST of the burst that holds the fault address
        offset = int'(fault_address - araddr);
        if (fault_kind inside {FAULT_EARLY_LAST, FAULT_MISSING_LAST} && !fault_applied &&
            offset >= 0 && offset < int'(burst.beats) * 8) begin
          fault_applied = 1'b1;
          fault_burst_address = araddr;
          if (fault_kind == FAULT_EARLY_LAST) begin
            fault_beat = 32'(offset / 8);
            burst.send_beats = fault_beat + 1;
            burst.last_beat = int'(fault_beat);
            burst.error_beat = int'(fault_beat);
            burst.response = fault_response;
          end else begin
            fault_beat = burst.beats - 1;
            burst.last_beat = -1;
          end
        end
        bursts.push_back(burst);
        outstanding++;
        if (outstanding > max_outstanding_seen) begin
          max_outstanding_seen = outstanding;
        end
        if (outstanding > 4) protocol_errors.add_at(cycle, "more than 4 bursts outstanding");
      end
      // Hold addresses back until the stray beat has been taken
      if (fault_kind == FAULT_STRAY && ar_count >= stray_after_bursts && !fault_applied) begin
        stray_pending = 1'b1;
      end
      arready <= !stray_pending && (random_source.range(99, 0) < arready_percent);
      // Present the next beat, holding it until taken
      if (!(rvalid && !rready)) begin
        if (stray_pending && bursts.size() == 0) begin
          fault_applied = 1'b1;
          stray_presented = 1'b1;
          beats_before_stray = beats_received;
          rvalid <= 1'b1;
          rdata  <= 64'hDEAD_BEEF_0BAD_F00D;
          rlast  <= 1'b1;
          rresp  <= fault_response;
        end else if (bursts.size() != 0 && cycle >= bursts[0].ready_cycle && random_source.range(
                99, 0
            ) < rvalid_percent) begin
          logic [AXI_ADDR_WIDTH-1:0] beat_address;
          beat_address = bursts[0].address + 32'(beat_index) * 8;
          rvalid <= 1'b1;
          rdata  <= memory_beat(beat_address);
          rlast  <= (int'(beat_index) == bursts[0].last_beat);
          rresp  <= (int'(beat_index) == bursts[0].error_beat) ? bursts[0].response : 2'b00;
        end else begin
          rvalid <= 1'b0;
          rdata  <= 'x;
          rlast  <= 1'bx;
        end
      end
    end
  end

  // Frame-buffer and kernel scoreboards
  logic [63:0] fbuf_words[MAX_FRAME_HEIGHT][32];
  logic fbuf_written[MAX_FRAME_HEIGHT][32];
  logic kernel_written[KSRAM_DEPTH];
  int kernel_first_word;
  ngb_unit_errors write_errors = new("write error");
  int unsigned fbuf_writes;
  int unsigned kernel_writes;
  int unsigned error_reports;
  error_report_t reports[$];
  logic [AXI_ADDR_WIDTH-1:0] frame_base;

  always @(posedge clk) begin
    if (rst_n) begin
      if (fbuf_write_valid) begin
        fbuf_writes++;
        if (32'(fbuf_write_row) >= 32'(job_config.height) ||
            32'(fbuf_write_col_word) * 8 >= 32'(job_config.width)) begin
          write_errors.add_at(
              cycle, $sformatf(
              "frame write outside at row %0d word %0d", fbuf_write_row, fbuf_write_col_word));
        end else begin
          logic [63:0] expected;
          expected = memory_beat(frame_base + 32'(fbuf_write_row) * 32'(job_config.width) +
                                 32'(fbuf_write_col_word) * 8);
          if (fbuf_written[fbuf_write_row][fbuf_write_col_word]) begin
            write_errors.add_at(
                cycle, $sformatf(
                "frame word row %0d word %0d written twice", fbuf_write_row, fbuf_write_col_word));
          end
          if (fbuf_write_data != expected) begin
            write_errors.add_at(cycle, $sformatf(
                                "frame word row %0d word %0d data %h expected %h",
                                fbuf_write_row,
                                fbuf_write_col_word,
                                fbuf_write_data,
                                expected
                                ));
          end
          fbuf_written[fbuf_write_row][fbuf_write_col_word] = 1'b1;
        end
      end
      if (kernel_write_valid) begin
        logic [127:0] expected;
        kernel_writes++;
        expected = {
          memory_beat(kernel_base + 32'(int'(kernel_write_address) - kernel_first_word) * 16 + 8),
          memory_beat(kernel_base + 32'(int'(kernel_write_address) - kernel_first_word) * 16)
        };
        if (int'(kernel_write_address) < kernel_first_word
            || int'(kernel_write_address) >= kernel_first_word + KERNEL_SET_WORDS) begin
          write_errors.add_at(cycle, $sformatf(
                              "kernel word %0d outside the set from word %0d",
                              kernel_write_address,
                              kernel_first_word
                              ));
        end else begin
          if (kernel_written[kernel_write_address]) begin
            write_errors.add_at(cycle, "kernel word written twice");
          end
          if (kernel_write_data != expected) begin
            write_errors.add_at(cycle, $sformatf(
                                "kernel word %0d data %h expected %h",
                                kernel_write_address,
                                kernel_write_data,
                                expected
                                ));
          end
          kernel_written[kernel_write_address] = 1'b1;
        end
      end
      if (error_valid) begin
        error_reports++;
        reports.push_back(error_report);
        stop_seen <= 1'b1;
      end
    end
  end

  ngb_unit_tally tally = new("fill_axi");

  task automatic clear_scoreboards();
    for (int row = 0; row < MAX_FRAME_HEIGHT; row++) begin
      for (int word = 0; word < 32; word++) begin
        fbuf_written[row][word] = 1'b0;
      end
    end
    for (int word = 0; word < KSRAM_DEPTH; word++) begin
      kernel_written[word] = 1'b0;
    end
    write_errors.clear();
    protocol_errors.clear();
    fbuf_writes   = 0;
    kernel_writes = 0;
    error_reports = 0;
    reports.delete();
    ar_count = 0;
    ar_after_stop = 0;
    beats_received = 0;
    max_outstanding_seen = 0;
    stop_seen = 1'b0;
    error_address.delete();
    error_response.delete();
    fault_kind = FAULT_NONE;
    fault_address = '0;
    fault_response = 2'b00;
    stray_after_bursts = 0;
    fault_applied = 1'b0;
    fault_burst_address = '0;
    fault_beat = 0;
    stray_pending = 1'b0;
    beats_before_stray = 0;
  endtask

  task automatic set_slave(input int unsigned ready, input int unsigned valid,
                           input int unsigned latency_low, input int unsigned latency_high);
    arready_percent = ready;
    rvalid_percent = valid;
    min_latency = latency_low;
    max_latency = latency_high;
  endtask

  // Start a frame or kernel load and wait for busy to fall
  // The odd flag is held through a load, as the sequencer holds it.
  task automatic run_job(input logic kernel, input int width, input int height,
                         input logic [AXI_ADDR_WIDTH-1:0] base, input int abort_cycle,
                         output longint unsigned cycles, output logic timed_out,
                         input logic odd = 1'b0);
    longint unsigned start_cycle;
    job_config = '0;
    job_config.width = SIZE_WIDTH'(width);
    job_config.height = SIZE_WIDTH'(height);
    job_config.frame_base = base;
    frame_base = base;
    kernel_base = base;
    expected_address = base;
    kernel_first_word = (kernel && odd) ? ODD_FIRST_WORD : 0;
    @(negedge clk);
    start = !kernel;
    kload_start = kernel;
    kload_odd = odd;
    start_cycle = cycle;
    @(negedge clk);
    start = 1'b0;
    kload_start = 1'b0;
    timed_out = 1'b0;
    for (int step = 0;; step++) begin
      if (step == abort_cycle) begin
        abort = 1'b1;
        stop_seen = 1'b1;
      end
      @(negedge clk);
      abort = 1'b0;
      if (!busy) begin
        break;
      end
      if (step > WATCHDOG_CYCLES) begin
        timed_out = 1'b1;
        break;
      end
    end
    cycles = cycle - start_cycle;
    kload_odd = 1'b0;
    repeat (3) @(negedge clk);
  endtask

  // Count unwritten words of the frame or kernel area
  function automatic int missing_words(input logic kernel, input int width, input int height);
    int missing = 0;
    if (kernel) begin
      for (int word = kernel_first_word; word < kernel_first_word + KERNEL_SET_WORDS; word++) begin
        missing += int'(!kernel_written[word]);
      end
    end else begin
      for (int row = 0; row < height; row++) begin
        for (int word = 0; word < width / 8; word++) begin
          missing += int'(!fbuf_written[row][word]);
        end
      end
    end
    return missing;
  endfunction

  task automatic judge(input string name, input logic ok, input string detail);
    tally.judge(name, ok && write_errors.count == 0 && protocol_errors.count == 0, detail,
                $sformatf(
                "%s (write errors %0d, protocol errors %0d)",
                detail,
                write_errors.count,
                protocol_errors.count
                ));
  endtask

  // Read a whole frame and check every word
  task automatic test_frame(input string name, input int width, input int height,
                            input logic [AXI_ADDR_WIDTH-1:0] base);
    longint unsigned cycles;
    logic timed_out;
    int missing;
    clear_scoreboards();
    run_job(1'b0, width, height, base, -1, cycles, timed_out);
    missing = missing_words(1'b0, width, height);
    judge(name,
          !timed_out && missing == 0 && error_reports == 0 && outstanding == 0 &&
          fbuf_writes == width * height / 8,
          $sformatf(
          "%0dx%0d at %h, %0d cycles, %0d bursts, %0d missing, max outstanding %0d",
          width,
          height,
          base,
          cycles,
          ar_count,
          missing,
          max_outstanding_seen
          ));
  endtask

  // Load one kernel set and check every word, and that the other set is untouched
  task automatic test_kernel(input string name, input logic [AXI_ADDR_WIDTH-1:0] base,
                             input logic odd = 1'b0);
    longint unsigned cycles;
    logic timed_out;
    int missing;
    clear_scoreboards();
    run_job(1'b1, 64, 64, base, -1, cycles, timed_out, odd);
    missing = missing_words(1'b1, 0, 0);
    judge(name,
          !timed_out && missing == 0 && error_reports == 0 && fbuf_writes == 0 &&
          kernel_writes == KERNEL_SET_WORDS,
          $sformatf(
          "%s set, base %h, words %0d to %0d, %0d cycles, %0d bursts, %0d missing",
          odd ? string'("odd") : string'("even"),
          base,
          kernel_first_word,
          kernel_first_word + KERNEL_SET_WORDS - 1,
          cycles,
          ar_count,
          missing
          ));
  endtask

  // Fail one or more bursts while others are in flight
  task automatic test_error(input string name, input logic kernel, input int width,
                            input int height, input logic [AXI_ADDR_WIDTH-1:0] base,
                            input int unsigned error_offsets[$], input logic [1:0] response,
                            input logic odd = 1'b0);
    longint unsigned cycles;
    logic timed_out;
    logic ok;
    logic [AXI_ADDR_WIDTH-1:0] expected_burst;
    clear_scoreboards();
    foreach (error_offsets[entry]) begin
      error_address.push_back(base + error_offsets[entry]);
      error_response.push_back(response);
    end
    run_job(kernel, width, height, base, -1, cycles, timed_out, odd);
    ok = !timed_out && outstanding == 0 && reports.size() >= 1 && ar_after_stop <= 1;
    // The first report names the burst of the first failing beat
    if (reports.size() >= 1) begin
      expected_burst = base + (error_offsets[0] / 8) * 8;
      ok &= reports[0].cause == (kernel ? CAUSE_KERNEL_READ : CAUSE_READ);
      ok &= reports[0].address <= expected_burst && expected_burst < reports[0].address + 128;
      ok &= reports.size() <= error_offsets.size();
    end
    // Nothing past the failing beat is written
    if (kernel) begin
      ok &= kernel_writes <= error_offsets[0] / 16;
    end else begin
      ok &= fbuf_writes <= error_offsets[0] / 8;
    end
    judge(name, ok, $sformatf(
          {
            "%0d reports, first cause %0d address %h, %0d bursts, ",
            "%0d issued after stop, %0d writes, %0d beats"
          },
          reports.size(),
          (reports.size() != 0) ? reports[0].cause : CAUSE_NONE,
          (reports.size() != 0) ? reports[0].address : '0,
          ar_count,
          ar_after_stop,
          kernel ? kernel_writes : fbuf_writes,
          beats_received
          ));
  endtask

  // Count words written at the first beats of the frame or kernel area, and beyond them
  function automatic int written_words(input logic kernel, input int width, input int height,
                                       input int beats, input logic beyond);
    int count = 0;
    if (kernel) begin
      for (int word = 0; word < KSRAM_DEPTH; word++) begin
        if ((word >= kernel_first_word && word < kernel_first_word + beats / 2) != beyond) begin
          count += int'(kernel_written[word]);
        end
      end
    end else begin
      for (int row = 0; row < height; row++) begin
        for (int word = 0; word < width / 8; word++) begin
          if ((row * width / 8 + word < beats) != beyond) begin
            count += int'(fbuf_written[row][word]);
          end
        end
      end
    end
    return count;
  endfunction

  // Break RLAST or send a beat with no burst outstanding, then check the log, writes and drain
  task automatic test_protocol(input string name, input logic kernel, input int width,
                               input int height, input logic [AXI_ADDR_WIDTH-1:0] base,
                               input fault_e kind, input int unsigned fault_position,
                               input logic [1:0] response, input logic odd = 1'b0);
    longint unsigned cycles;
    logic timed_out;
    logic ok;
    int written_beats;
    int expected_words;
    int written_inside;
    int written_beyond;
    logic [AXI_ADDR_WIDTH-1:0] expected_report;
    clear_scoreboards();
    fault_kind = kind;
    fault_response = response;
    if (kind == FAULT_STRAY) begin
      stray_after_bursts = fault_position;
    end else begin
      fault_address = base + fault_position;
    end
    run_job(kernel, width, height, base, -1, cycles, timed_out, odd);
    // Beats up to the faulty one are written, none after it
    if (kind == FAULT_STRAY) begin
      written_beats   = int'(beats_before_stray);
      expected_report = '0;
    end else begin
      written_beats   = int'((fault_burst_address - base) / 8 + fault_beat) + 1;
      expected_report = fault_burst_address;
      if (response[1]) begin
        written_beats--;
      end
    end
    expected_words = kernel ? written_beats / 2 : written_beats;
    written_inside = written_words(kernel, width, height, written_beats, 1'b0);
    written_beyond = written_words(kernel, width, height, written_beats, 1'b1);
    ok = !timed_out && fault_applied && outstanding == 0 && !stray_pending && ar_after_stop <= 1;
    ok &= reports.size() == 1;
    if (reports.size() >= 1) begin
      ok &= reports[0].cause == CAUSE_PROTOCOL && reports[0].address == expected_report;
    end
    ok &= written_inside == expected_words && written_beyond == 0;
    ok &= (kernel ? kernel_writes : fbuf_writes) == expected_words;
    judge(name, ok, $sformatf(
          {
            "%0d reports, first cause %0d address %h (expected %h), %0d bursts, ",
            "%0d issued after stop, %0d of %0d words written, %0d beyond, %0d cycles"
          },
          reports.size(),
          (reports.size() != 0) ? reports[0].cause : CAUSE_NONE,
          (reports.size() != 0) ? reports[0].address : '0,
          expected_report,
          ar_count,
          ar_after_stop,
          written_inside,
          expected_words,
          written_beyond,
          cycles
          ));
  endtask

  // Abort while bursts are in flight
  task automatic test_abort(input string name, input int abort_cycle);
    longint unsigned cycles;
    logic timed_out;
    clear_scoreboards();
    run_job(1'b0, 256, 400, 32'h0004_0000, abort_cycle, cycles, timed_out);
    judge(name,
          !timed_out && outstanding == 0 && error_reports == 0 && ar_after_stop <= 1 &&
          fbuf_writes < 256 * 400 / 8,
          $sformatf(
          {
            "abort at %0d, busy fell after %0d cycles, %0d bursts, ",
            "%0d issued after abort, %0d writes"
          },
          abort_cycle,
          cycles,
          ar_count,
          ar_after_stop,
          fbuf_writes
          ));
  endtask

  // Measure beats per cycle with an always-ready slave
  // Four bursts of B beats cover a round trip of latency plus B plus 3 cycles
  task automatic test_throughput(input string name, input int width, input int latency);
    longint unsigned cycles;
    logic timed_out;
    int beats;
    int burst_beats;
    int round_trip;
    int bound;
    clear_scoreboards();
    set_slave(100, 100, latency, latency);
    run_job(1'b0, width, 400, 32'h0008_0000, -1, cycles, timed_out);
    beats = width * 400 / 8;
    burst_beats = (width / 8 < 16) ? width / 8 : 16;
    round_trip = latency + burst_beats + 3;
    bound = (round_trip <= 4 * burst_beats) ? beats : beats * round_trip / (4 * burst_beats);
    bound += latency + 8;
    judge(name, !timed_out && error_reports == 0 && int'(cycles) <= bound, $sformatf(
          "%0d beats in %0d cycles (bound %0d) at latency %0d, %0d percent",
          beats,
          cycles,
          bound,
          latency,
          beats * 100 / int'(cycles)
          ));
  endtask

  initial begin
    random_source = new(SEED);
    cycle = 0;
    start = 1'b0;
    kload_start = 1'b0;
    kload_odd = 1'b0;
    kernel_first_word = 0;
    abort = 1'b0;
    job_config = '0;
    kernel_base = '0;
    set_slave(60, 70, 1, 12);
    clear_scoreboards();

    u_clock.reset(5);
    repeat (2) @(negedge clk);

    $display("Frame reads");
    test_frame("frame_64x64_page", 64, 64, 32'h0000_0FC0);
    test_frame("frame_80x80", 80, 80, 32'h1234_5678 & ~32'h7);
    test_frame("frame_256x400", 256, 400, 32'h1000_0F08);
    set_slave(100, 100, 0, 0);
    test_frame("frame_64x64_ready", 64, 64, 32'h0000_0FF8);
    set_slave(20, 30, 5, 40);
    test_frame("frame_96x64_slow", 96, 64, 32'h0001_0AA8);

    $display("Kernel loads");
    set_slave(60, 70, 1, 12);
    test_kernel("kernel_page", 32'h2000_0FF0);
    set_slave(100, 100, 0, 0);
    test_kernel("kernel_ready", 32'h0000_0000);
    set_slave(60, 70, 1, 12);
    test_kernel("kernel_odd_page", 32'h3000_0FF0, 1'b1);
    set_slave(100, 100, 0, 0);
    test_kernel("kernel_odd_ready", 32'h0000_0000, 1'b1);
    test_kernel("kernel_even_after_odd", 32'h0000_2000);

    $display("Read errors");
    set_slave(70, 80, 1, 20);
    test_error("frame_slverr", 1'b0, 128, 128, 32'h0002_0000, '{5000}, 2'b10);
    test_error("frame_decerr_first_beat", 1'b0, 64, 64, 32'h0003_0000, '{0}, 2'b11);
    test_error("frame_two_failing_bursts", 1'b0, 256, 64, 32'h0005_0000, '{4000, 4136}, 2'b10);
    test_error("kernel_decerr", 1'b1, 64, 64, 32'h0006_0100, '{3208}, 2'b11);
    test_error("kernel_odd_slverr", 1'b1, 64, 64, 32'h0006_0200, '{1032}, 2'b10, 1'b1);
    test_error("kernel_odd_slverr_last_beat", 1'b1, 64, 64, 32'h0006_4000, '{6392}, 2'b10, 1'b1);
    set_slave(100, 100, 8, 8);
    test_error("frame_slverr_ready", 1'b0, 256, 400, 32'h0007_0000, '{40000}, 2'b10);
    test_frame("frame_after_error", 64, 64, 32'h0000_0000);

    $display("Protocol errors");
    set_slave(70, 80, 1, 20);
    test_protocol("frame_early_last", 1'b0, 128, 128, 32'h0002_0000, FAULT_EARLY_LAST, 5008, 2'b00);
    test_protocol("frame_early_last_first_beat", 1'b0, 256, 64, 32'h0003_0000, FAULT_EARLY_LAST,
                  4096, 2'b00);
    test_protocol("frame_early_last_slverr", 1'b0, 64, 64, 32'h0004_0000, FAULT_EARLY_LAST, 1064,
                  2'b10);
    test_protocol("frame_missing_last", 1'b0, 256, 64, 32'h0005_0000, FAULT_MISSING_LAST, 6000,
                  2'b00);
    test_protocol("frame_missing_last_one_beat", 1'b0, 64, 64, 32'h0000_0FF8, FAULT_MISSING_LAST, 0,
                  2'b00);
    test_protocol("frame_stray_at_start", 1'b0, 64, 64, 32'h0006_0000, FAULT_STRAY, 0, 2'b00);
    test_protocol("frame_stray_between_bursts", 1'b0, 128, 128, 32'h0007_0000, FAULT_STRAY, 9,
                  2'b00);
    test_protocol("frame_stray_decerr", 1'b0, 80, 80, 32'h0008_0000, FAULT_STRAY, 3, 2'b11);
    test_frame("frame_after_protocol_error", 64, 64, 32'h0000_0000);
    test_protocol("kernel_early_last", 1'b1, 64, 64, 32'h0009_0100, FAULT_EARLY_LAST, 3216, 2'b00);
    test_protocol("kernel_missing_last", 1'b1, 64, 64, 32'h000A_0FF0, FAULT_MISSING_LAST, 2056,
                  2'b00);
    test_protocol("kernel_stray", 1'b1, 64, 64, 32'h000B_0000, FAULT_STRAY, 12, 2'b00);
    test_protocol("kernel_odd_early_last", 1'b1, 64, 64, 32'h0009_0200, FAULT_EARLY_LAST, 4016,
                  2'b00, 1'b1);
    test_protocol("kernel_odd_stray", 1'b1, 64, 64, 32'h000B_1000, FAULT_STRAY, 20, 2'b00, 1'b1);
    test_kernel("kernel_after_protocol_error", 32'h0000_0000);
    test_kernel("kernel_odd_after_protocol_error", 32'h0000_0000, 1'b1);
    set_slave(100, 100, 8, 8);
    test_protocol("frame_early_last_ready", 1'b0, 256, 400, 32'h000C_0000, FAULT_EARLY_LAST, 40008,
                  2'b00);
    test_protocol("frame_missing_last_ready", 1'b0, 256, 400, 32'h000D_0000, FAULT_MISSING_LAST,
                  40008, 2'b00);
    test_frame("frame_ready_after_protocol_error", 256, 400, 32'h000E_0000);

    $display("Abort");
    set_slave(60, 70, 1, 12);
    test_abort("abort_early", 3);
    test_abort("abort_in_flight", 500);
    set_slave(100, 100, 20, 20);
    test_abort("abort_long_latency", 100);
    set_slave(60, 70, 1, 12);
    test_frame("frame_after_abort", 80, 64, 32'h0000_0100);

    $display("Throughput");
    test_throughput("throughput_256", 256, 4);
    test_throughput("throughput_64", 64, 4);
    test_throughput("throughput_64_latency_20", 64, 20);
    test_throughput("throughput_64_latency_40", 64, 40);
    test_throughput("throughput_256_latency_40", 256, 40);

    tally.finish();
  end

endmodule
