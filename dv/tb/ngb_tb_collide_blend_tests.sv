// Ningbo-GFB blend-mode collision tests
package ngb_tb_collide_blend_tests_pkg;
  import ngb_pkg::*;
  import ngb_tb_pkg::*;
  import ngb_tb_collide_tests_pkg::*;

  class ngb_collide_blend_tests extends ngb_collide_tests;
    // STATUS.PHASE codes of the specification
    localparam int CODE_IDLE = 0;
    localparam int CODE_PASS1 = 3;
    localparam int CODE_PASS2 = 5;
    localparam int CODE_PASS3 = 7;
    localparam int CODE_ABORT_DRAIN = 9;
    localparam int PHASE_CODES = 16;
    // Edges kept free before the measured end of a job, longer than one round of accesses
    localparam int ACCESS_MARGIN = 80;
    // Edges that the write channel stays shut after a wait for a coefficient file, longer than
    // any run of such waits
    localparam int unsigned SHUT_AFTER = 200;
    // Edges from the shut to the first counted wait that stop the strip on the waiting column
    // of waits_case in the present design
    localparam int unsigned FIRST_LEAD = 745;
    localparam bit [13:0] REG_TREE_ENABLES = REG_ENABLES + 14'h028;

    // Kernel sets, the second with every coefficient negated
    byte unsigned first_set[KERNEL_BYTES];
    byte unsigned second_set[KERNEL_BYTES];
    byte unsigned plain_image[MAX_PIXELS];

    // LOAD_WAITS read at each edge after START of the reference job, and its figures
    int unsigned trace[int];
    int unsigned reference_waits;
    int unsigned reference_pass3;
    int unsigned reference_length;
    int unsigned pass3_offset;
    int unsigned job_waits;
    int unsigned trace_end;

    // Write channel held back by the pattern of the seed, and the W beat edges of the measured job
    bit held_writes;
    int unsigned reference_beats[$];

    // First counted wait of the measured job, LOAD_WAITS before it and the tree enable count in it
    int unsigned rise_edge;
    int unsigned level;
    int unsigned plateau;

    function new(virtual ngb_tb_if vif);
      super.new(vif);
    endfunction

    // Tests of this class
    static function bit owns(string name);
      case (name)
        "collide_mode_start", "stream_collide_mode_start", "collide_mode_end",
            "collide_load_waits", "collide_kernels_pass3",
            "stream_collide_kernels_pass3", "collide_kernels_reload",
            "stream_collide_kernels_reload", "collide_qchannel_blend",
            "stream_collide_qchannel_blend", "collide_mode_end_backpressure",
            "collide_load_waits_backpressure", "collide_kernels_pass3_backpressure",
            "stream_collide_kernels_pass3_backpressure", "collide_qchannel_blend_backpressure",
            "stream_collide_qchannel_blend_backpressure", "collide_mode_start_backpressure",
            "stream_collide_mode_start_backpressure", "stream_collide_mode_end_backpressure",
            "stream_collide_load_waits_backpressure", "collide_kernels_reload_backpressure",
            "stream_collide_kernels_reload_backpressure", "collide_load_waits_write_space":
        return 1'b1;
        default: return 1'b0;
      endcase
    endfunction

    // Dispatch on +TEST. A name ending in _backpressure runs its test with the write channel
    // held back.
    task automatic run();
      string suffix = "_backpressure";
      string base = test_name;
      fork
        env.run_clock();
        watch();
      join_none
      log.note($sformatf("test %s, seed %0d", test_name, seed));
      if (!env.board.load_kernels({env.case_directory, "/kernels.hex"})) env.finish();
      first_set = env.board.kernels;
      negate_kernels();
      env.cycle_limit = 6_000_000;
      held_writes = 1'b0;
      if (test_name.len() > suffix.len() && test_name.substr(
              test_name.len() - suffix.len(), test_name.len() - 1
          ) == suffix) begin
        held_writes = 1'b1;
        base = test_name.substr(0, test_name.len() - suffix.len() - 1);
      end
      case (base)
        "collide_mode_start", "stream_collide_mode_start": test_mode_start();
        "collide_mode_end", "stream_collide_mode_end": test_mode_end();
        "collide_load_waits", "stream_collide_load_waits": begin
          if (held_writes) test_load_waits_held();
          else test_load_waits();
        end
        "collide_load_waits_write_space": test_load_waits_write_space();
        "collide_kernels_pass3", "stream_collide_kernels_pass3": test_kernels_pass3();
        "collide_kernels_reload", "stream_collide_kernels_reload": test_kernels_reload();
        "collide_qchannel_blend", "stream_collide_qchannel_blend": test_qchannel_blend();
        default: log.fail($sformatf("unknown blend collision test '%s'", test_name));
      endcase
      env.wait_cycles(10);
      env.finish();
    endtask

    //-------------------------------------------------------------------------
    // Helpers
    //-------------------------------------------------------------------------
    function string mode_name(bit blend);
      return blend ? "blend" : "plain";
    endfunction

    // Negate every coefficient of the first set into the second
    function void negate_kernels();
      for (int word = 0; word < KERNEL_BYTES / 16; word++) begin
        bit [127:0] bits;
        for (int i = 0; i < 16; i++) bits[8*i+:8] = first_set[16*word+i];
        for (int c = 0; c < 12; c++) begin
          logic signed [9:0] value = bits[10*c+:10];
          bits[10*c+:10] = value == -512 ? 10'sd511 : -value;
        end
        for (int i = 0; i < 16; i++) second_set[16*word+i] = bits[8*i+:8];
      end
    endfunction

    // Rows 16 to 79 and columns 64 to 175 of mixed_rows_256x112. Its blend job waits for
    // coefficient loads 24 times in 4 runs, as the whole frame does, in a quarter of the cycles.
    function ngb_case waits_case();
      ngb_case source = env.load_case("mixed_rows_256x112");
      ngb_case frame_case = new();
      frame_case.name   = "mixed_rows_256x112 rows 16 to 79, columns 64 to 175";
      frame_case.width  = 112;
      frame_case.height = 64;
      for (int unsigned y = 0; y < frame_case.height; y++)
      for (int unsigned x = 0; x < frame_case.width; x++)
      frame_case.frame[y*frame_case.width+x] = source.frame[(16+y)*source.width+64+x];
      return frame_case;
    endfunction

    // Check that the two modes give different images, or a wrong mode would pass unseen
    function void check_modes_differ(ngb_case frame_case, ngb_job_t job);
      ngb_job_t other = job;
      int unsigned differ = 0;
      other.blend = 1'b0;
      void'(env.board.predict(frame_case, other));
      plain_image = env.board.image;
      other.blend = 1'b1;
      void'(env.board.predict(frame_case, other));
      for (int unsigned i = 0; i < job.width * job.height; i++)
      if (plain_image[i] != env.board.image[i]) differ++;
      log.note($sformatf(
               "%s: %0d pixels differ between plain and blend mode", frame_case.name, differ));
      if (differ == 0)
        log.fail($sformatf(
                 "%s gives one image in both modes, so the mode checks cannot run", frame_case.name
                 ));
    endfunction

    // Wait for the end of a job and check its status and its bytes in the mode of job.blend
    task automatic finish_job(ngb_case frame_case, ngb_job_t job, bit [31:0] expected, string what);
      bit [31:0] status;
      env.wait_irq(env.job_bound(job), what);
      env.wait_idle(env.job_bound(job), what);
      env.read(REG_IRQ_STATUS, status);
      env.write(REG_IRQ_STATUS, status);
      if (status != expected)
        log.fail($sformatf("%s: IRQ_STATUS 0x%0h, expected 0x%0h", what, status, expected));
      void'(env.board.predict(frame_case, job));
      if (expected == IRQ_DONE) env.check_done(job, what);
      else env.check_partial(job, what);
    endtask

    // Start a job with the registers as they are and check it in the mode of job.blend
    task automatic next_job(ngb_case frame_case, ngb_job_t job, string what);
      env.arm_job(frame_case, job);
      env.write(REG_CTRL, CMD_START);
      finish_job(frame_case, job, IRQ_DONE, what);
    endtask

    // Idle the bus after the transfer edge of a chained access
    task automatic end_chain();
      @(negedge vif.clk);
      env.apb.idle();
    endtask

    // Start a job on a placed edge, return that edge
    task automatic start_at(int unsigned target, bit chain, output int unsigned start_edge);
      bit error;
      bit [31:0] rdata;
      env.apb.access_at(1'b1, REG_CTRL, CMD_START, 4'hF, target, chain, rdata, error, start_edge);
      if (error) log.fail($sformatf("START at edge %0d got PSLVERR", target));
    endtask

    // Place ABORT on an edge and stop the bus models from taking bursts issued after it
    task automatic abort_at(int unsigned target, bit chain, output int unsigned abort_edge);
      bit error;
      bit [31:0] rdata;
      env.apb.access_at(1'b1, REG_CTRL, CMD_ABORT, 4'hF, target, chain, rdata, error, abort_edge);
      if (error) log.fail($sformatf("ABORT at edge %0d got PSLVERR", target));
      env.writer.stop_cycle = abort_edge + 4;
      env.reader.stop_cycle = abort_edge + 4;
    endtask

    // Poll STATUS until pass 3, return the edge of the read that first showed it
    task automatic wait_pass3(int unsigned bound, string what, output int unsigned seen_edge);
      bit error;
      bit [31:0] status;
      int unsigned start = log.cycle;
      seen_edge = 0;
      while (log.cycle - start < bound) begin
        env.apb.access_at(1'b0, REG_STATUS, 0, 4'h0, 0, 1'b0, status, error, seen_edge);
        if (status[7:4] == CODE_PASS3) return;
        if (status[0] == 1'b0 || status[7:4] > CODE_PASS3) break;
      end
      log.fail($sformatf("%s: pass 3 not seen in STATUS", what));
      seen_edge = 0;
    endtask

    // Bring the block up with the write channel ready and every interrupt enabled, then
    // measure one blend job of the frame
    task automatic bring_up_blend(ngb_case frame_case, inout ngb_job_t job, input string what);
      env.bring_up(job);
      env.backpressure(0);
      env.mode_written = 1'b1;
      env.write(REG_IRQ_ENABLE, 32'hF);
      job.blend = 1'b1;
      measure_job(frame_case, job, what);
      if (held_writes) hold_writes(frame_case, job, what);
    endtask

    // Measure the job again with the write channel held back by the pattern of the seed, and
    // check that the pattern reached pass 3
    task automatic hold_writes(ngb_case frame_case, ngb_job_t job, string what);
      int unsigned ready_pass3 = reference_pass3;
      int unsigned ready_length = reference_length;
      int unsigned held_before = env.writer.w_held_edges;
      string held = {what, ", write channel held back"};
      log.note($sformatf("%s: hold AW, W and B back by the pattern of seed %0d", what, seed));
      env.writer.hold_by_pattern(seed);
      measure_job(frame_case, job, held);
      check_held(ready_length, ready_pass3, held_before, held);
    endtask

    // Check that the pattern held W beats back and made pass 3 longer than with the channel ready
    function void check_held(int unsigned ready_length, int unsigned ready_pass3,
                             int unsigned held_before, string held);
      log.note($sformatf(
               "%s: a W beat held on %0d edges, DONE %0d edges and pass 3 %0d cycles later than with the channel ready",
               held,
               env.writer.w_held_edges - held_before,
               int'(reference_length) - int'(ready_length),
               int'(reference_pass3) - int'(ready_pass3)
               ));
      if (env.writer.w_held_edges == held_before)
        log.fail($sformatf("%s: no W beat was held", held));
      if (reference_pass3 <= ready_pass3)
        log.fail($sformatf(
                 "%s: pass 3 took %0d cycles, %0d with the channel ready, so the pattern did not reach the filter",
                 held,
                 reference_pass3,
                 ready_pass3
                 ));
    endfunction

    // Measure a blend job from START to DONE and to the first STATUS read in pass 3
    task automatic measure_job(ngb_case frame_case, ngb_job_t job, string what);
      int unsigned start_edge;
      int unsigned seen_edge;
      void'(env.board.predict(frame_case, job));
      env.arm_job(frame_case, job);
      env.write_job(job);
      clear_events();
      start_at(log.cycle + 4, 1'b0, start_edge);
      wait_pass3(env.job_bound(job), what, seen_edge);
      finish_job(frame_case, job, IRQ_DONE, what);
      reference_length = status_edge() - start_edge;
      pass3_offset = seen_edge - start_edge;
      env.read(REG_CYCLES + 4 * 6, reference_pass3);
      env.read(REG_LOAD_WAITS, reference_waits);
      reference_beats = env.writer.beat_edges;
      log.note($sformatf(
               "%s: DONE %0d edges after START, pass 3 seen %0d edges after it, pass 3 %0d cycles, LOAD_WAITS %0d",
               what,
               reference_length,
               pass3_offset,
               reference_pass3,
               reference_waits
               ));
    endtask

    // Check that a job took the measured time, so that the aimed edges were hit. With the write
    // channel held back, check that every W beat came on its measured edge too.
    function void check_length(int unsigned start_edge, string what);
      if (irq_rise == 0 || status_edge() - start_edge != reference_length)
        log.fail($sformatf(
                 "%s: job ended %0d edges after START, %0d in the measured run, the aim missed",
                 what,
                 irq_rise == 0 ? 0 : status_edge() - start_edge,
                 reference_length
                 ));
      if (held_writes) check_beats(32'hFFFF_FFFF, what);
    endfunction

    // Check that the W beats of the job up to an edge after START came on the edges of the
    // measured job
    function void check_beats(int unsigned last_edge, string what);
      int count = 0;
      int measured = 0;
      int first = -1;
      foreach (env.writer.beat_edges[i]) if (env.writer.beat_edges[i] <= last_edge) count++;
      foreach (reference_beats[i]) if (reference_beats[i] <= last_edge) measured++;
      for (int i = 0; i < count && i < measured && first < 0; i++)
      if (env.writer.beat_edges[i] != reference_beats[i]) first = i;
      if (first < 0 && count != measured) first = count < measured ? count : measured;
      if (first >= 0)
        log.fail($sformatf(
                 "%s: W beat %0d on edge %0d after START, on edge %0d in the measured run (%0d beats, %0d measured)",
                 what,
                 first,
                 first < count ? int'(env.writer.beat_edges[first]) : -1,
                 first < measured ? int'(reference_beats[first]) : -1,
                 count,
                 measured
                 ));
    endfunction

    //-------------------------------------------------------------------------
    // MODE against START and during each phase
    //-------------------------------------------------------------------------
    // Write MODE with strobes and check the value read back
    task automatic mode_field(bit [31:0] data, bit [3:0] strobe, bit [31:0] expected);
      env.write(REG_MODE, data, strobe);
      env.expect_read(REG_MODE, expected, $sformatf(
                      "MODE after writing 0x%08h with strobes %04b", data, strobe));
    endtask

    task automatic test_mode_start();
      ngb_case  frame_case = env.load_case("mixed_64x64");
      ngb_job_t job = env.default_job(64, 64);
      if (held_writes) begin
        test_mode_start_held(frame_case, job);
        return;
      end
      env.bring_up(job);
      env.backpressure(0);
      env.mode_written = 1'b1;
      env.write(REG_IRQ_ENABLE, 32'hF);
      check_modes_differ(frame_case, job);
      env.write_job(job);

      log.note("MODE bits 31:3 read 0 and ignore writes, byte 0 needs its strobe");
      mode_field(32'hFFFF_FFF8, 4'hF, 0);
      mode_field(32'hFFFF_FFFF, 4'b1110, 0);
      mode_field(32'h0000_0001, 4'b0001, 1);
      mode_field(32'hFFFF_FFFE, 4'b1110, 1);
      job.blend = 1'b1;
      next_job(frame_case, job, "job after MODE 0xFFFFFFFE with strobes 1110");
      env.write(REG_MODE, 32'hFFFF_FFF8);
      job.blend = 1'b0;
      next_job(frame_case, job, "job after MODE 0xFFFFFFF8");

      log.note("MODE written on the edge before and after START");
      for (int order = 0; order < 2; order++) begin
        for (int from = 0; from < 2; from ++) begin
          ngb_job_t run = job;
          bit to = from == 0;
          bit error;
          bit [31:0] rdata;
          int unsigned mode_edge;
          int unsigned start_edge;
          string what;
          run.blend = from;
          env.write_job(run);
          env.arm_job(frame_case, run);
          if (order == 0) begin
            env.apb.access_at(1'b1, REG_MODE, 32'(to), 4'hF, log.cycle + 4, 1'b1, rdata, error,
                              mode_edge);
            start_at(mode_edge + 2, 1'b0, start_edge);
            run.blend = to;
          end else begin
            start_at(log.cycle + 4, 1'b1, start_edge);
            env.apb.access_at(1'b1, REG_MODE, 32'(to), 4'hF, start_edge + 2, 1'b0, rdata, error,
                              mode_edge);
          end
          what = $sformatf(
              "MODE %0d written %0d edges from START, MODE %0d before",
              to,
              int'(mode_edge) - int'(start_edge),
              from
          );
          if (error) log.fail($sformatf("%s: MODE write got PSLVERR", what));
          log.note($sformatf("%s: expect a %s job", what, mode_name(run.blend)));
          finish_job(frame_case, run, IRQ_DONE, what);
          env.expect_read(REG_MODE, 32'(to), {what, ": MODE read back"});
        end
      end

      log.note("MODE flipped in every phase of a blend job and of a plain job");
      for (int mode = 1; mode >= 0; mode--) mode_phases(frame_case, job, mode);
    endtask

    // MODE against START and in every phase with the write channel held back. Each aimed write
    // leaves its job in blend mode, so every job is checked against the measured blend job.
    task automatic test_mode_start_held(ngb_case frame_case, ngb_job_t job);
      check_modes_differ(frame_case, job);
      bring_up_blend(frame_case, job, "blend job to measure");

      log.note("MODE written on the edge before and after START, each leaving a blend job");
      for (int order = 0; order < 2; order++) begin
        ngb_job_t run = job;
        bit error;
        bit [31:0] rdata;
        int unsigned mode_edge;
        int unsigned start_edge;
        string what;
        run.blend = order == 1;
        env.write_job(run);
        env.arm_job(frame_case, run);
        clear_events();
        if (order == 0) begin
          env.apb.access_at(1'b1, REG_MODE, 1, 4'hF, log.cycle + 4, 1'b1, rdata, error, mode_edge);
          start_at(mode_edge + 2, 1'b0, start_edge);
        end else begin
          start_at(log.cycle + 4, 1'b1, start_edge);
          env.apb.access_at(1'b1, REG_MODE, 0, 4'hF, start_edge + 2, 1'b0, rdata, error, mode_edge);
        end
        run.blend = 1'b1;
        what = $sformatf(
            "MODE %0d written %0d edges from START, MODE %0d before",
            order == 0,
            int'(mode_edge) - int'(start_edge),
            order == 1
        );
        if (error) log.fail($sformatf("%s: MODE write got PSLVERR", what));
        log.note($sformatf("%s: expect a blend job", what));
        finish_job(frame_case, run, IRQ_DONE, what);
        check_length(start_edge, what);
        env.expect_read(REG_MODE, 32'(order == 0), {what, ": MODE read back"});
      end

      log.note("MODE flipped in every phase of a blend job");
      mode_phases(frame_case, job, 1'b1);
    endtask

    // Flip MODE whenever STATUS shows a new phase, and often in pass 3. With the write channel
    // held back, check a blend job against the measured one and leave out the next job.
    task automatic mode_phases(ngb_case frame_case, ngb_job_t job, bit mode);
      ngb_job_t run = job;
      bit [31:0] status;
      bit value;
      int unsigned start_edge;
      int last_code = -1;
      int unsigned polls = 0;
      int unsigned writes[PHASE_CODES];
      string what = $sformatf("%s job with MODE flipped in every phase", mode_name(mode));
      string seen = "";
      writes = '{default: 0};
      run.blend = mode;
      value = mode;
      env.write_job(run);
      env.arm_job(frame_case, run);
      clear_events();
      start_at(log.cycle + 4, 1'b0, start_edge);
      forever begin
        env.read(REG_STATUS, status);
        polls++;
        if (status[0] == 1'b0) break;
        if (int'(status[7:4]) != last_code || (status[7:4] == CODE_PASS3 && polls % 5 == 0)) begin
          last_code = status[7:4];
          value = !value;
          env.write(REG_MODE, 32'(value));
          writes[last_code]++;
        end
      end
      foreach (writes[code])
        if (writes[code] != 0) seen = {seen, $sformatf(" phase %0d: %0d,", code, writes[code])};
      log.note($sformatf("%s: MODE writes per phase:%s last value %0d", what, seen, value));
      if (writes[CODE_PASS1] == 0 || writes[CODE_PASS2] == 0 || writes[CODE_PASS3] == 0)
        log.fail($sformatf("%s: no MODE write in pass 1, 2 or 3", what));
      finish_job(frame_case, run, IRQ_DONE, what);
      env.expect_read(REG_MODE, 32'(value), {what, ": MODE read back"});
      if (held_writes) begin
        if (mode) check_length(start_edge, what);
        return;
      end
      run.blend = value;
      next_job(frame_case, run, {what, ": next job in the last written mode"});
    endtask

    //-------------------------------------------------------------------------
    // MODE against the end of a job and an ABORT
    //-------------------------------------------------------------------------
    // Start a job in mode, write the other mode on edge start + aim, with an ABORT at
    // start + abort_offset when it is not 0. Then the next job runs in the written mode.
    task automatic mode_end_case(ngb_case frame_case, ngb_job_t job, bit mode, int aim,
                                 int unsigned abort_offset);
      ngb_job_t run = job;
      int unsigned start_edge;
      int unsigned abort_edge;
      int unsigned mode_edge;
      bit error;
      bit [31:0] rdata;
      string what;
      run.blend = mode;
      env.write_job(run);
      env.arm_job(frame_case, run);
      clear_events();
      start_at(log.cycle + 4, 1'b0, start_edge);
      if (abort_offset != 0)
        abort_at(start_edge + abort_offset, int'(abort_offset) + 2 == aim, abort_edge);
      env.apb.access_at(1'b1, REG_MODE, 32'(!mode), 4'hF, start_edge + aim, 1'b0, rdata, error,
                        mode_edge);
      what = $sformatf(
          "%s job, MODE %0d written %0d edges from its %s",
          mode_name(
              mode
          ),
          !mode,
          aim - int'(reference_length),
          abort_offset != 0 ? "ABORTED" : "DONE"
      );
      if (abort_offset != 0)
        what = {what, $sformatf(" (%0d edges after the ABORT)", aim - int'(abort_offset))};
      if (error) log.fail($sformatf("%s: MODE write got PSLVERR", what));
      finish_job(frame_case, run, abort_offset != 0 ? IRQ_ABORTED : IRQ_DONE, what);
      check_length(start_edge, what);
      env.expect_read(REG_ERR_CAUSE, 0, {what, ": ERR_CAUSE"});
      env.expect_read(REG_MODE, 32'(!mode), {what, ": MODE read back"});
      run.blend = !mode;
      next_job(frame_case, run, {what, ": next job"});
    endtask

    task automatic test_mode_end();
      ngb_case frame_case = env.load_case("mixed_64x64");
      ngb_job_t job = env.default_job(64, 64);
      int unsigned abort_points[$];
      // Aim fewer edges with the write channel held back, to keep the run short
      int edges_before = held_writes ? 1 : 3;
      int edges_after = held_writes ? 0 : 3;
      env.bring_up(job);
      env.backpressure(0);
      env.mode_written = 1'b1;
      env.write(REG_IRQ_ENABLE, 32'hF);
      check_modes_differ(frame_case, job);
      job.blend = 1'b1;
      measure_job(frame_case, job, "blend job to measure");
      if (held_writes) hold_writes(frame_case, job, "blend job to measure");

      log.note($sformatf(
               "MODE 0 written from %0d edges before to %0d edges after DONE of a blend job",
               edges_before,
               edges_after
               ));
      for (int offset = -edges_before; offset <= edges_after; offset++)
        mode_end_case(frame_case, job, 1'b1, int'(reference_length) + offset, 0);

      // Abort early in pass 3, while coefficient files load, and in its middle. With the write
      // channel held back, abort in the middle only, where bursts are in flight.
      abort_points = '{pass3_offset + reference_pass3 / 2};
      if (!held_writes) abort_points.push_front(pass3_offset + 20);
      foreach (abort_points[p]) begin
        int unsigned start_edge;
        int unsigned abort_edge;
        int unsigned drain;
        ngb_job_t run = job;
        string what = $sformatf("blend job aborted %0d edges after START", abort_points[p]);
        run.blend = 1'b1;
        env.write_job(run);
        env.arm_job(frame_case, run);
        clear_events();
        start_at(log.cycle + 4, 1'b0, start_edge);
        abort_at(start_edge + abort_points[p], 1'b0, abort_edge);
        finish_job(frame_case, run, IRQ_ABORTED, what);
        drain = status_edge() - abort_edge;
        reference_beats = env.writer.beat_edges;
        log.note($sformatf(
                 "%s: ABORTED %0d edges after the ABORT, %0d W beats",
                 what,
                 drain,
                 reference_beats.size()
                 ));
        // Aim each write from the ABORTED edge, so the base length is the abort's
        reference_length = abort_points[p] + drain;
        // Leave out the edge just after the ABORT with the write channel held back, because the
        // ABORT alone places that edge
        if (held_writes) begin
          log.note("MODE written around ABORTED");
        end else begin
          log.note("MODE written from the first edge after the ABORT and around ABORTED");
          mode_end_case(frame_case, job, 1'b1, abort_points[p] + 2, abort_points[p]);
        end
        for (int offset = -edges_before; offset <= edges_after; offset++) begin
          int aim = int'(reference_length) + offset;
          if (aim < int'(abort_points[p]) + 3) continue;
          mode_end_case(frame_case, job, 1'b1, aim, abort_points[p]);
        end
      end
    endtask

    //-------------------------------------------------------------------------
    // LOAD_WAITS read while it counts, at START, written, after ABORT and reset
    //-------------------------------------------------------------------------
    // Read LOAD_WAITS every second edge from edge first until the interrupt, with a write or a
    // refused START between the reads when writes is set. Check each read against the trace.
    task automatic read_waits(int unsigned start_edge, int unsigned first, bit writes, string what);
      int unsigned target = first;
      int unsigned access_edge;
      int unsigned count = 0;
      int unsigned mismatches = 0;
      bit error;
      bit [31:0] rdata;
      while (vif.irq !== 1'b1) begin
        if (writes) begin
          case (count % 3)
            0:
            env.apb.access_at(1'b1, REG_LOAD_WAITS, 32'hFFFF_FFFF, 4'hF, target, 1'b1, rdata, error,
                              access_edge);
            1:
            env.apb.access_at(1'b1, REG_LOAD_WAITS, 0, 4'hF, target, 1'b1, rdata, error,
                              access_edge);
            default:
            env.apb.access_at(1'b1, REG_CTRL, CMD_START, 4'hF, target, 1'b1, rdata, error,
                              access_edge);
          endcase
          if (error != (count % 3 == 2))
            log.fail($sformatf(
                     "%s: %s at edge %0d, PSLVERR %0d",
                     what,
                     count % 3 == 2 ? "START during the job" : "LOAD_WAITS write",
                     access_edge - start_edge,
                     error
                     ));
          target += 2;
        end
        env.apb.access_at(1'b0, REG_LOAD_WAITS, 0, 4'h0, target, 1'b1, rdata, error, access_edge);
        target += 2;
        count++;
        if (error) log.fail($sformatf("%s: LOAD_WAITS read got PSLVERR", what));
        if (writes) begin
          int unsigned expected = reference_waits;
          bit known = 1'b1;
          // Past the end of the trace the job has ended and the count holds
          if (trace.exists(access_edge - start_edge)) expected = trace[access_edge-start_edge];
          else if (access_edge - start_edge < trace_end) known = 1'b0;
          if (!known || expected != rdata) begin
            mismatches++;
            if (mismatches <= 4)
              log.fail($sformatf(
                       "%s: LOAD_WAITS read %0d at edge %0d, the job without writes read %0d",
                       what,
                       rdata,
                       access_edge - start_edge,
                       known ? int'(expected) : -1
                       ));
          end
        end else begin
          if (trace.exists(access_edge - start_edge))
            log.fail($sformatf("%s: edge %0d read twice", what, access_edge - start_edge));
          trace[access_edge-start_edge] = rdata;
        end
      end
      end_chain();
      log.note($sformatf("%s: %0d reads from edge %0d", what, count, first - start_edge));
    endtask

    // One job of the trace: a read before START, START, a read after it, then every second edge
    // from the offset on
    task automatic trace_run(ngb_case frame_case, ngb_job_t job, int unsigned offset, bit writes,
                             string what, bit measuring = 1'b0);
      int unsigned read_edge;
      int unsigned start_edge;
      int unsigned after_edge;
      bit [31:0] waits_before;
      bit [31:0] waits_after;
      bit [31:0] waits;
      bit [31:0] pass3;
      bit error;
      void'(env.board.predict(frame_case, job));
      env.arm_job(frame_case, job);
      env.write_job(job);
      clear_events();
      env.apb.access_at(1'b0, REG_LOAD_WAITS, 0, 4'h0, log.cycle + 4, 1'b1, waits_before, error,
                        read_edge);
      start_at(read_edge + 2, 1'b1, start_edge);
      env.apb.access_at(1'b0, REG_LOAD_WAITS, 0, 4'h0, start_edge + 2, 1'b0, waits_after, error,
                        after_edge);
      log.note($sformatf(
               "%s: LOAD_WAITS %0d on the edge before START, %0d on the edge after",
               what,
               waits_before,
               waits_after
               ));
      if (waits_before != reference_waits)
        log.fail($sformatf(
                 "%s: LOAD_WAITS %0d before START, the last job left %0d",
                 what,
                 waits_before,
                 reference_waits
                 ));
      if (waits_after != 0)
        log.fail($sformatf("%s: LOAD_WAITS %0d after START, expected 0", what, waits_after));
      read_waits(start_edge, start_edge + offset, writes, what);
      finish_job(frame_case, job, IRQ_DONE, what);
      env.read(REG_LOAD_WAITS, waits);
      env.read(REG_CYCLES + 4 * 6, pass3);
      // Take the figures of a measuring run as the reference of the later runs
      if (measuring) begin
        reference_length = status_edge() - start_edge;
        reference_pass3  = pass3;
        reference_waits  = waits;
        reference_beats  = env.writer.beat_edges;
        log.note($sformatf(
                 "%s: DONE %0d edges after START, pass 3 %0d cycles, LOAD_WAITS %0d",
                 what,
                 reference_length,
                 reference_pass3,
                 reference_waits
                 ));
        return;
      end
      check_length(start_edge, what);
      if (waits != reference_waits || pass3 != reference_pass3)
        log.fail($sformatf(
                 "%s: LOAD_WAITS %0d and pass 3 %0d cycles, the reference job %0d and %0d",
                 what,
                 waits,
                 pass3,
                 reference_waits,
                 reference_pass3
                 ));
    endtask

    // Check that the trace only grows, by at most one per edge, and find the counting runs
    function void check_trace(int unsigned first, output int unsigned first_count,
                              output int unsigned longest_start, output int unsigned longest);
      int unsigned previous_edge = 0;
      int unsigned previous = 0;
      int unsigned run_start = 0;
      int unsigned run_length = 0;
      int unsigned runs = 0;
      int unsigned missing = 0;
      bit started = 1'b0;
      first_count = 0;
      longest_start = 0;
      longest = 0;
      foreach (trace[trace_edge]) begin
        if (trace_edge < first) continue;
        if (started) begin
          if (trace_edge != previous_edge + 1) missing++;
          if (trace[trace_edge] < previous || trace[trace_edge] - previous > trace_edge - previous_edge)
            log.fail($sformatf(
                     "LOAD_WAITS read %0d at edge %0d after %0d at edge %0d",
                     trace[trace_edge],
                     trace_edge,
                     previous,
                     previous_edge
                     ));
          if (trace[trace_edge] != previous) begin
            if (first_count == 0) first_count = trace_edge;
            if (run_length == 0 || trace_edge != previous_edge + 1) begin
              run_start  = trace_edge;
              run_length = 0;
              runs++;
            end
            run_length++;
            if (run_length > longest) begin
              longest = run_length;
              longest_start = run_start;
            end
          end else begin
            run_length = 0;
          end
        end
        started = 1'b1;
        previous_edge = trace_edge;
        previous = trace[trace_edge];
      end
      trace_end = previous_edge;
      log.note($sformatf(
               "LOAD_WAITS trace: %0d edges from %0d to %0d, %0d missing, last value %0d, first count at edge %0d, %0d runs, the longest %0d edges from %0d",
               trace.size(),
               first,
               previous_edge,
               missing,
               previous,
               first_count,
               runs,
               longest,
               longest_start
               ));
      if (missing != 0) log.fail($sformatf("the LOAD_WAITS trace misses %0d edges", missing));
      if (previous != reference_waits)
        log.fail($sformatf(
                 "the LOAD_WAITS trace ends at %0d, the job counted %0d", previous, reference_waits
                 ));
    endfunction

    // ABORT at an edge after START, then read STATUS and LOAD_WAITS in turn until idle
    task automatic waits_abort(ngb_case frame_case, ngb_job_t job, int unsigned offset);
      int unsigned start_edge;
      int unsigned abort_edge;
      int unsigned access_edge;
      int unsigned target;
      int unsigned left_edge = 0;
      int unsigned changes = 0;
      int first_code = -1;
      bit [31:0] data;
      bit [31:0] last_waits = 0;
      bit [31:0] final_waits;
      bit [31:0] later_waits;
      bit error;
      bit idle = 1'b0;
      int unsigned reads_after = 0;
      string what = $sformatf("ABORT %0d edges after START", offset);
      env.arm_job(frame_case, job);
      env.write_job(job);
      clear_events();
      start_at(log.cycle + 4, 1'b0, start_edge);
      abort_at(start_edge + offset, 1'b1, abort_edge);
      target = abort_edge + 2;
      while (!idle || reads_after < 2) begin
        env.apb.access_at(1'b0, REG_STATUS, 0, 4'h0, target, 1'b1, data, error, access_edge);
        if (first_code < 0) first_code = data[7:4];
        if (left_edge == 0 && data[7:4] != CODE_PASS3) left_edge = access_edge;
        idle = data[0] == 1'b0;
        env.apb.access_at(1'b0, REG_LOAD_WAITS, 0, 4'h0, target + 2, 1'b1, data, error,
                          access_edge);
        if (left_edge != 0 && reads_after > 0 && data != last_waits) changes++;
        if (left_edge != 0) reads_after++;
        last_waits = data;
        target += 4;
        if (access_edge - abort_edge > 20000) break;
      end
      end_chain();
      finish_job(frame_case, job, IRQ_ABORTED, what);
      if (held_writes) check_beats(offset, what);
      env.expect_read(REG_ERR_CAUSE, 0, {what, ": ERR_CAUSE"});
      env.read(REG_LOAD_WAITS, final_waits);
      env.wait_cycles(200);
      env.read(REG_LOAD_WAITS, later_waits);
      log.note($sformatf(
               "%s: STATUS phase %0d on the first read after the ABORT, left pass 3 by edge %0d (%0d after the ABORT), LOAD_WAITS %0d at the end, the reference read %0d on the edge after the ABORT",
               what,
               first_code,
               left_edge - start_edge,
               left_edge - abort_edge,
               final_waits,
               trace.exists(
                   offset + 1
               ) ? int'(trace[offset+1]) : -1
               ));
      if (changes != 0)
        log.fail($sformatf(
                 "%s: LOAD_WAITS changed %0d times after STATUS left pass 3", what, changes));
      if (final_waits != last_waits || later_waits != final_waits)
        log.fail($sformatf(
                 "%s: LOAD_WAITS %0d in the drain, %0d at the end, %0d 200 cycles later",
                 what,
                 last_waits,
                 final_waits,
                 later_waits
                 ));
      if (trace.exists(offset + 1) && final_waits < trace[offset+1])
        log.fail($sformatf(
                 "%s: LOAD_WAITS %0d, below the %0d counted before the ABORT",
                 what,
                 final_waits,
                 trace[offset+1]
                 ));
      if (final_waits > reference_waits)
        log.fail(
            $sformatf(
            "%s: LOAD_WAITS %0d, above the %0d of the whole job", what, final_waits, reference_waits
            ));
    endtask

    task automatic test_load_waits();
      ngb_case frame_case = env.load_case("mixed_256x400");
      ngb_job_t job = env.default_job(frame_case.width, frame_case.height);
      int unsigned first_count;
      int unsigned longest_start;
      int unsigned longest;
      int unsigned dense;
      int unsigned start_edge;
      int unsigned read_edge;
      int unsigned abort_offsets[$];
      bit [31:0] waits_before;
      bit [31:0] waits_after;
      bit accepted;
      bit denied;
      bit error;
      env.cycle_limit = 6_000_000;
      bring_up_blend(frame_case, job, "blend job to measure");
      job_waits = reference_waits;
      if (reference_waits == 0) begin
        log.fail($sformatf("LOAD_WAITS is 0 on %s, the checks cannot run", frame_case.name));
        return;
      end

      log.note("read LOAD_WAITS on every edge of pass 3, even edges in one job, odd in the next");
      dense = pass3_offset > 100 ? pass3_offset - 100 : 3;
      trace.delete();
      trace_run(frame_case, job, dense, 1'b0, "trace on even edges");
      trace_run(frame_case, job, dense + 1, 1'b0, "trace on odd edges");
      check_trace(dense, first_count, longest_start, longest);
      if (first_count == 0) begin
        log.fail("the trace shows no count, the abort checks cannot run");
        return;
      end

      log.note("write LOAD_WAITS and a refused START between the reads");
      trace_run(frame_case, job, dense, 1'b1, "writes between the reads");

      log.note("ABORT in pass 3 before, at the start of and inside a run of waits");
      abort_offsets = '{first_count - 6, first_count - 1, first_count, longest_start + longest / 2};
      foreach (abort_offsets[i]) waits_abort(frame_case, job, abort_offsets[i]);

      log.note("an accepted START clears LOAD_WAITS after an aborted job");
      reference_waits = 0;
      env.read(REG_LOAD_WAITS, reference_waits);
      env.arm_job(frame_case, job);
      env.apb.access_at(1'b0, REG_LOAD_WAITS, 0, 4'h0, log.cycle + 4, 1'b1, waits_before, error,
                        read_edge);
      start_at(read_edge + 2, 1'b1, start_edge);
      env.apb.access_at(1'b0, REG_LOAD_WAITS, 0, 4'h0, start_edge + 2, 1'b0, waits_after, error,
                        read_edge);
      if (waits_before != reference_waits || waits_after != 0)
        log.fail($sformatf(
                 "LOAD_WAITS %0d before and %0d after the START of the job after the aborts",
                 waits_before,
                 waits_after
                 ));
      finish_job(frame_case, job, IRQ_DONE, "job after the aborts");
      env.expect_read(REG_LOAD_WAITS, job_waits, "LOAD_WAITS after the aborts");

      log.note("a START refused in the stopped state keeps LOAD_WAITS");
      env.read(REG_LOAD_WAITS, reference_waits);
      env.write(REG_ERR_CAUSE, 0);
      q_request(accepted, denied, "request after the job");
      if (!accepted) log.fail("request after the job not accepted");
      env.write_refused(REG_CTRL, CMD_START, "START in the stopped state");
      env.expect_read(REG_LOAD_WAITS, reference_waits, "LOAD_WAITS in the stopped state");
      q_release("stopped state");
      env.expect_read(REG_LOAD_WAITS, reference_waits, "LOAD_WAITS after the stopped state");

      log.note("a START that fails its checks clears LOAD_WAITS");
      env.write(REG_WIDTH, 48);
      env.apb.access_at(1'b0, REG_LOAD_WAITS, 0, 4'h0, log.cycle + 4, 1'b1, waits_before, error,
                        read_edge);
      start_at(read_edge + 2, 1'b1, start_edge);
      env.apb.access_at(1'b0, REG_LOAD_WAITS, 0, 4'h0, start_edge + 2, 1'b0, waits_after, error,
                        read_edge);
      if (waits_before != reference_waits || waits_after != 0)
        log.fail(
            $sformatf(
            "LOAD_WAITS %0d before and %0d after a START with a bad size", waits_before, waits_after
            ));
      env.wait_idle(100, "START with a bad size");
      env.expect_irq_status(IRQ_ERROR, "START with a bad size");
      env.expect_read(REG_LOAD_WAITS, 0, "LOAD_WAITS after a START with a bad size");
      env.write(REG_ERR_CAUSE, 0);

      log.note("a plain job keeps LOAD_WAITS at 0");
      job.blend = 1'b0;
      void'(env.board.predict(frame_case, job));
      env.arm_job(frame_case, job);
      env.write_job(job);
      env.write(REG_CTRL, CMD_START);
      while (vif.irq !== 1'b1) begin
        env.expect_read(REG_LOAD_WAITS, 0, "LOAD_WAITS during a plain job");
        env.wait_cycles(997);
      end
      finish_job(frame_case, job, IRQ_DONE, "plain job");
      env.expect_read(REG_LOAD_WAITS, 0, "LOAD_WAITS after a plain job");

      log.note("reset clears LOAD_WAITS");
      job.blend = 1'b1;
      env.job_on_case(frame_case, job, "blend job before reset");
      env.expect_read(REG_LOAD_WAITS, job_waits, "LOAD_WAITS before reset");
      env.reset(4);
      env.expect_read(REG_LOAD_WAITS, 0, "LOAD_WAITS after reset");
    endtask

    // LOAD_WAITS with the write channel held back, on a frame whose blend job counts waits: read
    // on every edge of pass 3 over two jobs, then ABORT inside a run of waits. The first of the
    // two jobs is the measured job.
    task automatic test_load_waits_held();
      ngb_case frame_case = waits_case();
      ngb_job_t job = env.default_job(frame_case.width, frame_case.height);
      int unsigned ready_waits;
      int unsigned ready_pass3;
      int unsigned ready_length;
      int unsigned held_before;
      int unsigned first_count;
      int unsigned longest_start;
      int unsigned longest;
      int unsigned dense;
      env.bring_up(job);
      env.backpressure(0);
      env.mode_written = 1'b1;
      env.write(REG_IRQ_ENABLE, 32'hF);
      job.blend = 1'b1;
      measure_job(frame_case, job, "blend job to measure");
      ready_waits  = reference_waits;
      ready_pass3  = reference_pass3;
      ready_length = reference_length;

      log.note($sformatf("hold AW, W and B back by the pattern of seed %0d", seed));
      env.writer.hold_by_pattern(seed);
      held_before = env.writer.w_held_edges;
      log.note("read LOAD_WAITS on every edge of pass 3, even edges in one job, odd in the next");
      dense = pass3_offset > 100 ? pass3_offset - 100 : 3;
      trace.delete();
      trace_run(frame_case, job, dense, 1'b0, "trace on even edges, measured", 1'b1);
      check_held(ready_length, ready_pass3, held_before, "trace on even edges, measured");
      log.note($sformatf(
               "LOAD_WAITS %0d with the write channel ready, %0d with it held back",
               ready_waits,
               reference_waits
               ));
      if (reference_waits == 0) begin
        log.fail($sformatf(
                 "LOAD_WAITS is 0 on %s with the write channel held back, the checks cannot run",
                 frame_case.name
                 ));
        return;
      end
      trace_run(frame_case, job, dense + 1, 1'b0, "trace on odd edges");
      check_trace(dense, first_count, longest_start, longest);
      if (first_count == 0) begin
        log.fail("the trace shows no count, the abort checks cannot run");
        return;
      end

      log.note("ABORT in pass 3 inside the longest run of waits");
      waits_abort(frame_case, job, longest_start + longest / 2);
    endtask

    // Read LOAD_WAITS and the adder-tree enable counter in turn, each every fourth edge, from
    // edge first after START. Stop after edge last, at the interrupt, or once the tree count
    // passes tree_until when that is not 0.
    task automatic read_pairs(int unsigned start_edge, int unsigned first, int unsigned last,
                              int unsigned tree_until, ref int unsigned waits[int],
                              ref int unsigned tree[int]);
      int unsigned target = start_edge + first;
      int unsigned access_edge;
      bit error;
      bit [31:0] rdata;
      while (target <= start_edge + last && vif.irq !== 1'b1) begin
        env.apb.access_at(1'b0, REG_LOAD_WAITS, 0, 4'h0, target, 1'b1, rdata, error, access_edge);
        waits[access_edge-start_edge] = rdata;
        env.apb.access_at(1'b0, REG_TREE_ENABLES, 0, 4'h0, target + 2, 1'b1, rdata, error,
                          access_edge);
        tree[access_edge-start_edge] = rdata;
        if (error) log.fail("LOAD_WAITS or tree enable read got PSLVERR");
        target += 4;
        if (tree_until != 0 && rdata > tree_until) break;
      end
      end_chain();
    endtask

    // Run the job with AW and W shut from edge shut_first after START to SHUT_AFTER edges after
    // the first counted wait. Return where the strip stopped: 0 on the waiting column with its
    // file loaded by the time the channel reopened, 1 before it, 2 past it.
    task automatic space_probe(ngb_case frame_case, ngb_job_t job, int unsigned shut_first,
                               output int outcome, ref int unsigned waits[int],
                               ref int unsigned tree[int]);
      int unsigned shut_last = rise_edge + SHUT_AFTER;
      int unsigned start_edge;
      int unsigned frozen;
      int unsigned last_waits;
      bit [31:0] final_waits;
      bit [31:0] pass3;
      bit rose_after = 1'b0;
      string what = $sformatf("AW and W shut from edge %0d to %0d", shut_first, shut_last);
      log.note(what);
      waits.delete();
      tree.delete();
      env.writer.shut_between(shut_first, shut_last);
      void'(env.board.predict(frame_case, job));
      env.arm_job(frame_case, job);
      clear_events();
      start_at(log.cycle + 4, 1'b0, start_edge);
      read_pairs(start_edge, 5, shut_last - 4, 0, waits, tree);
      frozen = tree[shut_last-2];
      last_waits = waits[shut_last-4];

      // Read on after the window until the strip issues again
      begin
        int unsigned after_waits[int];
        int unsigned after_tree [int];
        read_pairs(start_edge, shut_last + 4, shut_last + 2 * SHUT_AFTER, frozen, after_waits,
                   after_tree);
        foreach (after_waits[trace_edge])
        if (after_waits[trace_edge] != last_waits) rose_after = 1'b1;
      end
      finish_job(frame_case, job, IRQ_DONE, what);
      env.backpressure(0);
      env.read(REG_LOAD_WAITS, final_waits);
      env.read(REG_CYCLES + 4 * 6, pass3);
      outcome = frozen > plateau ? 2 : frozen < plateau || rose_after ? 1 : 0;
      log.note($sformatf(
               "%s: tree enable count %0d at the end of the window, %0d in the measured wait, LOAD_WAITS %s before the strip issued again, %0d at DONE, pass 3 %0d cycles, so the strip stopped %s",
               what,
               frozen,
               plateau,
               rose_after ? "rose" : "held",
               final_waits,
               pass3,
               outcome == 0 ? string'("on the waiting column") :
                   outcome == 1 ? string'("before it") : string'("past it")
               ));
    endtask

    // LOAD_WAITS while a strip waits for a coefficient file and for write space. The write
    // channel is ready except for one window in which AW and W are shut, which ends the write
    // space. The window is aimed so that the strip stops on the column that waits for a
    // coefficient file at the first counted wait of the measured job. The tree enable counter
    // shows the column: it holds while the strip issues no foreground column, which the
    // specification does not state, so a miss fails the test.
    task automatic test_load_waits_write_space();
      ngb_case frame_case = waits_case();
      ngb_job_t job = env.default_job(frame_case.width, frame_case.height);
      int unsigned measured_waits[int];
      int unsigned measured_tree[int];
      int unsigned waits[int];
      int unsigned tree[int];
      int unsigned quiet_edge = 0;
      int unsigned start_edge;
      int unsigned lowest;
      int unsigned highest;
      int unsigned shut_first;
      int unsigned probes = 0;
      int unsigned mismatches = 0;
      int outcome = 1;
      env.bring_up(job);
      env.backpressure(0);
      env.mode_written = 1'b1;
      env.write(REG_IRQ_ENABLE, 32'hF);
      job.blend = 1'b1;

      log.note("measure a blend job with LOAD_WAITS and the tree enable count read in turn");
      void'(env.board.predict(frame_case, job));
      env.arm_job(frame_case, job);
      env.write_job(job);
      clear_events();
      start_at(log.cycle + 4, 1'b0, start_edge);
      read_pairs(start_edge, 5, env.job_bound(job), 0, measured_waits, measured_tree);
      finish_job(frame_case, job, IRQ_DONE, "blend job to measure");
      env.read(REG_LOAD_WAITS, reference_waits);
      rise_edge = 0;
      foreach (measured_waits[trace_edge]) begin
        if (rise_edge == 0 && quiet_edge != 0 &&
            measured_waits[trace_edge] > measured_waits[quiet_edge])
          rise_edge = trace_edge;
        if (rise_edge == 0) quiet_edge = trace_edge;
      end
      if (rise_edge == 0) begin
        log.fail($sformatf("LOAD_WAITS never rose on %s, the checks cannot run", frame_case.name));
        return;
      end
      level   = measured_waits[quiet_edge];
      plateau = measured_tree[rise_edge+2];
      log.note($sformatf(
               "blend job to measure: LOAD_WAITS %0d, first counted wait read at edge %0d, tree enable count %0d there",
               reference_waits,
               rise_edge,
               plateau
               ));

      // Aim first where the present design stops on the waiting column, then search the edges
      // before the wait for the last window that stops the strip before that column
      lowest = rise_edge > 2000 ? rise_edge - 2000 : 1;
      highest = rise_edge - 1;
      shut_first = rise_edge - FIRST_LEAD;
      while (probes < 14) begin
        space_probe(frame_case, job, shut_first, outcome, waits, tree);
        probes++;
        if (outcome == 0) break;
        if (outcome == 1) lowest = shut_first + 1;
        else highest = shut_first - 1;
        if (lowest > highest) break;
        shut_first = (lowest + highest) / 2;
      end
      if (outcome != 0) begin
        log.fail($sformatf(
                 "no window of %0d stopped the strip on the waiting column, the checks cannot run",
                 probes
                 ));
        return;
      end

      // Same counts as measured up to the wait, then no count while the write space is gone
      foreach (waits[trace_edge]) begin
        int unsigned expected = trace_edge < rise_edge ? measured_waits[trace_edge] : level;
        if (waits[trace_edge] != expected) begin
          mismatches++;
          if (mismatches <= 4)
            log.fail($sformatf(
                     "LOAD_WAITS read %0d at edge %0d with the write space gone, expected %0d",
                     waits[trace_edge],
                     trace_edge,
                     expected
                     ));
        end
      end
      foreach (tree[trace_edge]) begin
        int unsigned expected = trace_edge < rise_edge ? measured_tree[trace_edge] : plateau;
        if (tree[trace_edge] != expected)
          log.fail($sformatf(
                   "tree enable count %0d at edge %0d with the write space gone, expected %0d",
                   tree[trace_edge],
                   trace_edge,
                   expected
                   ));
      end
      log.note($sformatf(
               "LOAD_WAITS held at %0d from edge %0d to %0d with the strip on the waiting column, where the measured job counted %0d",
               level,
               rise_edge,
               rise_edge + SHUT_AFTER - 4,
               measured_waits[rise_edge+SHUT_AFTER-4] - level
               ));
    endtask

    //-------------------------------------------------------------------------
    // Kernel SRAM, KLOAD and KVALID during a blended pass 3
    //-------------------------------------------------------------------------
    function bit [31:0] set_word(int unsigned index, bit second);
      bit [31:0] word;
      for (int b = 0; b < 4; b++)
      word[8*b+:8] = second ? second_set[4*index+b] : first_set[4*index+b];
      return word;
    endfunction

    // Use the smaller frame with the write channel held back, to keep the run short
    task automatic test_kernels_pass3();
      ngb_case frame_case = env.load_case(held_writes ? "mixed_64x64" : "blend_aba_256x64");
      ngb_job_t job = env.default_job(frame_case.width, frame_case.height);
      int unsigned seen_edge;
      int unsigned start_edge;
      int unsigned accesses = 0;
      int unsigned reads_before;
      int unsigned touched[$];
      bit [31:0] status;
      bit [31:0] data;
      bit [31:0] waits;
      bit [31:0] pass3;
      bit error;
      bring_up_blend(frame_case, job, "blend job without accesses");

      log.note("kernel commands and accesses throughout a blended pass 3");
      void'(env.board.predict(frame_case, job));
      env.arm_job(frame_case, job);
      env.write_job(job);
      clear_events();
      start_at(log.cycle + 4, 1'b0, start_edge);
      wait_pass3(env.job_bound(job), "kernel accesses", seen_edge);
      reads_before = env.ar_valid_cycles;
      // Stop short of the measured end, so that every access meets the running job
      while (log.cycle + ACCESS_MARGIN < start_edge + reference_length) begin
        env.apb.write(REG_CTRL, CMD_KLOAD, error);
        if (!error) log.fail("KLOAD in a blended pass 3 was not refused");
        env.apb.write(REG_KVALID, 0, error);
        if (!error) log.fail("KVALID write in a blended pass 3 was not refused");
`ifdef NGB_STREAM
        begin
          int unsigned index = (accesses * 37) % (KERNEL_BYTES / 4);
          touched.push_back(index);
          env.apb.write(WINDOW_BASE + 4 * index, ~set_word(index, 1'b0), error);
          if (!error) log.fail("window write in a blended pass 3 was not refused");
          env.apb.read(WINDOW_BASE + 4 * index, data, error);
          if (!error) log.fail("window read in a blended pass 3 was not refused");
        end
`endif
        env.read(REG_STATUS, status);
        if (status[1] != 1'b0 || status[2] != 1'b1)
          log.fail($sformatf("STATUS 0x%0h in a blended pass 3 after refused accesses", status));
        accesses++;
        env.wait_cycles(accesses % 7);
      end
      log.note($sformatf("%0d rounds of refused kernel accesses in pass 3", accesses));
      if (accesses < 100) log.fail("fewer than 100 rounds of accesses landed in pass 3");
      if (env.ar_valid_cycles != reads_before) log.fail("read bursts issued during pass 3");
      finish_job(frame_case, job, IRQ_DONE, "job with refused kernel accesses");
      check_length(start_edge, "job with refused kernel accesses");
      env.expect_read(REG_KVALID, 1, "KVALID after refused accesses");
      env.expect_read(REG_ERR_CAUSE, 0, "ERR_CAUSE after refused accesses");
      env.read(REG_LOAD_WAITS, waits);
      env.read(REG_CYCLES + 4 * 6, pass3);
      log.note($sformatf(
               "job with refused accesses: pass 3 %0d cycles, LOAD_WAITS %0d, without them %0d and %0d",
               pass3,
               waits,
               reference_pass3,
               reference_waits
               ));
`ifdef NGB_STREAM
      foreach (touched[i])
      if (i % 10 == 0)
        env.expect_read(WINDOW_BASE + 4 * touched[i], set_word(touched[i], 1'b0), $sformatf(
                        "window word %0d after a refused write", touched[i]));
`endif
      // Leave out the last job with the write channel held back, to keep the run short
      if (!held_writes) env.job_on_case(frame_case, job, "blend job after the refused accesses");
    endtask

    //-------------------------------------------------------------------------
    // Kernel reload between blend jobs, at the end of a job and after an ABORT
    //-------------------------------------------------------------------------
    // Place the other kernel set in memory and arm the read slave for a load
    function void arm_reload(ngb_job_t job, bit second);
      if (second) env.place_kernels(second_set, job.kernel_base);
      else env.place_kernels(first_set, job.kernel_base);
      env.reader.set_kernels(job.kernel_base);
    endfunction

    // Write a kernel window from base with a set, the first access set up on edge setup_edge.
    // The notes call the window name.
    task automatic window_set_at(int unsigned setup_edge, bit [APB_ADDR_WIDTH-1:0] base,
                                 byte unsigned set[KERNEL_BYTES], string name, string what,
                                 output bit refused);
      bit [31:0] rdata;
      bit error;
      int unsigned transfer_edge;
      int unsigned waits;
      @(negedge vif.clk);
      #READ_TIME;
      if (log.cycle > setup_edge)
        log.fail($sformatf(
                 "%s: %s write aimed at edge %0d, now %0d", what, name, setup_edge, log.cycle));
      while (log.cycle < setup_edge) begin
        @(negedge vif.clk);
        #READ_TIME;
      end
      env.apb.access_now(1'b1, base, {set[3], set[2], set[1], set[0]}, 4'hF, 1'b0, rdata, refused,
                         transfer_edge, waits);
      log.note($sformatf(
               "%s: first %s write set up at edge %0d, transfer at %0d, PSLVERR %0d",
               what,
               name,
               setup_edge,
               transfer_edge,
               refused
               ));
      if (refused) return;
      for (int i = 1; i < KERNEL_BYTES / 4; i++) begin
        env.apb.write(base + APB_ADDR_WIDTH'(4 * i), {set[4*i+3], set[4*i+2], set[4*i+1], set[4*i]},
                      error);
        if (error) log.fail($sformatf("%s: %s write %0d refused", what, name, i));
      end
    endtask

    // Write the window with a kernel set, the first access set up on edge setup_edge
    task automatic window_reload_at(int unsigned setup_edge, bit second, string what,
                                    output bit refused);
      if (second) window_set_at(setup_edge, WINDOW_BASE, second_set, "window", what, refused);
      else window_set_at(setup_edge, WINDOW_BASE, first_set, "window", what, refused);
    endtask

    // Issue the reload on an edge: KLOAD, or the first window write in the stream build
    task automatic reload_at(ngb_job_t job, int unsigned target, bit second, string what,
                             output bit accepted);
      bit refused;
`ifdef NGB_STREAM
      window_reload_at(target - 1, second, what, refused);
`else
      bit [31:0] rdata;
      int unsigned kload_edge;
      arm_reload(job, second);
      env.apb.access_at(1'b1, REG_CTRL, CMD_KLOAD, 4'hF, target, 1'b0, rdata, refused, kload_edge);
      log.note($sformatf("%s: KLOAD at edge %0d, PSLVERR %0d", what, kload_edge, refused));
`endif
      accepted = !refused;
    endtask

    // Wait for the end of a job and of the reload of the odd or the even set, then check
    // IRQ_STATUS, the kernel bytes read, KVALID and ERR_CAUSE
    task automatic check_reload_status(ngb_job_t job, bit [31:0] job_status, bit accepted, bit odd,
                                       bit [31:0] kvalid, string what);
      bit [31:0] status;
      bit [31:0] expected = job_status;
      int unsigned unread;
      env.wait_irq(env.job_bound(job), what);
      env.wait_idle(40000, what);
      env.read(REG_IRQ_STATUS, status);
      env.write(REG_IRQ_STATUS, status);
`ifndef NGB_STREAM
      if (accepted) expected |= IRQ_KLOAD_DONE;
      unread = odd ? env.reader.unread_odd_kernel_bytes() : env.reader.unread_kernel_bytes();
      if (accepted && unread != 0)
        log.fail($sformatf("%s: %0d %skernel bytes not read", what, unread, odd ? "odd " : ""));
`endif
      if (status != expected)
        log.fail($sformatf("%s: IRQ_STATUS 0x%0h, expected 0x%0h", what, status, expected));
      env.expect_read(REG_KVALID, kvalid, {what, ": KVALID"});
      env.expect_read(REG_ERR_CAUSE, 0, {what, ": ERR_CAUSE"});
    endtask

    // Finish the job and the reload, then run a blend job on the kernels now in the SRAM
    task automatic reload_end(ngb_case frame_case, ngb_job_t job, bit [31:0] job_status,
                              bit accepted, ref bit second, input string what);
      check_reload_status(job, job_status, accepted, 1'b0, 1, what);
      void'(env.board.predict(frame_case, job));
      if (job_status == IRQ_DONE) env.check_done(job, what);
      else env.check_partial(job, what);
      if (accepted) second = !second;
      env.board.kernels = second ? second_set : first_set;
      // With the write channel held back, leave out the job after a refused reload, because the
      // next aimed job runs on the same kernels
      if (held_writes && !accepted) return;
      next_job(frame_case, job, $sformatf(
               "%s: next blend job on the %s kernel set", what, second ? "negated" : "first"));
    endtask

    // Reload the kernels on an edge for the sweeps below. The quad tests reload the odd set.
    virtual task automatic sweep_reload_at(ngb_job_t job, int unsigned target, bit second,
                                           string what, output bit accepted);
      reload_at(job, target, second, what, accepted);
    endtask

    // Finish the job and the reload of a sweep
    virtual task automatic sweep_reload_end(ngb_case frame_case, ngb_job_t job,
                                            bit [31:0] job_status, bit accepted, ref bit second,
                                            input string what);
      reload_end(frame_case, job, job_status, accepted, second, what);
    endtask

    // Name of the reload in the notes of the sweeps, or of the access that starts it
    virtual function string sweep_name(bit command);
`ifdef NGB_STREAM
      return command ? "window write" : "reload";
`else
      return command ? "KLOAD" : "reload";
`endif
    endfunction

    // Reload the other set from first_offset to last_offset edges from the DONE edge of a job.
    // Each note begins with head.
    task automatic reload_done_sweep(ngb_case frame_case, ngb_job_t job, string head,
                                     int first_offset, int last_offset, int offset_step,
                                     bit check_lengths, ref bit second);
      bit accepted;
      for (int offset = first_offset; offset <= last_offset; offset += offset_step) begin
        int unsigned start_edge;
        string what = $sformatf("%s%s %0d edges from DONE", head, sweep_name(1'b0), offset);
        env.arm_job(frame_case, job);
        clear_events();
        start_at(log.cycle + 4, 1'b0, start_edge);
        sweep_reload_at(job, start_edge + reference_length + offset, !second, what, accepted);
        // No job runs from the edge that sets DONE on
        if (offset < 0 && accepted)
          log.fail($sformatf("%s: accepted while the job was active", what));
        if (offset >= 0 && !accepted)
          log.fail($sformatf("%s: refused once the job had ended", what));
        sweep_reload_end(frame_case, job, IRQ_DONE, accepted, second, what);
        if (check_lengths) check_length(start_edge, what);
      end
    endtask

    // Abort a job each of abort_delays edges after pass 3 was seen to measure its drain, then
    // abort it again and reload the other set as ABORTED is set. Each note begins with head.
    task automatic reload_abort_sweep(ngb_case frame_case, ngb_job_t job, string head,
                                      int unsigned abort_delays[$], ref bit second);
      bit accepted;
      foreach (abort_delays[i]) begin
        int unsigned start_edge;
        int unsigned abort_edge;
        int unsigned drain;
        int unsigned offset = pass3_offset + abort_delays[i];
        string what = $sformatf("%sABORT %0d edges after START", head, offset);
        env.arm_job(frame_case, job);
        clear_events();
        start_at(log.cycle + 4, 1'b0, start_edge);
        abort_at(start_edge + offset, 1'b0, abort_edge);
        finish_job(frame_case, job, IRQ_ABORTED, what);
        drain = status_edge() - abort_edge;
        log.note($sformatf("%s: ABORTED %0d edges after the ABORT", what, drain));
        env.arm_job(frame_case, job);
        clear_events();
        start_at(log.cycle + 4, 1'b0, start_edge);
        abort_at(start_edge + offset, 1'b0, abort_edge);
`ifdef NGB_STREAM
        what = {what, ", ", sweep_name(1'b1), " on the edge after ABORTED"};
        sweep_reload_at(job, abort_edge + drain + 1, !second, what, accepted);
`else
        what = {what, ", ", sweep_name(1'b1), " on the edge that sets ABORTED"};
        sweep_reload_at(job, abort_edge + drain, !second, what, accepted);
`endif
        if (!accepted) log.fail($sformatf("%s: refused after the job ended", what));
        sweep_reload_end(frame_case, job, IRQ_ABORTED, accepted, second, what);
        if (irq_rise == 0 || status_edge() != abort_edge + drain)
          log.fail($sformatf(
                   "%s: ABORTED %0d edges after the ABORT, %0d in the measured run",
                   what,
                   irq_rise == 0 ? 0 : status_edge() - abort_edge,
                   drain
                   ));
      end
    endtask

    task automatic test_kernels_reload();
      ngb_case frame_case = env.load_case("mixed_64x64");
      ngb_job_t job = env.default_job(64, 64);
      int unsigned abort_delays[$] = '{0, 3, 8, 16, 40, 60, 90, 120, 150, 200, 300};
      bit second = 1'b0;
      int first_offset;
      int last_offset;
      int offset_step;
      bring_up_blend(frame_case, job, "blend job to measure");

`ifdef NGB_STREAM
      log.note("window writes with their access phase 10 edges before and 1 edge after DONE");
      first_offset = -10;
      last_offset  = 1;
      offset_step  = 11;
`else
      // Aim fewer edges with the write channel held back, to keep the run short
      first_offset = held_writes ? -1 : -2;
      last_offset  = held_writes ? 0 : 2;
      offset_step  = 1;
      log.note($sformatf(
               "KLOAD from %0d edges before to %0d edges after the DONE edge of a blend job",
               -first_offset,
               last_offset
               ));
`endif
      // Abort in the middle of pass 3 alone with the write channel held back, so bursts are in
      // flight through the drain
      if (held_writes) abort_delays = '{reference_pass3 / 2};
      reload_done_sweep(frame_case, job, "", first_offset, last_offset, offset_step, 1'b1, second);

`ifdef NGB_STREAM
      log.note("window write with its access phase on the edge after ABORTED of a blended pass 3");
`else
      log.note($sformatf(
               "KLOAD on the edge that sets ABORTED, the ABORT %s a blended pass 3",
               held_writes ? "in the middle of" : "early in"
               ));
`endif
      reload_abort_sweep(frame_case, job, "", abort_delays, second);
    endtask

    //-------------------------------------------------------------------------
    // Q-channel requests during a blended pass 3, its end and its abort drain
    //-------------------------------------------------------------------------
    task automatic test_qchannel_blend();
      ngb_case frame_case = env.load_case("mixed_64x64");
      ngb_job_t job = env.default_job(64, 64);
      int unsigned seen_edge;
      int unsigned requests = 0;
      int unsigned start_edge;
      int unsigned abort_edge;
      int unsigned answer_edge;
      bit accepted;
      bit denied;
      bring_up_blend(frame_case, job, "blend job to measure");

      log.note("requests throughout a blended pass 3");
      void'(env.board.predict(frame_case, job));
      env.arm_job(frame_case, job);
      clear_events();
      start_at(log.cycle + 4, 1'b0, start_edge);
      wait_pass3(env.job_bound(job), "requests in pass 3", seen_edge);
      // Stop short of the measured end, so that every request meets the running job
      while (log.cycle + ACCESS_MARGIN < start_edge + reference_length) begin
        int unsigned lost = 0;
        q_request(accepted, denied, "request in a blended pass 3");
        if (accepted) log.fail($sformatf("request %0d in a blended pass 3 accepted", requests));
        // Hold the request and check that the denied state and QACTIVE hold
        for (int c = 0; c < int'(requests % 5) * 7; c++) begin
          @(negedge vif.clk);
          #READ_TIME;
          if (!vif.qdeny || !vif.qacceptn || !vif.qactive) lost++;
        end
        if (lost != 0)
          log.fail($sformatf(
                   "request %0d: denied state or QACTIVE lost for %0d cycles", requests, lost));
        q_release("request in a blended pass 3");
        requests++;
        env.wait_cycles(requests % 11);
      end
      log.note($sformatf("%0d requests denied in pass 3", requests));
      if (requests < 20) log.fail("fewer than 20 requests landed in pass 3");
      finish_job(frame_case, job, IRQ_DONE, "job with denied requests");
      check_length(start_edge, "job with denied requests");

      log.note($sformatf(
               "requests lowered from %0d cycles before to %0d after the DONE edge",
               held_writes ? 3 : 6,
               held_writes ? 0 : 1
               ));
      for (int offset = held_writes ? -3 : -6; offset <= (held_writes ? 0 : 1); offset++) begin
        string what = $sformatf("request lowered %0d cycles from DONE", offset);
        env.arm_job(frame_case, job);
        clear_events();
        start_at(log.cycle + 4, 1'b0, start_edge);
        do begin
          @(negedge vif.clk);
          #READ_TIME;
        end while (log.cycle < start_edge + reference_length + offset);
        vif.qreqn = 1'b0;
        env.q_answer(40, accepted, denied, answer_edge);
        log.note($sformatf(
                 "%s: %s",
                 what,
                 accepted ? string'("accepted") : denied ? string'("denied") : string'("unanswered")
                 ));
        if (!denied) log.fail($sformatf("%s: not denied", what));
        q_release(what);
        finish_job(frame_case, job, IRQ_DONE, what);
        check_length(start_edge, what);
      end

      // Abort in the middle of pass 3 with the write channel held back, so bursts are in flight
      log.note("request in the abort drain of a blended pass 3");
      env.arm_job(frame_case, job);
      clear_events();
      start_at(log.cycle + 4, 1'b0, start_edge);
      abort_at(start_edge + pass3_offset + (held_writes ? reference_pass3 / 2 : 20), 1'b0,
               abort_edge);
      q_request(accepted, denied, "request after the ABORT");
      if (!denied) log.fail("request after the ABORT of a blended pass 3 not denied");
      q_release("request after the ABORT");
      finish_job(frame_case, job, IRQ_ABORTED, "job aborted with a request");
      env.write(REG_ERR_CAUSE, 0);
      q_request(accepted, denied, "request after the aborted job");
      if (!accepted) log.fail("request after the aborted job was cleared not accepted");
      q_release("request after the aborted job");
      // Leave out the last job with the write channel held back, to keep the run short
      if (!held_writes) env.job_on_case(frame_case, job, "blend job after the requests");
    endtask

  endclass

endpackage
