// Stream capture unit test

module tb_fill_stream;
  import ngb_pkg::*;
  import ngb_unit_pkg::*;

  localparam int SEED = 11;
  localparam int WATCHDOG_CYCLES = 400000;

  logic                                  clk;
  logic                                  rst_n;
  logic                                  start;
  logic                                  kload_start;
  logic                                  abort;
  job_config_t                           job_config;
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
  logic           [ AXIS_DATA_WIDTH-1:0] tdata;
  logic                                  tuser;
  logic                                  tlast;
  logic                                  tvalid;
  logic                                  tready;

  // Shared random source, repeatable for one seed
  ngb_unit_random                        random_source;

  ngb_unit_clock u_clock (
      .o_clk  (clk),
      .o_rst_n(rst_n)
  );

  ngb_fill_stream u_dut (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      .i_start               (start),
      .i_kload_start         (kload_start),
      .i_kload_odd           (1'b0),
      .i_abort               (abort),
      .i_config              (job_config),
      .i_kernel_base         (32'h1234_0000),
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
      .i_tdata               (tdata),
      .i_tuser               (tuser),
      .i_tlast               (tlast),
      .i_tvalid              (tvalid),
      .o_tready              (tready)
  );

  // Pixel of the frame sent as frame number seed
  function automatic logic [7:0] pixel(input int frame, input int row, input int col);
    logic [31:0] mixed;
    mixed = (32'(frame) * 32'h0100_0193 + 32'(row) * 32'h9E37 + 32'(col)) * 32'h9E37_79B1;
    return mixed[23:16];
  endfunction

  // Beats to send, each with the frame position it carries
  typedef struct {
    logic [AXIS_DATA_WIDTH-1:0] data;
    logic user;
    logic last;
    logic final_beat;
  } beat_t;

  beat_t beats[$];
  int unsigned valid_percent;
  longint unsigned cycle;
  int unsigned beats_taken;
  ngb_unit_errors protocol_errors = new();
  logic final_taken_q;
  logic flush;
  logic ready_low_after_final;

  // Stream source with random gaps
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      tvalid <= 1'b0;
      final_taken_q <= 1'b0;
    end else begin
      final_taken_q <= 1'b0;
      if (final_taken_q && tready) begin
        ready_low_after_final = 1'b0;
      end
      if (tvalid && tready) begin
        beats_taken++;
        final_taken_q <= beats[0].final_beat;
        void'(beats.pop_front());
      end
      if (flush) begin
        // Start over between tests
        beats.delete();
        tvalid <= 1'b0;
      end else if (!(tvalid && !tready)) begin
        if (beats.size() != 0 && random_source.range(99, 0) < valid_percent) begin
          tvalid <= 1'b1;
          tdata  <= beats[0].data;
          tuser  <= beats[0].user;
          tlast  <= beats[0].last;
        end else begin
          tvalid <= 1'b0;
          tdata  <= 'x;
          tuser  <= 1'bx;
          tlast  <= 1'bx;
        end
      end
    end
  end

  // Frame-buffer scoreboard
  logic written[MAX_FRAME_HEIGHT][32];
  int frame_number;
  int unsigned writes;
  int unsigned write_errors;
  int unsigned last_write_order;
  error_report_t reports[$];

  always @(posedge clk) begin
    if (rst_n) begin
      if (fbuf_write_valid) begin
        logic [63:0] expected;
        writes++;
        for (int lane = 0; lane < 8; lane++) begin
          expected[8*lane+:8] =
              pixel(frame_number, int'(fbuf_write_row), 8 * int'(fbuf_write_col_word) + lane);
        end
        if (32'(fbuf_write_row) >= 32'(job_config.height) ||
            32'(fbuf_write_col_word) * 8 >= 32'(job_config.width)) begin
          protocol_errors.add_at(cycle, "write outside the frame");
        end else begin
          if (written[fbuf_write_row][fbuf_write_col_word]) begin
            protocol_errors.add_at(cycle, "word written twice");
          end
          written[fbuf_write_row][fbuf_write_col_word] = 1'b1;
          last_write_order = 32'(fbuf_write_row) * 32 + 32'(fbuf_write_col_word);
          if (fbuf_write_data != expected) begin
            protocol_errors.add_at(cycle, $sformatf(
                                   "row %0d word %0d data %h expected %h",
                                   fbuf_write_row,
                                   fbuf_write_col_word,
                                   fbuf_write_data,
                                   expected
                                   ));
          end
        end
      end
      if (kernel_write_valid || kernel_write_address != '0 || kernel_write_data != '0) begin
        protocol_errors.add_at(cycle, "kernel port not tied off");
      end
      if (error_valid) begin
        reports.push_back(error_report);
      end
      if (!busy && (tready || fbuf_write_valid || error_valid)) begin
        protocol_errors.add_at(cycle, "output active while idle");
      end
    end
  end

  ngb_unit_tally tally = new("fill_stream");

  // Kinds of damage to a frame
  typedef enum int {
    DAMAGE_NONE,
    DAMAGE_MISSING_LAST,
    DAMAGE_EARLY_LAST,
    DAMAGE_LATE_LAST,
    DAMAGE_LAST_ON_FIRST,
    DAMAGE_USER_MID_FRAME,
    DAMAGE_USER_LINE_START,
    DAMAGE_SHORT_LINES
  } damage_e;

  // Queue a frame, optionally damaged at one line, with junk before and after
  task automatic queue_frame(input int width, input int height, input int junk_before,
                             input damage_e damage, input int damage_line);
    int line_beats;
    line_beats = width / 2;
    for (int index = 0; index < junk_before; index++) begin
      beat_t junk;
      junk.data = 16'(index * 16'h0101 + 16'h5A);
      junk.user = 1'b0;
      junk.last = (index % 5 == 4);
      junk.final_beat = 1'b0;
      beats.push_back(junk);
    end
    for (int row = 0; row < height; row++) begin
      int beats_in_line;
      beats_in_line = line_beats;
      if (row == damage_line && damage == DAMAGE_LATE_LAST) beats_in_line = line_beats + 1;
      if (damage == DAMAGE_SHORT_LINES) beats_in_line = line_beats - 1;
      for (int index = 0; index < beats_in_line; index++) begin
        beat_t beat;
        beat.data = {pixel(frame_number, row, 2 * index + 1), pixel(frame_number, row, 2 * index)};
        beat.user = (row == 0 && index == 0);
        beat.last = (index == beats_in_line - 1);
        beat.final_beat = (row == height - 1 && index == beats_in_line - 1);
        if (row == damage_line) begin
          case (damage)
            DAMAGE_MISSING_LAST: if (index == line_beats - 1) beat.last = 1'b0;
            DAMAGE_EARLY_LAST: beat.last = (index == line_beats - 3);
            DAMAGE_LAST_ON_FIRST: if (index == 0) beat.last = 1'b1;
            DAMAGE_USER_MID_FRAME: if (index == 5) beat.user = 1'b1;
            DAMAGE_USER_LINE_START: if (index == 0) beat.user = 1'b1;
            default: ;
          endcase
        end
        beats.push_back(beat);
      end
    end
    // Beats of the next frame must not be taken
    for (int index = 0; index < 40; index++) begin
      beat_t extra;
      extra.data = 16'hDEAD;
      extra.user = (index == 0);
      extra.last = 1'b0;
      extra.final_beat = 1'b0;
      beats.push_back(extra);
    end
  endtask

  task automatic flush_source();
    flush = 1'b1;
    @(negedge clk);
    flush = 1'b0;
    repeat (2) @(negedge clk);
  endtask

  task automatic clear_state();
    for (int row = 0; row < MAX_FRAME_HEIGHT; row++) begin
      for (int word = 0; word < 32; word++) begin
        written[row][word] = 1'b0;
      end
    end
    beats.delete();
    reports.delete();
    writes = 0;
    write_errors = 0;
    protocol_errors.clear();
    beats_taken = 0;
    ready_low_after_final = 1'b1;
    frame_number++;
  endtask

  // Run one capture, return cycles until busy fell
  task automatic run_capture(input int width, input int height, input int abort_cycle,
                             output int cycles, output logic timed_out,
                             output logic ready_timing_ok);
    job_config = '0;
    job_config.width = SIZE_WIDTH'(width);
    job_config.height = SIZE_WIDTH'(height);
    @(negedge clk);
    // Ready stays low before start
    ready_timing_ok = !tready && !busy;
    start = 1'b1;
    @(negedge clk);
    start = 1'b0;
    // Ready rises the cycle after start
    ready_timing_ok &= tready && busy;
    timed_out = 1'b0;
    cycles = 1;
    for (int step = 0;; step++) begin
      if (step == abort_cycle) begin
        abort = 1'b1;
      end
      @(negedge clk);
      cycles++;
      if (abort) begin
        ready_timing_ok &= !tready;
      end
      abort = 1'b0;
      if (!busy) begin
        break;
      end
      if (step > WATCHDOG_CYCLES) begin
        timed_out = 1'b1;
        break;
      end
    end
    repeat (4) @(negedge clk);
    ready_timing_ok &= !tready;
  endtask

  task automatic judge(input string name, input logic ok, input string detail);
    tally.judge(name, ok && protocol_errors.count == 0, detail, $sformatf(
                "%s (%0d errors)", detail, protocol_errors.count));
  endtask

  task automatic test_good(input string name, input int width, input int height,
                           input int junk_before, input int unsigned percent);
    int   cycles;
    logic timed_out;
    logic ready_ok;
    int   missing;
    clear_state();
    valid_percent = percent;
    queue_frame(width, height, junk_before, DAMAGE_NONE, -1);
    run_capture(width, height, -1, cycles, timed_out, ready_ok);
    missing = 0;
    for (int row = 0; row < height; row++) begin
      for (int word = 0; word < width / 8; word++) begin
        missing += int'(!written[row][word]);
      end
    end
    judge(name,
          !timed_out && ready_ok && ready_low_after_final && missing == 0 &&
          reports.size() == 0 && beats_taken == junk_before + width * height / 2 &&
          beats.size() == 40,
          $sformatf(
          "%0dx%0d, %0d junk beats dropped, %0d beats taken, %0d writes, %0d missing, %0d cycles",
          width,
          height,
          junk_before,
          beats_taken,
          writes,
          missing,
          cycles
          ));
    // Flush the beats of the next frame
    flush_source();
  endtask

  task automatic test_bad(input string name, input int width, input int height,
                          input damage_e damage, input int damage_line);
    int   cycles;
    logic timed_out;
    logic ready_ok;
    int   expected_taken;
    clear_state();
    valid_percent = 80;
    queue_frame(width, height, 7, damage, damage_line);
    run_capture(width, height, -1, cycles, timed_out, ready_ok);
    // The capture stops at the offending beat
    case (damage)
      DAMAGE_MISSING_LAST, DAMAGE_LATE_LAST: expected_taken = damage_line * width / 2 + width / 2;
      DAMAGE_EARLY_LAST: expected_taken = damage_line * width / 2 + width / 2 - 2;
      DAMAGE_LAST_ON_FIRST: expected_taken = damage_line * width / 2 + 1;
      DAMAGE_USER_MID_FRAME: expected_taken = damage_line * width / 2 + 6;
      DAMAGE_USER_LINE_START: expected_taken = damage_line * width / 2 + 1;
      DAMAGE_SHORT_LINES: expected_taken = width / 2 - 1;
      default: expected_taken = 0;
    endcase
    expected_taken += 7;
    judge(name,
          !timed_out && ready_ok && reports.size() == 1 &&
          reports[0].cause == CAUSE_FRAME && reports[0].address == '0 &&
          beats_taken == expected_taken && writes <= (expected_taken - 7) / 4,
          $sformatf(
          "line %0d, %0d reports, %0d beats taken (expected %0d), %0d writes, %0d cycles",
          damage_line,
          reports.size(),
          beats_taken,
          expected_taken,
          writes,
          cycles
          ));
    flush_source();
  endtask

  task automatic test_abort(input string name, input int abort_cycle);
    int   cycles;
    logic timed_out;
    logic ready_ok;
    clear_state();
    valid_percent = 90;
    queue_frame(128, 64, 3, DAMAGE_NONE, -1);
    run_capture(128, 64, abort_cycle, cycles, timed_out, ready_ok);
    judge(name,
          !timed_out && ready_ok && reports.size() == 0 && cycles <= abort_cycle + 4 &&
          beats_taken < 3 + 64 * 64,
          $sformatf(
          "abort at %0d, busy fell %0d cycles after start, %0d beats taken",
          abort_cycle,
          cycles,
          beats_taken
          ));
    flush_source();
  endtask

  // A kernel-load pulse does nothing in this build
  task automatic test_kload_ignored(input string name);
    logic ok;
    clear_state();
    @(negedge clk);
    kload_start = 1'b1;
    @(negedge clk);
    kload_start = 1'b0;
    ok = !busy && !tready;
    repeat (5) begin
      @(negedge clk);
      ok &= !busy && !tready;
    end
    judge(name, ok, "busy and ready stay low");
  endtask

  initial begin
    random_source = new(SEED);
    cycle = 0;
    frame_number = 0;
    start = 1'b0;
    kload_start = 1'b0;
    abort = 1'b0;
    job_config = '0;
    valid_percent = 100;
    flush = 1'b0;
    clear_state();

    u_clock.reset(5);
    repeat (2) @(negedge clk);

    $display("Good frames");
    test_good("frame_64x64_full_rate", 64, 64, 0, 100);
    test_good("frame_64x64_junk_before", 64, 64, 23, 60);
    test_good("frame_80x80", 80, 80, 5, 75);
    test_good("frame_256x400", 256, 400, 100, 90);

    $display("Malformed frames");
    test_bad("missing_last", 64, 64, DAMAGE_MISSING_LAST, 3);
    test_bad("early_last", 64, 64, DAMAGE_EARLY_LAST, 10);
    test_bad("late_last", 96, 64, DAMAGE_LATE_LAST, 0);
    test_bad("last_on_first_beat", 64, 64, DAMAGE_LAST_ON_FIRST, 0);
    test_bad("user_mid_frame", 64, 64, DAMAGE_USER_MID_FRAME, 20);
    test_bad("user_at_line_start", 80, 64, DAMAGE_USER_LINE_START, 1);
    test_bad("short_lines", 64, 64, DAMAGE_SHORT_LINES, 0);
    test_bad("missing_last_final_line", 64, 64, DAMAGE_MISSING_LAST, 63);
    test_good("frame_after_errors", 64, 80, 2, 70);

    $display("Abort and control");
    test_abort("abort_armed", 0);
    test_abort("abort_capturing", 700);
    test_kload_ignored("kload_ignored");
    test_good("frame_after_abort", 128, 64, 1, 95);

    tally.finish();
  end

endmodule
