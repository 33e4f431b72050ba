// Ningbo-GFB quad-mode collision tests
package ngb_tb_collide_quad_tests_pkg;
  import ngb_pkg::*;
  import ngb_tb_pkg::*;
  import ngb_tb_collide_tests_pkg::*;
  import ngb_tb_collide_blend_tests_pkg::*;

  class ngb_collide_quad_tests extends ngb_collide_blend_tests;
    // Odd shift of these tests. No odd byte of the extreme set saturates at it on their frames,
    // so an odd coefficient of -512 read as -512 instead of -511 changes some odd bytes.
    localparam int unsigned RELOAD_ODD_SHIFT = 16;
    // Coefficient 112 of an odd kernel, in word 9 at lane 4
    localparam int ODD_CENTRE_WORD = 9;
    localparam int ODD_CENTRE_LANE = 4;
    localparam int COEFFICIENTS_PER_WORD = 12;
    localparam int KERNEL_WORD_COUNT = 10;
    localparam int KERNEL_SET_COUNT = 40;
    // Refused addresses of the 15-bit map above the odd kernel window
    localparam bit [14:0] REFUSED_FIRST = 15'h5900;
    localparam bit [14:0] REFUSED_LAST = 15'h7FFC;
    // Counters read around a kernel load (CYCLES, LOAD_WAITS and ENABLES)
    localparam int COUNTER_COUNT = 21;
    localparam bit [3:0] CAUSE_KERNEL_READ = 4'd5;
    // Byte of the odd set whose read beat fails in collide_quad_kvalid_failed
    localparam int FAILING_BYTE = 3200;

    // Odd kernel sets, the test set and its extreme copy with every coefficient at -512 or 511
    byte unsigned odd_test_set[KERNEL_BYTES];
    byte unsigned odd_extreme_set[KERNEL_BYTES];

    function new(virtual ngb_tb_if vif);
      super.new(vif);
    endfunction

    // Tests of this class
    static function bit owns(string name);
      case (name)
        "collide_quad_reload", "stream_collide_quad_reload", "collide_quad_one_kernel",
            "stream_collide_quad_one_kernel", "collide_quad_refused",
            "stream_collide_quad_refused", "stream_collide_quad_window_request",
            "collide_quad_kvalid_failed":
        return 1'b1;
        default: return 1'b0;
      endcase
    endfunction

    // Load both kernel sets and keep the altered sets of the reload tests
    task automatic load_kernel_sets();
      if (!env.board.load_kernels({env.case_directory, "/kernels.hex"})) env.finish();
      if (!env.board.load_odd_kernels({env.case_directory, "/kernels_odd.hex"})) env.finish();
      first_set = env.board.kernels;
      negate_kernels();
      odd_test_set = env.board.odd_kernels;
      extreme_odd_kernels();
    endtask

    // Dispatch on +TEST
    task automatic run();
      fork
        env.run_clock();
        watch();
      join_none
      log.note($sformatf("test %s, seed %0d", test_name, seed));
      load_kernel_sets();
      env.cycle_limit = 4_000_000;
      held_writes = 1'b0;
      case (test_name)
        "collide_quad_reload", "stream_collide_quad_reload": test_reload();
        "collide_quad_one_kernel", "stream_collide_quad_one_kernel": test_one_kernel();
        "collide_quad_refused", "stream_collide_quad_refused": test_refused();
`ifndef NGB_STREAM
        // Run the tests of this build and fail those of the other
        "collide_quad_kvalid_failed": test_kvalid_failed();
        "stream_collide_quad_window_request": build_only("stream");
`else
        "stream_collide_quad_window_request": test_window_request();
        "collide_quad_kvalid_failed": build_only("memory");
