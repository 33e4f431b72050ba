// Ningbo-GFB quad-mode access tests
package ngb_tb_quad_access_tests_pkg;
  import ngb_pkg::*;
  import ngb_model_dpi_pkg::*;
  import ngb_tb_pkg::*;
  import ngb_tb_collide_tests_pkg::*;
  import ngb_tb_collide_blend_tests_pkg::*;
  import ngb_tb_collide_quad_tests_pkg::*;

  class ngb_quad_access_tests extends ngb_collide_quad_tests;
    localparam bit [31:0] ERR_OVERFLOW = 32'h100;
    // Write response latency that keeps several responses queued at once
    localparam int unsigned OVERFLOW_LATENCY = 150;
    // Edges that the B channel is held after the first failing response, to read the log
    localparam int unsigned LOG_HOLD = 40;
    localparam int unsigned RESET_CYCLES = 4;
    // Words of a kernel SRAM word in the window
    localparam int LANES = 4;
    localparam int WINDOW_WORDS = KERNEL_BYTES / 4;
    // Refused range of the 15-bit map, whole words
    localparam int REFUSED_WORDS = (int'(REFUSED_LAST) - int'(REFUSED_FIRST)) / 4 + 1;
    // Wait states of a window access that is carried out
    localparam int unsigned WINDOW_WAITS = 3;
    // Edges after the setup edge from which a reset no longer stops a window write
    localparam int unsigned WRITE_TAKEN_DELAY = 3;

    // Worked examples of the Blend mode section, pixels and figures
    localparam int EXAMPLE_WIDTH = 256;
    localparam int EVEN_Y = 53;
    localparam int EVEN_X = 108;
    localparam int ODD_Y = 53;
    localparam int ODD_X = 140;
    localparam longint EVEN_OWN_ACC = -278_620;
    localparam longint EVEN_OTHER_ACC = -130_085;
    localparam longint EVEN_SUM = -242_528_800;
    localparam int EVEN_BLEND_BYTE = 99;
    localparam int EVEN_PLAIN_BYTE = 94;
    localparam longint ODD_OWN_ACC = 576_837;
    localparam longint ODD_OTHER_ACC = -594_363;
    localparam longint ODD_SUM = 595_728_576;
    localparam int ODD_BLEND_BYTE = 71;
    localparam int ODD_UNSIGNED_BYTE = 30;
    localparam int ODD_PLAIN_BYTE = 70;
    localparam int EXAMPLE_SHIFT = 13;

    // Q-channel outputs after each edge, while the monitor runs
    bit monitor_on;
    bit qactive_after[int unsigned];
    bit qacceptn_after[int unsigned];

    function new(virtual ngb_tb_if vif);
      super.new(vif);
      monitor_on = 1'b0;
    endfunction

    // Tests of this class
    static function bit owns(string name);
      case (name)
        "quad_odd_write_overflow", "stream_quad_odd_write_overflow", "stream_quad_window_reset",
            "quad_stopped_qactive", "stream_quad_stopped_qactive",
            "stream_quad_window_end_sweep", "quad_refused_writes", "stream_quad_refused_writes",
            "quad_blend_example", "stream_quad_blend_example", "stream_quad_window_waits":
        return 1'b1;
        default: return 1'b0;
      endcase
    endfunction

    // Dispatch on +TEST
    task automatic run();
      fork
        env.run_clock();
        watch();
        monitor_qchannel();
      join_none
      log.note($sformatf("test %s, seed %0d", test_name, seed));
      load_kernel_sets();
      env.cycle_limit = 12_000_000;
      held_writes = 1'b0;
      case (test_name)
        "quad_odd_write_overflow", "stream_quad_odd_write_overflow": test_odd_write_overflow();
        "quad_stopped_qactive", "stream_quad_stopped_qactive": test_stopped_qactive();
        "quad_refused_writes", "stream_quad_refused_writes": test_refused_writes();
        "quad_blend_example", "stream_quad_blend_example": test_blend_example();
`ifndef NGB_STREAM
        // Run the tests of this build and fail those of the other
        "stream_quad_window_reset", "stream_quad_window_end_sweep", "stream_quad_window_waits":
        build_only("stream");
`else
        "stream_quad_window_reset": test_window_reset();
        "stream_quad_window_end_sweep": test_window_end_sweep();
        "stream_quad_window_waits": test_window_waits();
`endif
        default: log.fail($sformatf("unknown quad access test '%s'", test_name));
      endcase
      env.wait_cycles(10);
      env.finish();
    endtask

    //-------------------------------------------------------------------------
    // Helpers
    //-------------------------------------------------------------------------
    // Record o_qactive and o_qacceptn after each rising edge while the monitor is on
    task automatic monitor_qchannel();
      forever begin
        @(negedge vif.clk);
        #READ_TIME;
        if (monitor_on && vif.rst_n === 1'b1) begin
          qactive_after[log.cycle-1]  = vif.qactive === 1'b1;
          qacceptn_after[log.cycle-1] = vif.qacceptn === 1'b1;
        end
      end
    endtask

    function string response_name(bit [1:0] resp);
      return resp == AXI_RESP_SLVERR ? "SLVERR" : "DECERR";
    endfunction

    // Write bursts of each image issued and not yet answered
    function void bursts_in_flight(output int unsigned image, output int unsigned odd);
      image = 0;
      odd   = 0;
      foreach (env.writer.bursts[i]) begin
        if (env.writer.in_image(env.writer.bursts[i].address)) image++;
        if (env.writer.in_odd(env.writer.bursts[i].address)) odd++;
      end
      foreach (env.writer.responses[i]) begin
        if (env.writer.in_image(env.writer.responses[i].address)) image++;
        if (env.writer.in_odd(env.writer.responses[i].address)) odd++;
      end
    endfunction

    // Read a block of registers
    task automatic read_block(bit [14:0] first, int count, output bit [31:0] values[64]);
      for (int i = 0; i < count; i++) env.read(first + 15'(4 * i), values[i]);
    endtask

    // Compare a block of registers with a snapshot, skipping one offset
    task automatic expect_block(bit [14:0] first, int count, bit [31:0] saved[64], bit [14:0] skip,
                                string what);
      bit [31:0] value;
      for (int i = 0; i < count; i++) begin
        bit [14:0] address = first + 15'(4 * i);
        if (address == skip) continue;
        env.read(address, value);
        if (value != saved[i])
          log.fail($sformatf(
                   "%s: register 0x%03h reads 0x%08h, 0x%08h before", what, address, value, saved[i]
                   ));
      end
    endtask

    // Run one access with its setup phase in the next cycle and return its wait states
    task automatic timed_access(bit write, bit [14:0] address, bit [31:0] data,
                                output bit [31:0] rdata, output bit error,
                                output int unsigned waits);
      int unsigned transfer_edge;
      @(negedge vif.clk);
      env.apb.access_now(write, address, data, 4'hF, 1'b0, rdata, error, transfer_edge, waits);
    endtask

    // Even window word of the test set
    function bit [31:0] even_word(int unsigned index);
      return set_word(index, 1'b0);
    endfunction

`ifdef NGB_STREAM
    // Read both windows whole against the sets, odd set extreme or not
    task automatic check_both_windows(bit extreme, string what);
      int unsigned errors_before = log.errors;
      bit [31:0] data;
      bit error;
      int unsigned waits;
      for (int i = 0; i < WINDOW_WORDS; i++) begin
        timed_access(1'b0, ODD_WINDOW_BASE + 15'(4 * i), 0, data, error, waits);
        if (error || data != odd_word(i, extreme))
          log.fail($sformatf(
                   "%s: odd word %0d reads 0x%08h PSLVERR %0d, expected 0x%08h",
                   what,
                   i,
                   data,
                   error,
                   odd_word(
                       i, extreme
                   )
                   ));
        timed_access(1'b0, 15'(WINDOW_BASE) + 15'(4 * i), 0, data, error, waits);
        if (error || data != even_word(i))
          log.fail($sformatf(
                   "%s: even word %0d reads 0x%08h PSLVERR %0d, expected 0x%08h",
                   what,
                   i,
                   data,
                   error,
                   even_word(
                       i
                   )
                   ));
        if (log.errors - errors_before > 20) begin
          log.fail($sformatf("%s: more than 20 window words wrong, the rest not read", what));
          return;
        end
      end
      log.note($sformatf("%s: all %0d words of both windows hold their sets", what, 2 * WINDOW_WORDS
               ));
    endtask
`endif

    //-------------------------------------------------------------------------
    // quad_odd_write_overflow: a second failing odd-image write response
    //-------------------------------------------------------------------------
    // Find two queued write responses not yet on the B channel, the second of the odd image and
    // the first of the image or the odd image as asked. Give -1 for one not found.
    function void pick_responses(bit first_odd, output int first, output int second);
      int low = env.writer.b_valid ? 1 : 0;
      first  = -1;
      second = -1;
      for (int i = low; i < env.writer.responses.size(); i++) begin
        bit [31:0] address = env.writer.responses[i].address;
        if (first < 0) begin
          if (first_odd ? env.writer.in_odd(address) : env.writer.in_image(address)) first = i;
        end else if (env.writer.in_odd(address)) begin
          second = i;
          return;
        end
      end
    endfunction

    // Fail two write responses of a quad job with both images in flight, read the log between
    // them, and check the log, the status and the bytes at the end
    task automatic overflow_case(ngb_case frame_case, ngb_job_t job, bit first_odd,
                                 bit [1:0] first_resp, bit [1:0] second_resp,
                                 int unsigned skip_bursts);
      string what = $sformatf(
          "%s quad job, %s on the %s then %s on the odd image, after %0d bursts",
          mode_name(
              job.blend
          ),
          response_name(
              first_resp
          ),
          first_odd ? string'("odd image") : string'("image"),
          response_name(
              second_resp
          ),
          skip_bursts
      );
      int first = -1;
      int second = -1;
      int unsigned image;
      int unsigned odd;
      int unsigned start;
      bit [31:0] first_address;
      bit [31:0] second_address;
      bit [31:0] value;
      log.note(what);
      env.writer.latency_min = OVERFLOW_LATENCY;
      env.writer.latency_max = OVERFLOW_LATENCY;
      env.writer.aw_count = 0;
      env.prepare_job(frame_case, job);
      env.write(REG_IRQ_ENABLE, 32'hF);
      env.write(REG_CTRL, CMD_START);

      // Choose the two responses once both images are in flight and enough bursts were issued
      start = log.cycle;
      while (log.cycle - start < env.job_bound(
          job
      ) && vif.irq !== 1'b1) begin
        @(negedge vif.clk);
        #READ_TIME;
        if (env.writer.aw_count < skip_bursts) continue;
        bursts_in_flight(image, odd);
        if (image == 0 || odd == 0) continue;
        pick_responses(first_odd, first, second);
        if (second >= 0) break;
      end
      if (second < 0) begin
        log.fail($sformatf("%s: never two such responses queued with both images in flight", what));
        env.wait_irq(env.job_bound(job), what);
        env.write(REG_IRQ_STATUS, 32'hF);
        return;
      end
      first_address  = env.writer.responses[first].address;
      second_address = env.writer.responses[second].address;
      env.writer.set_response(first, first_resp);
      env.writer.set_response(second, second_resp);
      log.note($sformatf(
               "%s: responses %0d (0x%08h) and %0d (0x%08h) of %0d queued fail, %0d image and %0d odd image bursts in flight",
               what,
               first,
               first_address,
               second,
               second_address,
               env.writer.responses.size(),
               image,
               odd
               ));

      // Hold B after the first failing response and read the log
      start = log.cycle;
      while (env.writer.error_responses == 0 && log.cycle - start < env.job_bound(
          job
      )) begin
        @(negedge vif.clk);
        #READ_TIME;
      end
      env.writer.b_stall_until = log.cycle + LOG_HOLD;
      // Skip the logging edge, two edges after the response
      env.wait_cycles(4);
      env.expect_read(REG_ERR_CAUSE, 32'(CAUSE_WRITE), {what, ": ERR_CAUSE after the first error"});
      env.expect_read(REG_ERR_ADDR, first_address, {what, ": ERR_ADDR after the first error"});
      if (env.writer.error_responses != 1)
        log.fail(
            $sformatf(
            "%s: %0d failing responses taken while B was held", what, env.writer.error_responses));

      // Collect the rest and check the log, the status and the bytes
      env.wait_irq(env.job_bound(job), what);
      env.expect_irq_status(IRQ_ERROR, what);
      env.expect_read(REG_ERR_CAUSE, 32'(CAUSE_WRITE) | ERR_OVERFLOW, {
                      what, ": ERR_CAUSE at the end"});
      env.expect_read(REG_ERR_ADDR, first_address, {what, ": ERR_ADDR at the end"});
      if (env.writer.error_responses != 2)
        log.fail($sformatf(
                 "%s: %0d failing responses taken, expected 2", what, env.writer.error_responses));
      if (env.writer.first_error_address != first_address)
        log.fail($sformatf(
                 "%s: the first failing response taken was 0x%08h, expected 0x%08h",
                 what,
                 env.writer.first_error_address,
                 first_address
                 ));
      env.check_partial(job, what);
      env.expect_read(REG_STATUS, 0, {what, ": STATUS"}, STATUS_BUSY);
      log.note($sformatf(
               "%s: %0d bytes written, ERR_CAUSE 0x%03h, ERR_ADDR 0x%08h",
               what,
               env.writer.written_bytes(),
               32'(CAUSE_WRITE) | ERR_OVERFLOW,
               first_address
               ));

      // Clear the log and run the job clean
      env.write(REG_ERR_CAUSE, 0);
      env.expect_read(REG_ERR_CAUSE, 0, {what, ": ERR_CAUSE after the clear"});
      env.expect_read(REG_ERR_ADDR, 0, {what, ": ERR_ADDR after the clear"});
      env.writer.latency_min = 1;
      env.writer.latency_max = 1;
      env.job_on_case(frame_case, job, {"clean job after ", what});
    endtask

    task automatic test_odd_write_overflow();
      ngb_case  frame_case = env.load_case("mixed_64x64");
      ngb_job_t job = env.default_job(frame_case.width, frame_case.height);
      job.quad = 1'b1;
      bring_up_both(job);
      overflow_case(frame_case, job, 1'b0, AXI_RESP_SLVERR, AXI_RESP_DECERR, 0);
      overflow_case(frame_case, job, 1'b1, AXI_RESP_DECERR, AXI_RESP_SLVERR, 70);
      job.blend = 1'b1;
      overflow_case(frame_case, job, 1'b1, AXI_RESP_SLVERR, AXI_RESP_SLVERR, 0);
      overflow_case(frame_case, job, 1'b0, AXI_RESP_DECERR, AXI_RESP_DECERR, 100);
    endtask

    //-------------------------------------------------------------------------
    // quad_stopped_qactive: o_qactive after an odd window access in the stopped state
    //-------------------------------------------------------------------------
    // Enter the stopped state, make an access set up on a known edge, return to run, and check
    // o_qactive low before the setup edge, high from it until the edge that returns to run,
    // and low after
    task automatic stopped_round(bit write, bit [14:0] address, bit refused, string what);
      bit accepted;
      bit denied;
      bit [31:0] rdata;
      bit error;
      int unsigned setup_edge;
      int unsigned transfer_edge;
      int unsigned waits;
      int unsigned run_edge = 0;
      int unsigned high_edges = 0;
      int unsigned edges_before = 0;
      q_request(accepted, denied, what);
      if (!accepted) log.fail($sformatf("%s: request not accepted", what));
      env.wait_cycles(3);
      qactive_after.delete();
      qacceptn_after.delete();
      monitor_on = 1'b1;
      env.wait_cycles(6);

      // Set up the access in this cycle, so the setup phase ends on the next edge
      @(negedge vif.clk);
      #READ_TIME;
      setup_edge = log.cycle;
      env.apb.access_now(write, address, 32'h5A5A_A5A5, 4'hF, 1'b0, rdata, error, transfer_edge,
                         waits);
      if (error != refused || waits != 0)
        log.fail($sformatf(
                 "%s: %s of 0x%04h in the stopped state: PSLVERR %0d, %0d wait states, expected PSLVERR %0d and none",
                 what,
                 write ? "write" : "read",
                 address,
                 error,
                 waits,
                 refused
                 ));
      // A second access while o_qactive is already high
      env.wait_cycles(6);
      env.expect_read(REG_ID, ID_VALUE, {what, ": ID in the stopped state"});
      env.wait_cycles(6);
      env.expect_read(REG_STATUS, STATUS_STOPPED, {what, ": STATUS.STOPPED"}, STATUS_STOPPED);
      q_release(what);
      env.wait_cycles(10);
      monitor_on = 1'b0;

      foreach (qacceptn_after[rise])
        if (run_edge == 0 && rise > setup_edge && qacceptn_after[rise]) run_edge = rise;
      if (run_edge == 0) begin
        log.fail($sformatf("%s: the return to run was not seen", what));
        return;
      end
      foreach (qactive_after[rise]) begin
        bit expected = rise >= setup_edge && rise < run_edge;
        if (rise < setup_edge) begin
          edges_before++;
          if (qacceptn_after[rise])
            log.fail($sformatf("%s: not stopped after edge %0d, before the access", what, rise));
        end
        if (qactive_after[rise]) high_edges++;
        if (qactive_after[rise] != expected)
          log.fail($sformatf(
                   "%s: QACTIVE %0d after edge %0d, expected %0d (setup phase ends at %0d, run from %0d)",
                   what,
                   qactive_after[rise],
                   rise,
                   expected,
                   setup_edge,
                   run_edge
                   ));
      end
      if (edges_before < 4)
        log.fail($sformatf("%s: only %0d stopped edges seen before the access", what, edges_before
                 ));
      log.note($sformatf(
               "%s: setup phase ends at edge %0d, transfer at %0d, run from %0d, QACTIVE high after %0d edges",
               what,
               setup_edge,
               transfer_edge,
               run_edge,
               high_edges
               ));
    endtask

    task automatic test_stopped_qactive();
      ngb_case  frame_case = env.load_case("mixed_64x64");
      ngb_job_t job = new_quad_job(frame_case, 1'b0);
      bring_up_both(job);
      env.write(REG_IRQ_STATUS, 32'hF);
      stopped_round(1'b1, ODD_WINDOW_BASE, 1'b1, "odd window write");
      stopped_round(1'b0, ODD_WINDOW_LAST, 1'b1, "odd window read");
      stopped_round(1'b1, ODD_WINDOW_BASE + 15'(4 * 1111), 1'b1, "odd window write, middle");
      stopped_round(1'b0, 15'(REG_ID), 1'b0, "ID read");
`ifdef NGB_STREAM
      env.expect_read(ODD_WINDOW_BASE, odd_word(0, 1'b0), "odd word 0 after the stopped states");
      env.expect_read(ODD_WINDOW_BASE + 15'(4 * 1111), odd_word(1111, 1'b0),
                      "odd word 1111 after the stopped states");
      env.expect_read(ODD_WINDOW_LAST, odd_word(WINDOW_WORDS - 1, 1'b0),
                      "last odd word after the stopped states");
`endif
      env.expect_read(REG_KVALID, KVALID_EVEN | KVALID_ODD, "KVALID after the stopped states");
      env.job_on_case(frame_case, job, "plain quad job after the stopped states");
    endtask

    //-------------------------------------------------------------------------
    // quad_refused_writes: writes to the refused range change nothing
    //-------------------------------------------------------------------------
    // Value written to a refused address. Addresses that fold onto CTRL or IRQ_STATUS when
    // the upper address bits are dropped carry a command or a clear, the rest all ones or
    // all zeros.
    function bit [31:0] refused_value(bit [14:0] address, bit ones, bit [31:0] command);
      case (address[10:0])
        11'h004: return command;
        11'h00C: return 32'hF;
        default: return ones ? 32'hFFFF_FFFF : 32'h0;
      endcase
    endfunction

    // Write refused addresses back to back from word first on, until all are written or, with
    // stop_at_irq, the interrupt rises. Return the number written.
    task automatic refused_sweep(int first, bit ones, bit [31:0] command, bit stop_at_irq,
                                 string what, output int written);
      bit [31:0] rdata;
      bit error;
      int unsigned transfer_edge;
      int unsigned waits;
      int unsigned bad = 0;
      written = 0;
      for (int i = first; i < REFUSED_WORDS; i++) begin
        bit [14:0] address = REFUSED_FIRST + 15'(4 * i);
        if (stop_at_irq && vif.irq === 1'b1) break;
        @(negedge vif.clk);
        env.apb.access_now(1'b1, address, refused_value(address, ones, command), 4'hF, 1'b1, rdata,
                           error, transfer_edge, waits);
        written++;
        if ((!error || waits != 0) && bad++ < 5)
          log.fail($sformatf(
                   "%s: write to 0x%04h: PSLVERR %0d, %0d wait states, expected PSLVERR and none",
                   what,
                   address,
                   error,
                   waits
                   ));
      end
      end_chain();
    endtask

    // Leave ERROR pending and the log holding SIZE, the state that the writes must keep
    task automatic leave_size_error(ngb_job_t job);
      env.write(REG_IRQ_ENABLE, IRQ_DONE);
      env.write(REG_WIDTH, 48);
      env.write(REG_CTRL, CMD_START);
      env.wait_cycles(10);
      env.write(REG_WIDTH, job.width);
    endtask

    // Run the job from a placed START with ERROR pending and SIZE in the log, with the refused
    // range written during it when sweep is set, and return the edges to DONE and the counters
    task automatic refused_job(ngb_case frame_case, ngb_job_t job, bit sweep,
                               output int unsigned length,
                               output bit [31:0] counters[COUNTER_COUNT]);
      string what = sweep ? "job with the refused range written" : "job to measure";
      bit [31:0] saved[64];
      int unsigned start_edge;
      int written;
      int total = 0;
      leave_size_error(job);
      env.arm_job(frame_case, job);
      read_block(0, 25, saved);
      clear_events();
      start_at(log.cycle + 4, 1'b0, start_edge);
      if (sweep) begin
        int passes = 0;
        while (vif.irq !== 1'b1) begin
          refused_sweep(0, passes % 2 == 0, CMD_ABORT, 1'b1, what, written);
          total += written;
          if (written == REFUSED_WORDS) passes++;
        end
        log.note($sformatf(
                 "%s: %0d refused writes during the job, %0d whole passes over the range",
                 what,
                 total,
                 passes
                 ));
        if (passes < 1) log.fail($sformatf("%s: the job ended before one whole pass", what));
      end
      env.wait_irq(env.job_bound(job), what);
      env.wait_idle(env.job_bound(job), what);
      length = status_edge() - start_edge;
      env.expect_irq_status(IRQ_ERROR | IRQ_DONE, what);
      env.expect_read(REG_ERR_CAUSE, 32'(CAUSE_SIZE), {what, ": ERR_CAUSE"});
      env.expect_read(REG_ERR_ADDR, 0, {what, ": ERR_ADDR"});
      expect_block(0, 25, saved, 15'(REG_IRQ_STATUS), what);
      env.expect_read(REG_KVALID, KVALID_EVEN | KVALID_ODD, {what, ": KVALID"});
      read_counters(counters);
      void'(env.board.predict(frame_case, job));
      env.check_done(job, what);
      env.write(REG_ERR_CAUSE, 0);
      log.note($sformatf("%s: DONE %0d edges after START", what, length));
    endtask

    task automatic test_refused_writes();
      ngb_case frame_case = env.load_case("mixed_64x64");
      ngb_job_t job = new_quad_job(frame_case, 1'b0);
      bit [31:0] reference_counters[COUNTER_COUNT];
      bit [31:0] counters[COUNTER_COUNT];
      bit [31:0] saved[64];
      int unsigned reference_edges;
      int unsigned length;
      int unsigned aw_before;
      int unsigned ar_before;
      int written;
      bit accepted;
      bit denied;
      bring_up_both(job);
      env.write_job(job);

      log.note("a quad job with the refused range written all through it");
      refused_job(frame_case, job, 1'b0, reference_edges, reference_counters);
      refused_job(frame_case, job, 1'b1, length, counters);
      if (length != reference_edges)
        log.fail($sformatf(
                 "job with refused writes: DONE %0d edges after START, %0d without them",
                 length,
                 reference_edges
                 ));
      foreach (counters[i])
        if (counters[i] != reference_counters[i])
          log.fail($sformatf(
                   "job with refused writes: counter %0d is %0d, %0d without them",
                   i,
                   counters[i],
                   reference_counters[i]
                   ));
`ifdef NGB_STREAM
      check_both_windows(1'b0, "after the job");
`endif

      log.note("the refused range written in the stopped state");
      env.write(REG_IRQ_STATUS, 32'hF);
      env.write(REG_IRQ_ENABLE, 32'h5);
      q_request(accepted, denied, "idle");
      if (!accepted) log.fail("idle: request not accepted");
      read_block(0, 64, saved);
      aw_before = env.aw_valid_cycles;
      ar_before = env.ar_valid_cycles;
      for (int pass = 0; pass < 2; pass++) begin
        refused_sweep(0, pass == 0, CMD_START, 1'b0, "stopped", written);
        if (vif.qacceptn !== 1'b0) log.fail($sformatf("stopped: left after sweep %0d", pass));
      end
      expect_block(0, 64, saved, 15'h7FFF, "stopped, after the writes");
      if (vif.irq !== 1'b0) log.fail("stopped: interrupt high after the writes");
      if (env.aw_valid_cycles != aw_before || env.ar_valid_cycles != ar_before)
        log.fail("stopped: AXI addresses issued during the writes");
      q_release("stopped");
`ifdef NGB_STREAM
      check_both_windows(1'b0, "after the stopped state");
`endif
      env.expect_read(REG_KVALID, KVALID_EVEN | KVALID_ODD, "KVALID after the stopped state");
      env.job_on_case(frame_case, job, "plain quad job after the refused writes");
    endtask

    //-------------------------------------------------------------------------
    // quad_blend_example: the worked examples of the Blend mode section
    //-------------------------------------------------------------------------
    // Coefficient number n of kernel q of a set, as stored. An odd coefficient of -512 is read
    // as -511 and the odd centre as 0.
    function int stored_coefficient(bit odd, int q, int n);
      bit [127:0] bits;
      logic signed [9:0] value;
      int word = 10 * q + n / COEFFICIENTS_PER_WORD;
      for (int i = 0; i < 16; i++)
      bits[8*i+:8] = odd ? env.board.odd_kernels[16*word+i] : env.board.kernels[16*word+i];
      value = bits[10*(n%COEFFICIENTS_PER_WORD)+:10];
      if (odd && n == 112) return 0;
      if (odd && value == -10'sd512) return -511;
      return int'(value);
    endfunction

    // Coefficient at window offset (dr, dc) of the even or odd kernel of bins (k, f), from the
    // tables of Kernel of a block and Odd kernel of a block
    function int kernel_coefficient(bit odd, int k, int f, int dr, int dc);
      int o;
      int t;
      int sign;
      int sr;
      int sc;
      int s;
      int q;
      if (k <= 4) begin
        o = k;
        t = 0;
        sign = 1;
      end else if (k <= 8) begin
        o = 8 - k;
        t = 1;
        sign = -1;
      end else if (k <= 12) begin
        o = k - 8;
        t = 2;
        sign = -1;
      end else begin
        o = 16 - k;
        t = 3;
        sign = 1;
      end
      q = 8 * o + f;
      case (t)
        0: begin
          sr = dr;
          sc = dc;
        end
        1: begin
          sr = dc;
          sc = dr;
        end
        2: begin
          sr = dc;
          sc = -dr;
        end
        default: begin
          sr = -dr;
          sc = dc;
        end
      endcase
      s = 15 * (sr + 7) + (sc + 7);
      if (!odd) return stored_coefficient(1'b0, q, s > 112 ? 224 - s : s);
      if (s < 112) return sign * stored_coefficient(1'b1, q, s);
      if (s == 112) return 0;
      return -sign * stored_coefficient(1'b1, q, 224 - s);
    endfunction

    function int clamp(int value, int low, int high);
      return value < low ? low : value > high ? high : value;
    endfunction

    // Normalized pixel with the mean and gain of its own block, from the model's records
    function int normalized(ngb_case frame_case, int y, int x);
      bit [31:0] record = env.board.records[(y/16)*(frame_case.width/16)+x/16];
      int value = ((int'(frame_case.frame[y*frame_case.width+x]) - int'(record[23:16])) *
                   int'(record[31:24]) + 16) >>> 5;
      return clamp(value, -128, 127);
    endfunction

    // Plain-mode sum of pixel (y, x) with the kernel of bins (k, f)
    function longint kernel_acc(ngb_case frame_case, bit odd, int y, int x, int k, int f);
      longint acc = 0;
      for (int dr = -7; dr <= 7; dr++)
      for (int dc = -7; dc <= 7; dc++)
      acc += longint'(kernel_coefficient(
          odd, k, f, dr, dc
      )) * normalized(
          frame_case,
          clamp(
              y + dr, 0, frame_case.height - 1
          ),
          clamp(
              x + dc, 0, frame_case.width - 1)
      );
      return acc;
    endfunction

    // Check the bins and foreground bit of a block of the model's map
    function void expect_bins(int br, int bc, int k, int f, string what);
      bit [31:0] record = env.board.records[br*(EXAMPLE_WIDTH/16)+bc];
      if (record[3:0] != k || record[6:4] != f || !record[7])
        log.fail($sformatf(
                 "%s: block (%0d, %0d) has bins (%0d, %0d) foreground %0d, the example (%0d, %0d) and 1",
                 what,
                 br,
                 bc,
                 record[3:0],
                 record[6:4],
                 record[7],
                 k,
                 f
                 ));
    endfunction

    function void expect_figure(longint seen, longint expected, string what);
      if (seen != expected)
        log.fail($sformatf("%s is %0d, the example gives %0d", what, seen, expected));
    endfunction

    // Check the weights of a pixel by the formula and by the model
    function void expect_weights(int y, int x, string what);
      int dy = 2 * (y % 16) - 15;
      int dx = 2 * (x % 16) - 15;
      int own;
      int horizontal;
      int vertical;
      int diagonal;
      if (dy < 0) dy = -dy;
      if (dx < 0) dx = -dx;
      ngb_dpi_blend_weights(y, x, own, horizontal, vertical, diagonal);
      expect_figure(own, (32 - dy) * (32 - dx), {what, ": model own weight"});
      expect_figure(horizontal, (32 - dy) * dx, {what, ": model horizontal weight"});
      expect_figure(vertical, dy * (32 - dx), {what, ": model vertical weight"});
      expect_figure(diagonal, dy * dx, {what, ": model diagonal weight"});
      expect_figure(own, 621, {what, ": own weight"});
      expect_figure(horizontal, 243, {what, ": horizontal weight"});
      expect_figure(vertical, 115, {what, ": vertical weight"});
      expect_figure(diagonal, 45, {what, ": diagonal weight"});
    endfunction

    // Byte of an image in memory
    function int written_byte(bit [31:0] base, int y, int x, bit signed_byte);
      byte unsigned value = env.memory.read_byte(base + y * EXAMPLE_WIDTH + x);
      return signed_byte ? int'(byte'(value)) : int'(value);
    endfunction

    task automatic test_blend_example();
      ngb_case frame_case = env.load_case("loop_256x400");
      ngb_job_t job = env.default_job(frame_case.width, frame_case.height);
      longint even_own;
      longint even_other;
      longint odd_own;
      longint odd_other;
      longint sum;
      int seen;
      job.quad = 1'b1;
      job.blend = 1'b1;
      job.odd_shift = EXAMPLE_SHIFT;
      if (frame_case.width != EXAMPLE_WIDTH) log.fail("loop_256x400 is not 256 pixels wide");
      bring_up_both(job);

      log.note("blend quad job of the example, every byte against the model");
      env.job_on_case(frame_case, job, "blend quad job of the example");

      log.note("the even example, pixel (53, 108)");
      expect_bins(3, 6, 15, 4, "even example");
      expect_bins(3, 7, 15, 2, "even example");
      expect_bins(2, 6, 15, 4, "even example");
      expect_bins(2, 7, 15, 2, "even example");
      expect_weights(EVEN_Y, EVEN_X, "even example");
      even_own   = kernel_acc(frame_case, 1'b0, EVEN_Y, EVEN_X, 15, 4);
      even_other = kernel_acc(frame_case, 1'b0, EVEN_Y, EVEN_X, 15, 2);
      expect_figure(even_own, EVEN_OWN_ACC, "acc of kernel (12, 3) at (53, 108)");
      expect_figure(even_other, EVEN_OTHER_ACC, "acc of kernel (10, 3) at (53, 108)");
      sum = (621 + 115) * even_own + (243 + 45) * even_other;
      expect_figure(sum, EVEN_SUM, "S at (53, 108)");
      expect_figure(clamp(int'((sum + (longint'(1) << 22)) >>> 23) + 128, 0, 255), EVEN_BLEND_BYTE,
                    "output byte at (53, 108) from S");
      seen = written_byte(job.image_base, EVEN_Y, EVEN_X, 1'b0);
      log.note(
          $sformatf(
          "even example: acc %0d and %0d, S %0d, byte written %0d", even_own, even_other, sum, seen
          ));
      expect_figure(seen, EVEN_BLEND_BYTE, "image byte written at (53, 108)");

      log.note("the odd example, pixel (53, 140)");
      expect_bins(3, 8, 15, 2, "odd example");
      expect_bins(3, 9, 0, 2, "odd example");
      expect_bins(2, 8, 15, 2, "odd example");
      expect_bins(2, 9, 0, 2, "odd example");
      expect_weights(ODD_Y, ODD_X, "odd example");
      odd_own   = kernel_acc(frame_case, 1'b1, ODD_Y, ODD_X, 15, 2);
      odd_other = kernel_acc(frame_case, 1'b1, ODD_Y, ODD_X, 0, 2);
      expect_figure(odd_own, ODD_OWN_ACC, "acc_o of odd kernel (10, 3) at (53, 140)");
      expect_figure(odd_other, ODD_OTHER_ACC, "acc_o of odd kernel (2, 0) at (53, 140)");
      // The terms of bin 0 differ from the own bin 15 by more than 8, so they are negated
      sum = (621 + 115) * odd_own - (243 + 45) * odd_other;
      expect_figure(sum, ODD_SUM, "S_o at (53, 140)");
      expect_figure(ngb_dpi_trace_odd_sum(ODD_Y * EXAMPLE_WIDTH + ODD_X), ODD_SUM,
                    "model S_o at (53, 140)");
      expect_figure(odd_rounded(sum, 1'b1, EXAMPLE_SHIFT), ODD_BLEND_BYTE, "r_o at (53, 140)");
      expect_figure(odd_rounded((621 + 115) * odd_own + (243 + 45) * odd_other, 1'b1, EXAMPLE_SHIFT
                    ), ODD_UNSIGNED_BYTE, "r_o at (53, 140) with every sigma_j at +1");
      seen = written_byte(job.odd_base, ODD_Y, ODD_X, 1'b1);
      log.note($sformatf(
               "odd example: acc_o %0d and %0d, S_o %0d, odd byte written %0d",
               odd_own,
               odd_other,
               sum,
               seen
               ));
      expect_figure(seen, ODD_BLEND_BYTE, "odd byte written at (53, 140)");

      log.note("plain quad job of the same registers");
      job.blend = 1'b0;
      env.job_on_case(frame_case, job, "plain quad job of the example");
      expect_figure(ngb_dpi_trace_odd_sum(ODD_Y * EXAMPLE_WIDTH + ODD_X), ODD_OWN_ACC,
                    "model acc_o at (53, 140) in plain mode");
      expect_figure(odd_rounded(odd_own, 1'b0, EXAMPLE_SHIFT), ODD_PLAIN_BYTE,
                    "plain r_o at (53, 140)");
      seen = written_byte(job.odd_base, ODD_Y, ODD_X, 1'b1);
      log.note($sformatf(
               "plain mode: odd byte written at (53, 140) %0d, image byte at (53, 108) %0d",
               seen,
               written_byte(
                   job.image_base, EVEN_Y, EVEN_X, 1'b0
               )
               ));
      expect_figure(seen, ODD_PLAIN_BYTE, "plain odd byte written at (53, 140)");
      expect_figure(written_byte(job.image_base, EVEN_Y, EVEN_X, 1'b0), EVEN_PLAIN_BYTE,
                    "plain image byte written at (53, 108)");
    endtask

`ifdef NGB_STREAM
    //-------------------------------------------------------------------------
    // stream_quad_window_reset: a reset during an odd window access
    //-------------------------------------------------------------------------
    // Start an odd window access whose setup phase ends on edge S and hold reset low from edge
    // S + delay for RESET_CYCLES edges. With held set the access pins stay driven through the
    // reset, else they idle with it as a master on the same reset would. Then make an access
    // in the first cycle after reset and check the words around the one accessed.
    task automatic reset_case(bit write, int unsigned delay, bit held, int unsigned index,
                              ref int unsigned taken);
      string what = $sformatf(
          "reset %0d edges after the setup phase of an odd window %s, pins %s",
          delay,
          write ? "write" : "read",
          held ? string'("held") : string'("idled")
      );
      bit [14:0] address = ODD_WINDOW_BASE + 15'(4 * index);
      bit [31:0] old_word = odd_word(index, 1'b0);
      bit [31:0] new_word = ~old_word;
      int unsigned lane_index = index ^ 1;
      bit [31:0] lane_word = 32'h3C3C_0000 | 32'(index);
      int unsigned setup_edge;
      int unsigned reset_edge;
      int unsigned transfer_edge = 0;
      bit ready_at_reset = 1'b0;
      bit [31:0] rdata;
      bit [31:0] seen;
      bit error;
      int unsigned waits;
      int unsigned transfer;
      bit first_write = delay % 2 == 1;

      // Set up for edge S
      @(negedge vif.clk);
      setup_edge = log.cycle + 1;
      reset_edge = setup_edge + delay;
      vif.psel = 1'b1;
      vif.penable = 1'b0;
      vif.pwrite = write;
      vif.paddr = address;
      vif.pwdata = write ? new_word : 32'h0;
      vif.pstrb = write ? 4'hF : 4'h0;
      vif.pprot = 3'b010;

      // Drive the access edge by edge, with reset low from edge S + delay
      for (int unsigned rise = setup_edge; rise < reset_edge + RESET_CYCLES; rise++) begin
        if (rise == reset_edge) begin
          vif.rst_n = 1'b0;
          if (!held) env.apb.idle();
        end
        // Sample what this edge takes
        #PREADY_TIME;
        if (rise > setup_edge && rise < reset_edge && transfer_edge == 0 && vif.pready === 1'b1)
          transfer_edge = rise;
        if (rise == reset_edge && rise > setup_edge && transfer_edge == 0 && vif.penable &&
            vif.pready === 1'b1)
          ready_at_reset = 1'b1;
        if (rise > reset_edge && vif.pready !== 1'b0)
          log.fail($sformatf("%s: PREADY %b at edge %0d, in reset", what, vif.pready, rise));
        @(negedge vif.clk);
        // Set the pins for the next edge
        if (transfer_edge != 0 || ready_at_reset || (rise + 1 >= reset_edge && !held))
          env.apb.idle();
        else vif.penable = 1'b1;
      end

      // Release reset and check the Q-channel outputs of the last reset edge
      vif.rst_n = 1'b1;
      env.apb.idle();
      env.stopped = 1'b0;
      env.mode_written = 1'b0;
      env.odd_valid = 1'b0;
      if (vif.qacceptn !== 1'b1 || vif.qdeny !== 1'b0 || vif.qactive !== 1'b0)
        log.fail($sformatf(
                 "%s: QACCEPTn %b QDENY %b QACTIVE %b after reset, expected 1, 0 and 0",
                 what,
                 vif.qacceptn,
                 vif.qdeny,
                 vif.qactive
                 ));

      // Access in the first cycle after reset, a write of the other lane or a read of the word
      if (first_write)
        env.apb.access_now(1'b1, ODD_WINDOW_BASE + 15'(4 * lane_index), lane_word, 4'hF, 1'b0,
                           rdata, error, transfer, waits);
      else env.apb.access_now(1'b0, address, 32'h0, 4'h0, 1'b0, rdata, error, transfer, waits);
      if (error || waits != WINDOW_WAITS)
        log.fail($sformatf(
                 "%s: odd window %s in the first cycle after reset: PSLVERR %0d, %0d wait states",
                 what,
                 first_write ? "write" : "read",
                 error,
                 waits
                 ));
      if (first_write) env.read(address, seen);
      else seen = rdata;

      // The word holds the old value, or the new one if the write may have been carried out
      if (write && transfer_edge != 0) begin
        if (seen != new_word)
          log.fail($sformatf(
                   "%s: word 0x%08h after a write that transferred at edge %0d, expected 0x%08h",
                   what,
                   seen,
                   transfer_edge,
                   new_word
                   ));
      end else if (!write || delay < WRITE_TAKEN_DELAY) begin
        if (seen != old_word)
          log.fail($sformatf("%s: word 0x%08h, expected 0x%08h unchanged", what, seen, old_word));
      end else if (seen != new_word) begin
        log.fail($sformatf(
                 "%s: word 0x%08h, expected the written 0x%08h, the write having reached the SRAM",
                 what,
                 seen,
                 new_word
                 ));
      end
      if (write && seen == new_word) taken++;
      log.note($sformatf(
               "%s: setup phase ends at edge %0d, reset from %0d, %s, word %s, first access %0d wait states",
               what,
               setup_edge,
               reset_edge,
               transfer_edge != 0 ? $sformatf(
                   "transfer at %0d", transfer_edge
               ) : ready_at_reset ? string'("PREADY high at the reset edge") :
                   string'("no transfer"),
               seen == old_word ? string'("unchanged") : string'("written"),
               waits
               ));

      // Check the other lanes of the SRAM word and a sample of both windows
      for (int unsigned i = index - index % LANES; i < index - index % LANES + LANES; i++) begin
        if (i == index) continue;
        env.expect_read(ODD_WINDOW_BASE + 15'(4 * i),
                        first_write && i == lane_index ? lane_word : odd_word(i, 1'b0), $sformatf(
                        "%s: odd word %0d", what, i));
      end
      for (int i = index % 97; i < WINDOW_WORDS; i += 97) begin
        if (i / LANES == index / LANES) continue;
        env.expect_read(ODD_WINDOW_BASE + 15'(4 * i), odd_word(i, 1'b0), $sformatf(
                        "%s: odd word %0d", what, i));
        env.expect_read(15'(WINDOW_BASE) + 15'(4 * i), even_word(i), $sformatf(
                        "%s: even word %0d", what, i));
      end
      env.expect_read(REG_KVALID, 0, {what, ": KVALID after reset"});
      env.expect_read(REG_STATUS, 0, {what, ": STATUS after reset"});

      // Restore the words
      env.write(address, old_word);
      env.write(ODD_WINDOW_BASE + 15'(4 * lane_index), odd_word(lane_index, 1'b0));
    endtask

    task automatic test_window_reset();
      ngb_case frame_case = env.load_case("mixed_64x64");
      ngb_job_t job = new_quad_job(frame_case, 1'b0);
      bit [31:0] rdata;
      bit error;
      int unsigned write_waits;
      int unsigned read_waits;
      int unsigned taken = 0;
      int unsigned cases = 0;
      bring_up_both(job);

      log.note("measure an odd window write and read from idle");
      timed_access(1'b1, ODD_WINDOW_BASE + 15'(4 * 5), odd_word(5, 1'b0), rdata, error,
                   write_waits);
      timed_access(1'b0, ODD_WINDOW_BASE + 15'(4 * 5), 0, rdata, error, read_waits);
      log.note($sformatf("odd window write %0d wait states, read %0d", write_waits, read_waits));

      log.note("reset on every edge of an odd window access, from its setup edge to after it");
      for (int write = 1; write >= 0; write--) begin
        int unsigned last = (write ? write_waits : read_waits) + 2;
        for (int held = 0; held < 2; held++) begin
          for (int unsigned delay = 0; delay <= last; delay++) begin
            reset_case(write, delay, held, (17 + 41 * cases) % WINDOW_WORDS, taken);
            cases++;
          end
        end
      end
      log.note($sformatf(
               "%0d resets, %0d of the interrupted odd window writes were carried out", cases, taken
               ));

      log.note("both sets kept their words through the resets");
      check_both_windows(1'b0, "after the resets");
      env.write(REG_KVALID, KVALID_EVEN | KVALID_ODD);
      env.odd_valid = 1'b1;
      env.write(REG_IRQ_ENABLE, 32'hF);
      env.job_on_case(frame_case, job, "plain quad job after the resets");
    endtask

    //-------------------------------------------------------------------------
    // stream_quad_window_end_sweep: odd window writes around the end of a job
    //-------------------------------------------------------------------------
    // Write the odd window with a set, the first access set up on edge setup_edge, and return
    // its wait states
    task automatic sweep_write(int unsigned setup_edge, bit extreme, string what,
                               output bit refused, output int unsigned waits,
                               output int unsigned transfer_edge);
      bit [31:0] rdata;
      bit error;
      @(negedge vif.clk);
      #READ_TIME;
      if (log.cycle > setup_edge)
        log.fail($sformatf(
                 "%s: odd window write aimed at edge %0d, now %0d", what, setup_edge, log.cycle));
      while (log.cycle < setup_edge) begin
        @(negedge vif.clk);
        #READ_TIME;
      end
      env.apb.access_now(1'b1, ODD_WINDOW_BASE, odd_word(0, extreme), 4'hF, 1'b0, rdata, refused,
                         transfer_edge, waits);
      if (refused) return;
      for (int i = 1; i < WINDOW_WORDS; i++) begin
        env.apb.write(ODD_WINDOW_BASE + 15'(4 * i), odd_word(i, extreme), error);
        if (error) log.fail($sformatf("%s: odd window write %0d refused", what, i));
      end
    endtask

    task automatic test_window_end_sweep();
      ngb_case frame_case = env.load_case("mixed_64x64");
      ngb_job_t job = new_quad_job(frame_case, 1'b0);
      bit extreme = 1'b0;
      int unsigned carried = 0;
      bring_up_both(job);
      if (odd_word(0, 1'b0) == odd_word(0, 1'b1))
        log.fail("odd word 0 is the same in both sets, so a refused write cannot show");
      measure_job(frame_case, job, "plain quad job to measure");
      for (int offset = -10; offset <= 1; offset++) begin
        int unsigned start_edge;
        int unsigned waits;
        int unsigned transfer_edge;
        bit refused;
        string what = $sformatf("odd window write %0d edges from DONE", offset);
        env.arm_job(frame_case, job);
        clear_events();
        start_at(log.cycle + 4, 1'b0, start_edge);
        // The first access cycle ends one edge after the setup phase
        sweep_write(start_edge + reference_length + offset - 1, !extreme, what, refused, waits,
                    transfer_edge);
        log.note($sformatf(
                 "%s: first access cycle ends at edge %0d, transfer at %0d, %0d wait states, %s",
                 what,
                 start_edge + reference_length + offset,
                 transfer_edge,
                 waits,
                 refused ? string'("refused") : string'("carried out")
                 ));
        if (offset < 0 && !refused)
          log.fail($sformatf("%s: carried out while the job was active", what));
        if (offset >= 0 && refused) log.fail($sformatf("%s: refused once the job had ended", what));
        if (refused && waits != 0)
          log.fail($sformatf("%s: refused after %0d wait states, expected none", what, waits));
        if (!refused && waits != WINDOW_WAITS)
          log.fail($sformatf(
                   "%s: carried out after %0d wait states, expected %0d", what, waits, WINDOW_WAITS
                   ));
        if (!refused) carried++;
        odd_reload_end(frame_case, job, IRQ_DONE, !refused, extreme, what);
        check_length(start_edge, what);
        env.expect_read(ODD_WINDOW_BASE, odd_word(0, extreme), {what, ": odd word 0"});
      end
      log.note($sformatf("%0d of 12 odd window writes carried out", carried));
    endtask

    //-------------------------------------------------------------------------
    // stream_quad_window_waits: wait states of kernel window accesses
    //-------------------------------------------------------------------------
    // Count the wait states of one access and check its data
    task automatic waits_access(bit odd, bit write, int unsigned index, bit chain,
                                ref int unsigned counts[string], input string state);
      bit [14:0] base = odd ? ODD_WINDOW_BASE : 15'(WINDOW_BASE);
      bit [14:0] address = base + 15'(4 * index);
      bit [31:0] word = odd ? odd_word(index, 1'b0) : even_word(index);
      string kind = $sformatf("%s %s", odd ? "odd" : "even", write ? "write" : "read");
      bit [31:0] rdata;
      bit error;
      int unsigned transfer_edge;
      int unsigned waits;
      // Write the inverted word, and restore it later by a second write
      bit [31:0] data = write ? ~word : 32'h0;
      @(negedge vif.clk);
      env.apb.access_now(write, address, data, 4'hF, chain, rdata, error, transfer_edge, waits);
      if (error) log.fail($sformatf("%s: %s of 0x%04h got PSLVERR", state, kind, address));
      if (!write && rdata != word)
        log.fail(
            $sformatf(
            "%s: %s of 0x%04h returned 0x%08h, expected 0x%08h", state, kind, address, rdata, word
            ));
      if (waits != WINDOW_WAITS)
        log.fail($sformatf(
                 "%s: %s of 0x%04h took %0d wait states, expected %0d",
                 state,
                 kind,
                 address,
                 waits,
                 WINDOW_WAITS
                 ));
      kind = $sformatf("%s, %0d", kind, waits);
      if (counts.exists(kind)) counts[kind]++;
      else counts[kind] = 1;
      if (!write) return;
      if (chain) end_chain();
      env.expect_read(address, ~word, {state, ": word after the write"});
      env.write(address, word);
    endtask

    function void report_counts(int unsigned counts[string], string state);
      foreach (counts[kind])
      log.note($sformatf("%s: %s wait states, %0d accesses", state, kind, counts[kind]));
    endfunction

    task automatic test_window_waits();
      ngb_case frame_case = env.load_case("mixed_64x64");
      ngb_job_t job = new_quad_job(frame_case, 1'b0);
      int unsigned indices[7] = '{0, 1, 2, 3, 801, 1234, WINDOW_WORDS - 1};
      int unsigned counts[string];
      bit accepted;
      bit denied;
      bring_up_both(job);

      log.note("accesses of both windows from idle");
      foreach (indices[i])
        for (int odd = 0; odd < 2; odd++)
          for (int write = 0; write < 2; write++) begin
            waits_access(odd, write, indices[i], 1'b0, counts, "idle");
            env.wait_cycles(3);
          end
      report_counts(counts, "idle");

      log.note("reads of both windows back to back");
      counts.delete();
      for (int i = 0; i < 16; i++)
        waits_access(i % 2, 1'b0, 400 + 3 * i, 1'b1, counts, "back to back");
      end_chain();
      report_counts(counts, "back to back");

      log.note("accesses of both windows in the denied state");
      counts.delete();
      leave_error_pending();
      q_request(accepted, denied, "ERROR pending");
      if (!denied) log.fail("request with ERROR pending not denied");
      for (int odd = 0; odd < 2; odd++)
        for (int write = 0; write < 2; write++)
          waits_access(odd, write, 77, 1'b0, counts, "denied");
      q_release("denied");
      report_counts(counts, "denied");
      env.write(REG_IRQ_STATUS, 32'hF);

      env.write(REG_IRQ_ENABLE, 32'hF);
      env.job_on_case(frame_case, job, "plain quad job after the window accesses");
    endtask
`endif

  endclass

endpackage