`endif
        default: log.fail($sformatf("unknown quad collision test '%s'", test_name));
      endcase
      env.wait_cycles(10);
      env.finish();
    endtask

    //-------------------------------------------------------------------------
    // Helpers
    //-------------------------------------------------------------------------
    // Build the extreme odd set with -512 for a negative coefficient, 511 for a positive one and
    // -512 in every centre coefficient, which the block must take as 0
    function void extreme_odd_kernels();
      int unsigned minimum = 0;
      for (int word = 0; word < KERNEL_BYTES / 16; word++) begin
        bit [127:0] bits;
        bit centre_word = word % KERNEL_WORD_COUNT == ODD_CENTRE_WORD;
        int count = centre_word ? ODD_CENTRE_LANE + 1 : COEFFICIENTS_PER_WORD;
        for (int i = 0; i < 16; i++) bits[8*i+:8] = odd_test_set[16*word+i];
        for (int c = 0; c < count; c++) begin
          logic signed [9:0] value = bits[10*c+:10];
          if (centre_word && c == ODD_CENTRE_LANE) value = -10'sd512;
          else if (value < 0) value = -10'sd512;
          else if (value > 0) value = 10'sd511;
          if (value == -10'sd512) minimum++;
          bits[10*c+:10] = value;
        end
        for (int i = 0; i < 16; i++) odd_extreme_set[16*word+i] = bits[8*i+:8];
      end
      log.note($sformatf(
               "extreme odd set: %0d coefficients of -512, %0d of them in the centre",
               minimum,
               KERNEL_SET_COUNT
               ));
    endfunction

    function string set_name(bit extreme);
      return extreme ? "extreme odd set" : "test odd set";
    endfunction

    function string quad_mode_name(ngb_job_t job);
      return $sformatf("%s%s", job.blend ? "blend" : "plain",
                       job.quad ? string'(" quad") : string'(""));
    endfunction

    // A quad job on a case with the odd shift of these tests
    function ngb_job_t new_quad_job(ngb_case frame_case, bit blend);
      ngb_job_t job = env.default_job(frame_case.width, frame_case.height);
      job.blend = blend;
      job.quad = 1'b1;
      job.odd_shift = RELOAD_ODD_SHIFT;
      return job;
    endfunction

    // Bring both sets up with the write channel ready and every interrupt enabled
    task automatic bring_up_both(ngb_job_t job);
      env.bring_up_quad(job);
      env.backpressure(0);
      env.mode_written = 1'b1;
      env.write(REG_IRQ_ENABLE, 32'hF);
    endtask

    // Place an odd set in memory and arm the read slave for KLOAD_ODD
    function void arm_odd_reload(ngb_job_t job, bit extreme);
      if (extreme) env.place_kernels(odd_extreme_set, job.odd_kernel_base);
      else env.place_kernels(odd_test_set, job.odd_kernel_base);
      env.reader.set_odd_kernels(job.odd_kernel_base);
    endfunction

    function bit [31:0] odd_word(int unsigned index, bit extreme);
      bit [31:0] word;
      for (int b = 0; b < 4; b++)
      word[8*b+:8] = extreme ? odd_extreme_set[4*index+b] : odd_test_set[4*index+b];
      return word;
    endfunction

    // Write the odd window with a set, the first access set up on edge setup_edge
    task automatic odd_window_at(int unsigned setup_edge, bit extreme, string what,
                                 output bit refused);
      if (extreme)
        window_set_at(setup_edge, ODD_WINDOW_BASE, odd_extreme_set, "odd window", what, refused);
      else window_set_at(setup_edge, ODD_WINDOW_BASE, odd_test_set, "odd window", what, refused);
    endtask

    // Reload the odd set on an edge by KLOAD_ODD, or by odd window writes in the stream build
    task automatic odd_reload_at(ngb_job_t job, int unsigned target, bit extreme, string what,
                                 output bit accepted);
      bit refused;
`ifdef NGB_STREAM
      odd_window_at(target - 1, extreme, what, refused);
`else
      bit [31:0] rdata;
      int unsigned kload_edge;
      arm_odd_reload(job, extreme);
      env.apb.access_at(1'b1, REG_CTRL, CMD_KLOAD_ODD, 4'hF, target, 1'b0, rdata, refused,
                        kload_edge);
      log.note($sformatf("%s: KLOAD_ODD at edge %0d, PSLVERR %0d", what, kload_edge, refused));
`endif
      accepted = !refused;
    endtask

    // Finish the job and the reload, check the job on the set it started with, then run the
    // next job on the set now in the SRAM
    task automatic odd_reload_end(ngb_case frame_case, ngb_job_t job, bit [31:0] job_status,
                                  bit accepted, ref bit extreme, input string what);
      check_reload_status(job, job_status, accepted, 1'b1, KVALID_EVEN | KVALID_ODD, what);
      env.board.odd_kernels = extreme ? odd_extreme_set : odd_test_set;
      void'(env.board.predict(frame_case, job));
      if (job_status == IRQ_DONE) env.check_done(job, what);
      else env.check_partial(job, what);
      if (accepted) extreme = !extreme;
      env.board.odd_kernels = extreme ? odd_extreme_set : odd_test_set;
      next_job(frame_case, job, $sformatf(
               "%s: next %s job on the %s", what, quad_mode_name(job), set_name(extreme)));
    endtask

    // Turn the sweeps of the blend tests to the odd set
    virtual task automatic sweep_reload_at(ngb_job_t job, int unsigned target, bit second,
                                           string what, output bit accepted);
      odd_reload_at(job, target, second, what, accepted);
    endtask

    virtual task automatic sweep_reload_end(ngb_case frame_case, ngb_job_t job,
                                            bit [31:0] job_status, bit accepted, ref bit second,
                                            input string what);
      odd_reload_end(frame_case, job, job_status, accepted, second, what);
    endtask

    virtual function string sweep_name(bit command);
`ifdef NGB_STREAM
      return command ? "odd window write" : "odd reload";
`else
      return command ? "KLOAD_ODD" : "odd reload";
`endif
    endfunction

    // Read every counter
    task automatic read_counters(output bit [31:0] values[COUNTER_COUNT]);
      for (int i = 0; i < 8; i++) env.read(REG_CYCLES + 14'(4 * i), values[i]);
      env.read(REG_LOAD_WAITS, values[8]);
      for (int i = 0; i < 12; i++) env.read(REG_ENABLES + 14'(4 * i), values[9+i]);
    endtask

    //-------------------------------------------------------------------------
    // collide_quad_reload: odd kernels reloaded as a quad job ends
    //-------------------------------------------------------------------------
    // Reload the odd set around the DONE edge of a quad job, then on its ABORTED edge. A short
    // sweep aims at the DONE edge alone, to keep the run short.
    task automatic reload_sweep(ngb_case frame_case, ngb_job_t job, bit short_sweep,
                                ref bit extreme);
      int unsigned abort_delays[$];
      int first_offset;
      int last_offset;
      int offset_step;
      string head = {quad_mode_name(job), ", "};
      if (!short_sweep) abort_delays = '{40};
      measure_job(frame_case, job, $sformatf("%s job to measure", quad_mode_name(job)));
`ifdef NGB_STREAM
      first_offset = short_sweep ? 1 : -10;
      last_offset  = 1;
      offset_step  = 11;
`else
      first_offset = short_sweep ? 0 : -1;
      last_offset  = short_sweep ? 0 : 1;
      offset_step  = 1;
`endif
      reload_done_sweep(frame_case, job, head, first_offset, last_offset, offset_step, 1'b0,
                        extreme);
      reload_abort_sweep(frame_case, job, head, abort_delays, extreme);
    endtask

    task automatic test_reload();
      ngb_case frame_case = env.load_case("mixed_64x64");
      ngb_job_t job = new_quad_job(frame_case, 1'b0);
      bit extreme = 1'b0;
      bring_up_both(job);
      log.note("odd kernels reloaded around the DONE and ABORTED edges of a plain quad job");
      reload_sweep(frame_case, job, 1'b0, extreme);
      log.note("odd kernels reloaded on the DONE edge of a blend quad job");
      job.blend = 1'b1;
      reload_sweep(frame_case, job, 1'b1, extreme);
`ifndef NGB_STREAM
      begin
        bit [31:0] counters_before[COUNTER_COUNT];
        bit [31:0] counters_after [COUNTER_COUNT];
        log.note("KLOAD_ODD after a quad job neither clears nor advances the counters");
        read_counters(counters_before);
        arm_odd_reload(job, !extreme);
        env.write(REG_CTRL, CMD_KLOAD_ODD);
        // Write the quad registers of the next job during the load
        job.blend = 1'b0;
        job.odd_shift = RELOAD_ODD_SHIFT - 2;
        job.odd_base = job.odd_base + 32'h0001_0000;
        env.write(REG_MODE, MODE_QUAD);
        env.write(REG_ODD_BASE, job.odd_base);
        env.write(REG_ODD_SHIFT, job.odd_shift);
        env.expect_read(REG_STATUS, STATUS_KLOAD_BUSY, "STATUS after the register writes",
                        STATUS_KLOAD_BUSY);
        env.wait_irq(20000, "KLOAD_ODD after the job");
        env.expect_irq_status(IRQ_KLOAD_DONE, "KLOAD_ODD after the job");
        read_counters(counters_after);
        foreach (counters_before[i])
        if (counters_after[i] != counters_before[i])
          log.fail($sformatf(
                   "counter %0d is %0d after KLOAD_ODD, %0d before it",
                   i,
                   counters_after[i],
                   counters_before[i]
                   ));
        if (counters_before[0] == 0) log.fail("the job cycle counter is 0 after a quad job");
        extreme = !extreme;
        env.board.odd_kernels = extreme ? odd_extreme_set : odd_test_set;
        next_job(
            frame_case, job, {
            "plain quad job with the registers written during KLOAD_ODD, on the ", set_name(extreme)
            });
      end

      begin
        int unsigned outstanding;
        log.note("reset in the middle of KLOAD_ODD clears both KVALID bits");
        arm_odd_reload(job, !extreme);
        env.write(REG_CTRL, CMD_KLOAD_ODD);
        env.wait_cycles(300);
        outstanding = env.reader.bursts.size();
        log.note($sformatf(
                 "reset with %0d odd kernel read bursts outstanding, %0d bytes unread",
                 outstanding,
                 env.reader.unread_odd_kernel_bytes()
                 ));
        if (env.reader.unread_odd_kernel_bytes() == 0)
          log.fail("KLOAD_ODD had read every byte before the reset");
        env.reset(8);
        env.expect_read(REG_STATUS, 0, "STATUS after a reset in KLOAD_ODD");
        env.expect_read(REG_KVALID, 0, "KVALID after a reset in KLOAD_ODD");
        env.expect_read(REG_ODD_KERNEL_BASE, 0, "ODD_KERNEL_BASE after a reset in KLOAD_ODD");
        env.expect_read(REG_IRQ_STATUS, 0, "IRQ_STATUS after a reset in KLOAD_ODD");
        env.load_kernels(job, env.board.kernels);
        env.load_odd_kernels(job, env.board.odd_kernels);
        env.write(REG_IRQ_ENABLE, 32'hF);
        env.job_on_case(frame_case, job, {
                        "plain quad job after the reset, on the ", set_name(extreme)});
      end
`endif
    endtask

    //-------------------------------------------------------------------------
    // collide_quad_one_kernel: one kernel through jobs of every mode and kernel reloads
    //-------------------------------------------------------------------------
    // Count the distinct kernels of the foreground blocks of the last prediction
    function int unsigned kernel_count(ngb_job_t job);
      bit seen[int];
      for (int b = 0; b < (job.width / 16) * (job.height / 16); b++)
      if (env.board.records[b][7]) seen[int'(env.board.records[b][6:0])] = 1'b1;
      return seen.size();
    endfunction

    // Reload one set between jobs by KLOAD or KLOAD_ODD, or by a window in the stream build
    task automatic reload_between(ngb_job_t job, bit odd, bit second, string what);
      log.note($sformatf("%s: reload the %s set", what, odd ? string'("odd") : string'("even")));
      if (odd) begin
        env.board.odd_kernels = second ? odd_extreme_set : odd_test_set;
        env.load_odd_kernels(job, env.board.odd_kernels);
      end else begin
        env.board.kernels = second ? second_set : first_set;
        env.load_kernels(job, env.board.kernels);
      end
      env.expect_read(REG_KVALID, KVALID_EVEN | KVALID_ODD, {what, ": KVALID"});
    endtask

    task automatic test_one_kernel();
      ngb_case  frame_case = env.load_case("stripes_000_64x64");
      ngb_job_t job = new_quad_job(frame_case, 1'b0);
      // Each step gives the mode of its job and the set reloaded after it, if any
      typedef struct {
        bit blend;
        bit quad;
        bit reload;
        bit odd;
        bit second;
      } step_t;
      step_t steps[$] = '{
          '{1'b0, 1'b1, 1'b1, 1'b1, 1'b1},
          '{1'b0, 1'b1, 1'b0, 1'b0, 1'b0},
          '{1'b0, 1'b0, 1'b1, 1'b1, 1'b0},
          '{1'b0, 1'b1, 1'b1, 1'b1, 1'b1},
          '{1'b1, 1'b1, 1'b0, 1'b0, 1'b0},
          '{1'b1, 1'b0, 1'b1, 1'b1, 1'b0},
          '{1'b1, 1'b1, 1'b1, 1'b0, 1'b1},
          '{1'b1, 1'b1, 1'b0, 1'b0, 1'b0}
      };
      int unsigned kernels;
      bring_up_both(job);
      void'(env.board.predict(frame_case, job));
      kernels = kernel_count(job);
      log.note($sformatf(
               "%s: %0d foreground blocks, %0d distinct kernels",
               frame_case.name,
               env.board.foreground_blocks(),
               kernels
               ));
      if (kernels != 1)
        log.fail($sformatf(
                 "%s needs one kernel in every foreground block for this test, it has %0d",
                 frame_case.name,
                 kernels
                 ));
      foreach (steps[i]) begin
        string what = $sformatf("job %0d", i + 1);
        job.blend = steps[i].blend;
        job.quad  = steps[i].quad;
        env.job_on_case(frame_case, job, {what, ", ", quad_mode_name(job)});
        if (steps[i].reload) reload_between(job, steps[i].odd, steps[i].second, what);
      end
    endtask

    //-------------------------------------------------------------------------
    // collide_quad_refused: windows and the refused range in every state
    //-------------------------------------------------------------------------
    // An access that must get PSLVERR without a wait state
    task automatic refused_now(bit write, bit [14:0] address, string what);
      bit [31:0] rdata;
      bit error;
      int unsigned transfer_edge;
      int unsigned waits;
      @(negedge vif.clk);
      env.apb.access_now(write, address, 32'hDEAD_BEEF, 4'hF, 1'b0, rdata, error, transfer_edge,
                         waits);
      if (!error)
        log.fail($sformatf("%s: %s of 0x%04h not refused", what, write ? "write" : "read", address
                 ));
      if (waits != 0)
        log.fail($sformatf(
                 "%s: refused %s of 0x%04h took %0d wait states",
                 what,
                 write ? "write" : "read",
                 address,
                 waits
                 ));
    endtask

    // Access the refused range, and both windows when asked
    task automatic refused_round(int unsigned index, bit windows, string what);
      bit [14:0] range = REFUSED_FIRST + 15'(4 * ((index * 613) % 2560));
      refused_now(1'b1, REFUSED_FIRST, what);
      refused_now(1'b0, REFUSED_LAST, what);
      refused_now(1'b1, range, what);
      refused_now(1'b0, range, what);
      if (!windows) return;
      refused_now(1'b1, ODD_WINDOW_BASE + 15'(4 * index), what);
      refused_now(1'b0, ODD_WINDOW_BASE + 15'(4 * index), what);
      refused_now(1'b1, 15'(WINDOW_BASE) + 15'(4 * index), what);
      refused_now(1'b0, 15'(WINDOW_BASE) + 15'(4 * index), what);
    endtask

    // Check sampled words of both sets through the windows
    task automatic check_window_words(string what);
`ifdef NGB_STREAM
      for (int i = 0; i < KERNEL_BYTES / 4; i += 101) begin
        env.expect_read(ODD_WINDOW_BASE + 15'(4 * i), odd_word(i, 1'b0), $sformatf(
                        "%s, odd word %0d", what, i));
        env.expect_read(WINDOW_BASE + 14'(4 * i), set_word(i, 1'b0), $sformatf(
                        "%s, even word %0d", what, i));
      end
`endif
    endtask

    // Refuse accesses in every phase of a job
    task automatic refused_in_job(ngb_case frame_case, ngb_job_t job);
      phase_e phases[7] = '{
          PHASE_FILL,
          PHASE_PASS1,
          PHASE_FIELD,
          PHASE_PASS2,
          PHASE_FILLIN,
          PHASE_PASS3,
          PHASE_DRAIN
      };
      string what = $sformatf("%s job", quad_mode_name(job));
      int unsigned seen = 0;
      void'(env.board.predict(frame_case, job));
      env.arm_job(frame_case, job);
      env.write_job(job);
      env.write(REG_CTRL, CMD_START);
      foreach (phases[i]) begin
        bit reached;
        env.wait_phase(phases[i], env.job_bound(job), reached);
        if (!reached) begin
          log.note($sformatf("%s: phase %0d not seen in STATUS", what, phases[i]));
          continue;
        end
        seen++;
        refused_round(i * 229 + 7, 1'b1, $sformatf("%s, phase %0d", what, phases[i]));
      end
      log.note($sformatf("%s: accesses refused in %0d phases", what, seen));
      if (seen < 3) log.fail($sformatf("%s: fewer than 3 phases reached", what));
      env.wait_irq(env.job_bound(job), what);
      env.expect_irq_status(IRQ_DONE, what);
      env.check_done(job, what);
      env.expect_read(REG_KVALID, KVALID_EVEN | KVALID_ODD, {what, ": KVALID"});
      check_window_words({"after the ", what});
    endtask

    task automatic test_refused();
      ngb_case frame_case = env.load_case("mixed_64x64");
      ngb_job_t job = new_quad_job(frame_case, 1'b0);
      bit accepted;
      bit denied;
      bring_up_both(job);
      env.backpressure(1);

      log.note("idle: the refused range, and both windows in the memory build");
`ifdef NGB_STREAM
      refused_round(11, 1'b0, "idle");
`else
      refused_round(11, 1'b1, "idle");
`endif

      log.note("the windows and the refused range in every phase of jobs with QUAD clear and set");
      job.quad = 1'b0;
      refused_in_job(frame_case, job);
      job.blend = 1'b1;
      job.quad  = 1'b1;
      refused_in_job(frame_case, job);

`ifndef NGB_STREAM
      log.note("the windows and the refused range during KLOAD_ODD");
      arm_odd_reload(job, 1'b0);
      env.write(REG_CTRL, CMD_KLOAD_ODD);
      for (int i = 0; i < 3; i++)
      refused_round(40 * i + 3, 1'b1, $sformatf("KLOAD_ODD, round %0d", i));
      env.wait_irq(20000, "KLOAD_ODD");
      env.expect_irq_status(IRQ_KLOAD_DONE, "KLOAD_ODD");
      env.expect_read(REG_KVALID, KVALID_EVEN | KVALID_ODD, "KVALID after KLOAD_ODD");
`else
      begin
        bit error;
        int unsigned qactive_cycles = 0;
        log.note("QACTIVE rises for an odd window access from idle");
        // Let QACTIVE of the window reads above fall, since it is driven from a flop
        env.wait_cycles(4);
        if (vif.qactive) log.fail("QACTIVE high while idle");
        fork
          env.apb.write(ODD_WINDOW_BASE + 15'(4 * 555), odd_word(555, 1'b0), error);
          for (int c = 0; c < 30; c++) begin
            @(negedge vif.clk);
            #READ_TIME;
            if (vif.qactive) qactive_cycles++;
          end
        join
        log.note($sformatf("QACTIVE high for %0d cycles around an odd window write", qactive_cycles
                 ));
        if (error) log.fail("odd window write from idle got PSLVERR");
        if (qactive_cycles == 0) log.fail("QACTIVE stayed low through an odd window access");
      end
`endif

      log.note("the windows and the refused range in the stopped state");
      q_request(accepted, denied, "idle");
      if (!accepted) log.fail("idle: request not accepted");
      refused_round(1599, 1'b1, "stopped");
      q_release("stopped");

      log.note("the refused range in the denied state");
      leave_error_pending();
      q_request(accepted, denied, "ERROR pending");
      if (!denied) log.fail("request with ERROR pending not denied");
      refused_round(800, 1'b0, "denied");
      q_release("denied");
      env.write(REG_IRQ_STATUS, 32'hF);
      env.write(REG_ERR_CAUSE, 0);
      check_window_words("after the stopped and denied states");
      env.write(REG_IRQ_ENABLE, 32'hF);
      job.blend = 1'b0;
      env.job_on_case(frame_case, job, "plain quad job after the refused accesses");
    endtask

`ifndef NGB_STREAM
    //-------------------------------------------------------------------------
    // collide_quad_kvalid_failed: a KVALID write on the end edge of a failed KLOAD_ODD
    //-------------------------------------------------------------------------
    // Start a KLOAD_ODD that fails, and write KVALID at an offset from its measured end edge
    // unless the offset is outside -1 to 1. Return the edges from KLOAD_ODD to the end.
    task automatic failed_load(ngb_job_t job, int offset, bit [31:0] value, int unsigned measured,
                               output int unsigned length);
      bit [31:0] rdata;
      bit refused;
      bit [31:0] status;
      bit [31:0] expected;
      int unsigned kload_edge;
      int unsigned kvalid_edge;
      string what = $sformatf(
          "KVALID write of %0d %0d edges from the end of a failed KLOAD_ODD", value, offset
      );
      bit aimed = offset >= -1 && offset <= 1;
      env.write(REG_KVALID, KVALID_EVEN | KVALID_ODD);
      arm_odd_reload(job, 1'b0);
      clear_events();
      env.apb.access_at(1'b1, REG_CTRL, CMD_KLOAD_ODD, 4'hF, log.cycle + 4, 1'b0, rdata, refused,
                        kload_edge);
      if (refused) log.fail({what, ": KLOAD_ODD refused"});
      if (aimed) begin
        env.apb.access_at(1'b1, REG_KVALID, value, 4'hF, kload_edge + measured + offset, 1'b0,
                          rdata, refused, kvalid_edge);
        if (offset < 0 && !refused) log.fail({what, ": accepted while the load ran"});
        if (offset >= 0 && refused) log.fail({what, ": refused once the load had ended"});
      end
      env.wait_irq(40000, what);
      // Read the end edge after an APB access, once the port monitor has stamped it
      env.read(REG_IRQ_STATUS, status);
      length = status_edge() - kload_edge;
      env.write(REG_IRQ_STATUS, status);
      if (status != (IRQ_ERROR | IRQ_KLOAD_DONE))
        log.fail($sformatf("%s: IRQ_STATUS 0x%0h, expected ERROR and KLOAD_DONE", what, status));
      env.read(REG_ERR_CAUSE, rdata);
      if (rdata[3:0] != CAUSE_KERNEL_READ)
        log.fail($sformatf("%s: ERR_CAUSE 0x%0h, expected KERNEL_READ", what, rdata));
      env.write(REG_ERR_CAUSE, 0);
      // A refused write changes nothing, and one on or after the end sets both bits as written
      expected = aimed && offset >= 0 ? value : KVALID_EVEN;
      env.expect_read(REG_KVALID, expected, {what, ": KVALID"});
      if (aimed && length != measured)
        log.fail($sformatf(
                 "%s: the load ended %0d edges after KLOAD_ODD, %0d when measured",
                 what,
                 length,
                 measured
                 ));
    endtask

    task automatic test_kvalid_failed();
      ngb_case frame_case = env.load_case("mixed_64x64");
      ngb_job_t job = new_quad_job(frame_case, 1'b0);
      ngb_error_range_t range;
      int unsigned measured;
      int unsigned length;
      bit [31:0] values[2] = '{KVALID_EVEN | KVALID_ODD, 0};
      bring_up_both(job);
      env.reader.latency_min = 4;
      env.reader.latency_max = 4;
      range.low = job.odd_kernel_base + FAILING_BYTE;
      range.high = range.low + 7;
      range.resp = AXI_RESP_SLVERR;
      env.reader.error_ranges.push_back(range);

      log.note("measure a KLOAD_ODD that fails on one beat");
      failed_load(job, 99, 0, 0, measured);
      log.note($sformatf("the failed load ends %0d edges after KLOAD_ODD", measured));
      foreach (values[v])
        for (int offset = -1; offset <= 1; offset++)
          failed_load(job, offset, values[v], measured, length);

      log.note("reload the odd set and run a quad job");
      env.reader.error_ranges.delete();
      env.reader.latency_min = 1;
      env.reader.latency_max = 1;
      // Mark the even set valid again, since the last write cleared both bits
      env.write(REG_KVALID, KVALID_EVEN);
      env.load_odd_kernels(job, env.board.odd_kernels);
      env.job_on_case(frame_case, job, "plain quad job after the failed loads");
    endtask
`endif

`ifdef NGB_STREAM
    //-------------------------------------------------------------------------
    // stream_collide_quad_window_request: a Q-channel request against an odd window access
    //-------------------------------------------------------------------------
    // Write an odd window word while a request falls offset cycles after the fork. A request
    // decided up to the edge that ends the setup phase must be accepted and the write refused,
    // one decided in the access phase denied and the write carried out, and one decided after
    // the transfer accepted with the write carried out.
    task automatic window_race(int offset, int unsigned index, output bit early, output bit during);
      bit [31:0] rdata;
      bit [31:0] data = ~odd_word(index, 1'b0);
      bit refused;
      int unsigned setup_edge = 0;
      int unsigned transfer_edge;
      int unsigned waits;
      int unsigned answer_edge;
      bit accepted;
      bit denied;
      string what = $sformatf("request lowered %0d cycles after the fork", offset);
      fork
        begin
          repeat (4) @(negedge vif.clk);
          #READ_TIME;
          setup_edge = log.cycle;
          env.apb.access_now(1'b1, ODD_WINDOW_BASE + 15'(4 * index), data, 4'hF, 1'b0, rdata,
                             refused, transfer_edge, waits);
        end
        env.q_request_after(offset, 60, accepted, denied, answer_edge);
      join
      log.note($sformatf(
               "%s: decided at edge %0d, setup phase ends at %0d, transfer at %0d with %0d wait states, write %s, request %s",
               what,
               answer_edge,
               setup_edge,
               transfer_edge,
               waits,
               refused ? string'("refused") : string'("carried out"),
               accepted ? string'("accepted") : denied ? string'("denied") : string'("unanswered")
               ));
      early  = answer_edge <= setup_edge;
      during = answer_edge > setup_edge && answer_edge <= transfer_edge;
      if (!accepted && !denied) log.fail($sformatf("%s: request unanswered", what));
      else if (early && !(accepted && refused))
        log.fail(
            $sformatf(
            "%s: decided before the access phase, expected it accepted and the write refused", what
            ));
      else if (during && !(denied && !refused))
        log.fail(
            $sformatf(
            "%s: decided in the access phase, expected it denied and the write carried out", what));
      else if (!early && !during && !(accepted && !refused))
        log.fail(
            $sformatf(
            "%s: decided after the transfer, expected it accepted and the write carried out", what
            ));
      q_release(what);
      env.expect_read(ODD_WINDOW_BASE + 15'(4 * index), refused ? odd_word(index, 1'b0) : data, {
                      what, ": odd window word"});
      env.write(ODD_WINDOW_BASE + 15'(4 * index), odd_word(index, 1'b0));
    endtask

    task automatic test_window_request();
      ngb_case frame_case = env.load_case("mixed_64x64");
      ngb_job_t job = new_quad_job(frame_case, 1'b0);
      int unsigned early_count = 0;
      int unsigned during_count = 0;
      bring_up_both(job);
      log.note("Q-channel requests decided around an odd window write");
      for (int offset = 0; offset < 12; offset++) begin
        bit early;
        bit during;
        window_race(offset, 37 * offset + 5, early, during);
        if (early) early_count++;
        if (during) during_count++;
      end
      log.note($sformatf(
               "%0d requests decided before the access phase, %0d in it", early_count, during_count
               ));
      if (early_count == 0 || during_count == 0)
        log.fail("the sweep did not decide a request both before and in the access phase");
      env.expect_read(REG_KVALID, KVALID_EVEN | KVALID_ODD, "KVALID after the sweep");
      env.job_on_case(frame_case, job, "plain quad job after the sweep");
    endtask
`endif

  endclass

endpackage
