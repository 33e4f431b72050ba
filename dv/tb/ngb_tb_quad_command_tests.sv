// Ningbo-GFB quad-mode command tests
package ngb_tb_quad_command_tests_pkg;
  import ngb_pkg::*;
  import ngb_tb_pkg::*;
  import ngb_tb_collide_tests_pkg::*;
  import ngb_tb_collide_blend_tests_pkg::*;
  import ngb_tb_collide_quad_tests_pkg::*;

  class ngb_quad_command_tests extends ngb_collide_quad_tests;
    // STATUS.PHASE code of a kernel load
    localparam int CODE_KLOAD = 10;
    // Offset that moves a kernel base to a free region with the same 4 KB alignment
    localparam bit [31:0] BASE_MOVE = 32'h0010_0000;
    // Edges after START of the ABORT in pass 3
    localparam int unsigned ABORT_DELAY = 40;
    // Edges before the end of a job at which the first request of a sweep is taken
    localparam int REQUEST_LEAD = 8;
    // Read latency of the measured kernel loads
    localparam int unsigned LOAD_LATENCY = 4;
    // A kernel load that succeeds, then one whose read fails
    localparam bit LOAD_OUTCOMES[2] = '{1'b0, 1'b1};

    function new(virtual ngb_tb_if vif);
      super.new(vif);
    endfunction

    // Tests of this class
    static function bit owns(string name);
      case (name)
        "collide_quad_qchannel_end", "stream_collide_quad_qchannel_end",
            "collide_quad_error_edge", "stream_collide_quad_error_edge",
            "collide_quad_kload_status", "collide_quad_kvalid_edges",
            "collide_quad_kernel_bases", "collide_quad_kload_align",
            "collide_quad_kload_faults":
        return 1'b1;
        default: return 1'b0;
      endcase
    endfunction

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
        "collide_quad_qchannel_end", "stream_collide_quad_qchannel_end": test_qchannel_end();
        "collide_quad_error_edge", "stream_collide_quad_error_edge": test_error_edge();
`ifndef NGB_STREAM
        // Run the tests of this build and fail those of the other
        "collide_quad_kload_status": test_kload_status();
        "collide_quad_kvalid_edges": test_kvalid_edges();
        "collide_quad_kernel_bases": test_kernel_bases();
        "collide_quad_kload_align": test_kload_align();
        "collide_quad_kload_faults": test_kload_faults();
`else
        "collide_quad_kload_status", "collide_quad_kvalid_edges", "collide_quad_kernel_bases",
            "collide_quad_kload_align", "collide_quad_kload_faults":
        build_only("memory");
`endif
        default: log.fail($sformatf("unknown quad command test '%s'", test_name));
      endcase
      env.wait_cycles(10);
      env.finish();
    endtask

    //-------------------------------------------------------------------------
    // collide_quad_qchannel_end: requests decided around the end of a quad job
    //-------------------------------------------------------------------------
    // Lower QREQn for rising edge lower_edge, wait for the answer and raise it again. The
    // decision edge is the edge before the one at which o_qacceptn or o_qdeny is seen to change.
    task automatic request_for(int unsigned lower_edge, string what, output bit accepted,
                               output bit denied, output int unsigned answer_edge);
      accepted = 1'b0;
      denied = 1'b0;
      answer_edge = 0;
      @(negedge vif.clk);
      #READ_TIME;
      if (log.cycle > lower_edge)
        log.fail($sformatf("%s: request aimed at edge %0d, now %0d", what, lower_edge, log.cycle));
      while (log.cycle < lower_edge) begin
        @(negedge vif.clk);
        #READ_TIME;
      end
      vif.qreqn = 1'b0;
      for (int i = 0; i < 40 && !accepted && !denied; i++) begin
        @(negedge vif.clk);
        #READ_TIME;
        accepted = !vif.qacceptn;
        denied   = vif.qdeny;
        if (accepted || denied) answer_edge = log.cycle - 1;
      end
      if (!accepted && !denied) log.fail($sformatf("%s: no Q-channel answer in 40 cycles", what));
      q_release(what);
    endtask

    // Take a request on each edge from REQUEST_LEAD edges before to 2 edges after the end of a
    // job, which ends with DONE, or with ABORTED after an ABORT ABORT_DELAY edges into pass 3.
    // Every request must be denied, and the decisions must reach the end edge and the edges on
    // either side of it.
    task automatic end_sweep(ngb_case frame_case, ngb_job_t job, bit aborted);
      string name = $sformatf(
          "%s job, %s", quad_mode_name(job), aborted ? string'("ABORTED") : string'("DONE")
      );
      bit [31:0] expected = aborted ? IRQ_ABORTED : IRQ_DONE;
      bit decided[int];
      int unsigned start_edge;
      int unsigned abort_edge = 0;
      int unsigned drain = 0;
      measure_job(frame_case, job, $sformatf("%s job to measure", quad_mode_name(job)));
      if (aborted) begin
        string what = {name, " to measure"};
        env.arm_job(frame_case, job);
        clear_events();
        start_at(log.cycle + 4, 1'b0, start_edge);
        abort_at(start_edge + pass3_offset + ABORT_DELAY, 1'b0, abort_edge);
        finish_job(frame_case, job, IRQ_ABORTED, what);
        drain = status_edge() - abort_edge;
        log.note($sformatf("%s: ABORTED %0d edges after the ABORT", what, drain));
      end
      for (int offset = -REQUEST_LEAD; offset <= 2; offset++) begin
        int unsigned end_edge;
        int unsigned answer_edge;
        int delta;
        bit accepted;
        bit denied;
        string what = $sformatf("%s, request taken %0d edges from the end", name, offset);
        env.arm_job(frame_case, job);
        clear_events();
        start_at(log.cycle + 4, 1'b0, start_edge);
        if (aborted) begin
          // Lower the request beside the ABORT, since the drain is shorter than the sweep
          int unsigned abort_target = start_edge + pass3_offset + ABORT_DELAY;
          end_edge = abort_target + drain;
          fork
            abort_at(abort_target, 1'b0, abort_edge);
            request_for(end_edge + offset, what, accepted, denied, answer_edge);
          join
        end else begin
          end_edge = start_edge + reference_length;
          request_for(end_edge + offset, what, accepted, denied, answer_edge);
        end
        delta = int'(answer_edge) - int'(end_edge);
        log.note($sformatf(
                 "%s: decided %0d edges from the end, %s",
                 what,
                 delta,
                 accepted ? string'("accepted") : denied ? string'("denied") : string'("unanswered")
                 ));
        if (accepted)
          log.fail($sformatf("%s: request decided %0d edges from the end accepted", what, delta));
        if (accepted || denied) decided[delta] = 1'b1;
        finish_job(frame_case, job, expected, what);
        if (irq_rise == 0 || status_edge() != end_edge)
          log.fail($sformatf(
                   "%s: job ended %0d edges after START, %0d aimed, the aim missed",
                   what,
                   irq_rise == 0 ? 0 : status_edge() - start_edge,
                   end_edge - start_edge
                   ));
      end
      for (int delta = -1; delta <= 1; delta++)
        if (!decided.exists(delta))
          log.fail($sformatf(
                   "%s: no request was decided %0d edges from the end, the check did not run",
                   name,
                   delta
                   ));
    endtask

    task automatic test_qchannel_end();
      ngb_case  frame_case = env.load_case("mixed_64x64");
      ngb_job_t job = new_quad_job(frame_case, 1'b0);
      bring_up_both(job);
      log.note("requests decided around the DONE edge of a plain quad job");
      end_sweep(frame_case, job, 1'b0);
      log.note("requests decided around the ABORTED edge of a plain quad job");
      end_sweep(frame_case, job, 1'b1);
      log.note("requests decided around the DONE edge of a blend quad job");
      job.blend = 1'b1;
      end_sweep(frame_case, job, 1'b0);
      q_request_after(frame_case, job);
    endtask

    // A request once the status is cleared must be accepted, or a sweep that only sees denials
    // would pass a block that denies every request
    task automatic q_request_after(ngb_case frame_case, ngb_job_t job);
      bit accepted;
      bit denied;
      env.write(REG_IRQ_STATUS, 32'hF);
      env.write(REG_ERR_CAUSE, 0);
      q_request(accepted, denied, "request after the sweeps");
      if (!accepted || denied)
        log.fail("request with the status cleared after the sweeps not accepted");
      q_release("request after the sweeps");
      env.job_on_case(frame_case, job, {quad_mode_name(job), " job after the requests"});
    endtask

    //-------------------------------------------------------------------------
    // collide_quad_error_edge: an odd reload on the edge that sets ERROR
    //-------------------------------------------------------------------------
    // Ways a quad job ends with ERROR
    typedef enum int {
      END_SIZE,
      END_KERNELS,
      END_ODD_WRITE
    } error_end_e;

    function string error_end_name(error_end_e kind);
      case (kind)
        END_SIZE: return "START with a bad size";
        END_KERNELS: return "quad START with KVALID.ODD clear";
        default: return "SLVERR on the first odd image burst";
      endcase
    endfunction

    // Start a quad job that ends with ERROR, return the START edge
    task automatic start_failing(ngb_case frame_case, ngb_job_t job, error_end_e kind, bit chain,
                                 output int unsigned start_edge);
      env.write_job(job);
      case (kind)
        END_SIZE: env.write(REG_WIDTH, 48);
        END_KERNELS: env.write(REG_KVALID, KVALID_EVEN);
        default: begin
          env.arm_job(frame_case, job);
          env.writer.error_ranges.push_back(beat_error(job.odd_base, AXI_RESP_SLVERR));
        end
      endcase
      clear_events();
      start_at(log.cycle + 4, chain, start_edge);
    endtask

    // Wait for the end of the job and of any reload, check the status, the log, KVALID and the
    // job's bytes, then run the next job on the odd set now in the SRAM
    task automatic error_end(ngb_case frame_case, ngb_job_t job, error_end_e kind,
                             int unsigned end_edge, int unsigned writes_before, bit accepted,
                             ref bit extreme, input string what);
      bit [31:0] status;
      bit [31:0] expected = IRQ_ERROR;
      bit [31:0] kvalid = KVALID_EVEN | KVALID_ODD;
      env.wait_irq(env.job_bound(job), what);
      env.wait_idle(env.job_bound(job), what);
      if (irq_rise == 0 || status_edge() != end_edge)
        log.fail($sformatf(
                 "%s: ERROR set at edge %0d, %0d aimed, the aim missed",
                 what,
                 irq_rise == 0 ? 0 : status_edge(),
                 end_edge
                 ));
`ifndef NGB_STREAM
      if (accepted) expected |= IRQ_KLOAD_DONE;
      if (accepted && env.reader.unread_odd_kernel_bytes() != 0)
        log.fail($sformatf(
                 "%s: %0d odd kernel bytes not read", what, env.reader.unread_odd_kernel_bytes()));
      // A KLOAD_ODD refused as the job ran leaves KVALID.ODD as the job found it
      if (kind == END_KERNELS && !accepted) kvalid = KVALID_EVEN;
`else
      // The window leaves KVALID alone
      if (kind == END_KERNELS) kvalid = KVALID_EVEN;
`endif
      env.read(REG_IRQ_STATUS, status);
      env.write(REG_IRQ_STATUS, status);
      if (status != expected)
        log.fail($sformatf("%s: IRQ_STATUS 0x%0h, expected 0x%0h", what, status, expected));
      case (kind)
        END_SIZE: env.expect_error(CAUSE_SIZE, 0, what);
        END_KERNELS: env.expect_error(CAUSE_KERNELS, 0, what);
        default: begin
          if (!env.writer.in_odd(env.writer.first_error_address))
            log.fail($sformatf(
                     "%s: the failing write 0x%08h is not in the odd image",
                     what,
                     env.writer.first_error_address
                     ));
          env.expect_error(CAUSE_WRITE, env.writer.first_error_address, what);
        end
      endcase
      env.write(REG_ERR_CAUSE, 0);
      env.expect_read(REG_KVALID, kvalid, {what, ": KVALID"});
      if (kind == END_ODD_WRITE) begin
        env.board.odd_kernels = extreme ? odd_extreme_set : odd_test_set;
        void'(env.board.predict(frame_case, job));
        env.check_partial(job, what);
      end else if (env.aw_valid_cycles != writes_before) begin
        log.fail($sformatf("%s: write traffic after a failed check", what));
      end
      env.writer.error_ranges.delete();
      if (accepted) extreme = !extreme;
      env.board.odd_kernels = extreme ? odd_extreme_set : odd_test_set;
      env.write(REG_KVALID, KVALID_EVEN | KVALID_ODD);
      env.write_job(job);
      next_job(frame_case, job, $sformatf(
               "%s: next %s job on the %s", what, quad_mode_name(job), set_name(extreme)));
    endtask

    // Reload the odd set offset edges from the edge that sets ERROR, end_length edges after START
    task automatic error_case(ngb_case frame_case, ngb_job_t job, error_end_e kind,
                              int unsigned end_length, int offset, ref bit extreme);
`ifdef NGB_STREAM
      string action = "odd window write";
`else
      string action = "KLOAD_ODD";
`endif
      string what = $sformatf("%s, %s %0d edges from ERROR", error_end_name(kind), action, offset);
      int unsigned start_edge;
      int unsigned writes_before = env.aw_valid_cycles;
      bit accepted;
      start_failing(frame_case, job, kind, int'(end_length) + offset == 2, start_edge);
      odd_reload_at(job, start_edge + end_length + offset, !extreme, what, accepted);
      // No job runs from the edge that sets ERROR on
      if (offset < 0 && accepted)
        log.fail($sformatf("%s: accepted while the job was active", what));
      if (offset >= 0 && !accepted) log.fail($sformatf("%s: refused once the job had ended", what));
      error_end(frame_case, job, kind, start_edge + end_length, writes_before, accepted, extreme,
                what);
    endtask

    task automatic test_error_edge();
      ngb_case frame_case = env.load_case("mixed_64x64");
      ngb_job_t job = new_quad_job(frame_case, 1'b0);
      bit extreme = 1'b0;
      int unsigned start_edge;
      int unsigned write_length;
      bring_up_both(job);

      log.note("odd reload on and after the ERROR edge of a failed check, two edges after START");
      error_case(frame_case, job, END_SIZE, 2, 0, extreme);
      error_case(frame_case, job, END_SIZE, 2, 1, extreme);
      error_case(frame_case, job, END_KERNELS, 2, 0, extreme);

      log.note("measure a quad job whose first odd image burst gets SLVERR");
      void'(env.board.predict(frame_case, job));
      start_failing(frame_case, job, END_ODD_WRITE, 1'b0, start_edge);
      finish_job(frame_case, job, IRQ_ERROR, "quad job with a failing odd write to measure");
      write_length = status_edge() - start_edge;
      env.expect_error(CAUSE_WRITE, env.writer.first_error_address, "quad job to measure");
      env.write(REG_ERR_CAUSE, 0);
      env.writer.error_ranges.delete();
      log.note($sformatf("ERROR set %0d edges after START", write_length));

      log.note("odd reload on the edges around the ERROR edge of the failing odd write");
      for (int offset = -1; offset <= 1; offset++)
        error_case(frame_case, job, END_ODD_WRITE, write_length, offset, extreme);
      env.job_on_case(frame_case, job, {"plain quad job on the ", set_name(extreme)});
    endtask

`ifndef NGB_STREAM
    //-------------------------------------------------------------------------
    // Kernel loads of the memory build on measured edges
    //-------------------------------------------------------------------------
    function string command_name(bit [31:0] command);
      return command == CMD_KLOAD_ODD ? "KLOAD_ODD" : "KLOAD";
    endfunction

    function bit [31:0] own_bit(bit [31:0] command);
      return command == CMD_KLOAD_ODD ? KVALID_ODD : KVALID_EVEN;
    endfunction

    // Place the test set of a command at its base and arm the read model. With failing set,
    // the burst that holds byte FAILING_BYTE of the set returns SLVERR.
    function void arm_load(ngb_job_t job, bit [31:0] command, bit failing);
      bit [31:0] base = command == CMD_KLOAD_ODD ? job.odd_kernel_base : job.kernel_base;
      env.reader.error_ranges.delete();
      if (command == CMD_KLOAD_ODD) begin
        arm_odd_reload(job, 1'b0);
      end else begin
        env.place_kernels(first_set, base);
        env.reader.set_kernels(base);
      end
      if (failing)
        env.reader.error_ranges.push_back(beat_error(base + FAILING_BYTE, AXI_RESP_SLVERR));
    endfunction

    function int unsigned unread_bytes(bit [31:0] command);
      return command == CMD_KLOAD_ODD ? env.reader.unread_odd_kernel_bytes() :
          env.reader.unread_kernel_bytes();
    endfunction

    // Name of a case of a failing KLOAD_ODD from KVALID kvalid_before: the fault before and the
    // detail after the KVALID, and the access offset edges after the anchor
    function string kload_odd_name(string fault, bit [31:0] kvalid_before, string detail,
                                   string access, int offset, string anchor);
      return $sformatf(
          "KLOAD_ODD%s from KVALID %0d%s, %s %0d edges after %s",
          fault,
          kvalid_before,
          detail,
          access,
          offset,
          anchor
      );
    endfunction

    // Clear the status and the read faults, set KVALID to kvalid_before and arm a KLOAD_ODD of
    // the odd test set
    task automatic kload_odd_start(ngb_job_t job, bit [31:0] kvalid_before);
      clear_status();
      env.reader.error_ranges.delete();
      env.reader.clear_fault();
      env.write(REG_KVALID, kvalid_before);
      arm_odd_reload(job, 1'b0);
    endtask

    // Arm the test set of a load and issue its command four edges on, with KLOAD_DONE enabled.
    // With chain set the bus is not idled after the command, so the next access may follow.
    task automatic load_command(ngb_job_t job, bit [31:0] command, bit failing, bit chain,
                                string what, output int unsigned command_edge);
      bit [31:0] rdata;
      bit refused;
      arm_load(job, command, failing);
      env.write(REG_IRQ_ENABLE, IRQ_KLOAD_DONE);
      clear_events();
      env.apb.access_at(1'b1, REG_CTRL, command, 4'hF, log.cycle + 4, chain, rdata, refused,
                        command_edge);
      if (refused) log.fail({what, ": command refused"});
    endtask

    // Edges from the command to the edge that sets KLOAD_DONE
    task automatic measure_load(ngb_job_t job, bit [31:0] command, bit failing,
                                output int unsigned length);
      string what = $sformatf(
          "%s%s to measure", failing ? string'("failing ") : string'(""), command_name(command)
      );
      int unsigned command_edge;
      clear_status();
      load_command(job, command, failing, 1'b0, what, command_edge);
      env.wait_irq(40000, what);
      env.wait_idle(40000, what);
      length = status_edge() - command_edge;
      env.expect_irq_status(failing ? IRQ_KLOAD_DONE | IRQ_ERROR : IRQ_KLOAD_DONE, what);
      log.note($sformatf("%s: KLOAD_DONE set %0d edges after the command", what, length));
      env.reader.error_ranges.delete();
      clear_status();
    endtask

    // Check that a load ended on its measured edge
    function void check_end(int unsigned command_edge, int unsigned length, string what);
      if (irq_rise == 0 || status_edge() != command_edge + length)
        log.fail($sformatf(
                 "%s: KLOAD_DONE set %0d edges after the command, %0d when measured",
                 what,
                 irq_rise == 0 ? 0 : status_edge() - command_edge,
                 length
                 ));
    endfunction

    // Restore both sets and KVALID, and run a quad job on them
    task automatic quad_job_after(ngb_case frame_case, ngb_job_t job, string what);
      env.reader.error_ranges.delete();
      env.reader.clear_fault();
      env.reader.error_per_beat = 1'b0;
      env.reader.latency_min = 1;
      env.reader.latency_max = 1;
      clear_status();
      env.board.kernels = first_set;
      env.board.odd_kernels = odd_test_set;
      env.load_kernels(job, env.board.kernels);
      env.load_odd_kernels(job, env.board.odd_kernels);
      env.write(REG_IRQ_ENABLE, 32'hF);
      env.job_on_case(frame_case, job, what);
    endtask

    //-------------------------------------------------------------------------
    // collide_quad_kload_status: STATUS and IRQ_STATUS on the KLOAD_DONE edge of KLOAD_ODD
    //-------------------------------------------------------------------------
    // Read STATUS offset edges from the KLOAD_DONE edge and IRQ_STATUS two edges later, or
    // IRQ_STATUS alone offset edges from it
    task automatic status_case(ngb_job_t job, bit failing, int unsigned length, int offset,
                               bit status_first);
      string what = $sformatf(
          "%sKLOAD_ODD, %s read %0d edges from KLOAD_DONE",
          failing ? string'("failing ") : string'(""),
          status_first ? string'("STATUS") : string'("IRQ_STATUS"),
          offset
      );
      bit [31:0] end_bits = failing ? IRQ_KLOAD_DONE | IRQ_ERROR : IRQ_KLOAD_DONE;
      bit [31:0] status = 0;
      bit [31:0] irq_status;
      bit error;
      bit busy = offset < 0;
      int irq_offset = status_first ? offset + 2 : offset;
      int unsigned command_edge;
      int unsigned status_edge_read = 0;
      int unsigned irq_edge;
      clear_status();
      env.write(REG_KVALID, KVALID_EVEN | KVALID_ODD);
      load_command(job, CMD_KLOAD_ODD, failing, 1'b0, what, command_edge);
      if (status_first) begin
        env.apb.access_at(1'b0, REG_STATUS, 0, 4'h0, command_edge + length + offset, 1'b1, status,
                          error, status_edge_read);
        if (error) log.fail({what, ": STATUS read got PSLVERR"});
      end
      env.apb.access_at(1'b0, REG_IRQ_STATUS, 0, 4'h0, command_edge + length + irq_offset, 1'b0,
                        irq_status, error, irq_edge);
      if (error) log.fail({what, ": IRQ_STATUS read got PSLVERR"});
      env.wait_irq(40000, what);
      env.wait_idle(40000, what);
      check_end(command_edge, length, what);
      log.note($sformatf(
               "%s: STATUS 0x%0h at edge %0d, IRQ_STATUS 0x%0h at edge %0d, KLOAD_DONE at %0d",
               what,
               status,
               status_edge_read,
               irq_status,
               irq_edge,
               status_edge()
               ));
      if (status_first) begin
        // The busy bit is low from the end edge on, PHASE with it
        if (status[1] != busy || status[0] || status[7:4] != (busy ? CODE_KLOAD : 0))
          log.fail($sformatf(
                   "%s: STATUS 0x%0h, expected KLOAD_BUSY %0d and PHASE %0d",
                   what,
                   status,
                   busy,
                   busy ? CODE_KLOAD : 0
                   ));
        if (status[2] != 1'b1)
          log.fail($sformatf("%s: STATUS 0x%0h with KVALID clear", what, status));
        // KVALID_ODD reads as KVALID.ODD, which the load sets on the end edge itself
        if (offset <= 0 && status[8])
          log.fail(
              $sformatf(
              "%s: STATUS 0x%0h with KVALID_ODD set before the edge after the load", what, status));
        if (offset > 0 && status[8] == failing)
          log.fail(
              $sformatf(
              "%s: STATUS 0x%0h, expected KVALID_ODD %0d after the load", what, status, !failing));
        // An IRQ_STATUS read after a STATUS read that shows the bit low shows the end bits
        if (!status[1] && irq_status != end_bits)
          log.fail($sformatf(
                   "%s: IRQ_STATUS 0x%0h after a STATUS read with KLOAD_BUSY low, expected 0x%0h",
                   what,
                   irq_status,
                   end_bits
                   ));
      end
      // The end bits are visible from the edge after the end edge
      if (irq_status != (irq_offset > 0 ? end_bits : 0))
        log.fail($sformatf(
                 "%s: IRQ_STATUS 0x%0h read %0d edges from the end, expected 0x%0h",
                 what,
                 irq_status,
                 irq_offset,
                 irq_offset > 0 ? end_bits : 0
                 ));
      env.expect_irq_status(end_bits, {what, ": at the end"});
      if (!failing && unread_bytes(CMD_KLOAD_ODD) != 0)
        log.fail($sformatf("%s: %0d odd kernel bytes not read", what, unread_bytes(CMD_KLOAD_ODD)));
      env.expect_read(REG_KVALID, failing ? KVALID_EVEN : KVALID_EVEN | KVALID_ODD, {
                      what, ": KVALID"});
      clear_status();
    endtask

    task automatic test_kload_status();
      ngb_case frame_case = env.load_case("mixed_64x64");
      ngb_job_t job = new_quad_job(frame_case, 1'b0);
      int unsigned length;
      bring_up_both(job);
      env.reader.latency_min = LOAD_LATENCY;
      env.reader.latency_max = LOAD_LATENCY;
      foreach (LOAD_OUTCOMES[i]) begin
        bit failing = LOAD_OUTCOMES[i];
        log.note($sformatf(
                 "STATUS and IRQ_STATUS read around the KLOAD_DONE edge of a %s KLOAD_ODD",
                 failing ? string'("failing") : string'("successful")
                 ));
        measure_load(job, CMD_KLOAD_ODD, failing, length);
        for (int offset = -2; offset <= 2; offset++) begin
          status_case(job, failing, length, offset, 1'b1);
          status_case(job, failing, length, offset, 1'b0);
        end
      end
      quad_job_after(frame_case, job, "plain quad job after the loads");
    endtask

    //-------------------------------------------------------------------------
    // collide_quad_kvalid_edges: the edges on which a load clears and sets its KVALID bit
    //-------------------------------------------------------------------------
    // Start a load with KVALID at before, read KVALID on the first edge that an access can reach
    // after the command, and again offset edges from the KLOAD_DONE edge
    task automatic kvalid_case(ngb_job_t job, bit [31:0] command, bit failing,
                               bit [31:0] kvalid_before, int unsigned length, int offset);
      string what = $sformatf(
          "%s%s from KVALID %0d, read %0d edges from KLOAD_DONE",
          failing ? string'("failing ") : string'(""),
          command_name(
              command
          ),
          kvalid_before,
          offset
      );
      bit [31:0] own = own_bit(command);
      bit [31:0] during = kvalid_before & ~own;
      bit [31:0] kvalid_after = failing ? during : during | own;
      bit [31:0] first;
      bit [31:0] around;
      bit error;
      int unsigned command_edge;
      int unsigned first_edge;
      int unsigned around_edge;
      clear_status();
      env.write(REG_KVALID, kvalid_before);
      load_command(job, command, failing, 1'b1, what, command_edge);
      env.apb.access_at(1'b0, REG_KVALID, 0, 4'h0, command_edge + 2, 1'b0, first, error,
                        first_edge);
      if (error) log.fail({what, ": KVALID read got PSLVERR"});
      env.apb.access_at(1'b0, REG_KVALID, 0, 4'h0, command_edge + length + offset, 1'b0, around,
                        error, around_edge);
      if (error) log.fail({what, ": KVALID read got PSLVERR"});
      env.wait_irq(40000, what);
      env.wait_idle(40000, what);
      check_end(command_edge, length, what);
      log.note($sformatf(
               "%s: KVALID %0d two edges after the command, %0d at edge %0d, KLOAD_DONE at %0d",
               what,
               first,
               around,
               around_edge - command_edge,
               status_edge() - command_edge
               ));
      // The own bit is clear from the accepting edge, the other bit as it was throughout
      if (first != during)
        log.fail($sformatf(
                 "%s: KVALID %0d two edges after the command, expected %0d", what, first, during));
      // A read on the end edge shows the register as it was before that edge
      if (around != (offset > 0 ? kvalid_after : during))
        log.fail($sformatf(
                 "%s: KVALID %0d read %0d edges from KLOAD_DONE, expected %0d",
                 what,
                 around,
                 offset,
                 offset > 0 ? kvalid_after : during
                 ));
      env.expect_irq_status(failing ? IRQ_KLOAD_DONE | IRQ_ERROR : IRQ_KLOAD_DONE, what);
      env.expect_read(REG_KVALID, kvalid_after, {what, ": KVALID at the end"});
      env.expect_read(REG_STATUS, {23'b0, kvalid_after[1], 5'b0, kvalid_after[0], 2'b0}, {
                      what, ": STATUS"});
      if (!failing && unread_bytes(command) != 0)
        log.fail($sformatf("%s: %0d kernel bytes not read", what, unread_bytes(command)));
      clear_status();
    endtask

    task automatic test_kvalid_edges();
      ngb_case frame_case = env.load_case("mixed_64x64");
      ngb_job_t job = new_quad_job(frame_case, 1'b0);
      bit [31:0] commands[2] = '{CMD_KLOAD_ODD, CMD_KLOAD};
      bring_up_both(job);
      env.reader.latency_min = LOAD_LATENCY;
      env.reader.latency_max = LOAD_LATENCY;
      foreach (commands[c])
        foreach (LOAD_OUTCOMES[i]) begin
          bit failing = LOAD_OUTCOMES[i];
          int unsigned length;
          log.note($sformatf(
                   "KVALID read after a %s %s from every KVALID value",
                   failing ? string'("failing") : string'("successful"),
                   command_name(
                       commands[c]
                   )
                   ));
          measure_load(job, commands[c], failing, length);
          for (int kvalid_before = 0; kvalid_before < 4; kvalid_before++)
          for (int offset = -1; offset <= 1; offset++)
          kvalid_case(job, commands[c], failing, kvalid_before, length, offset);
        end
      quad_job_after(frame_case, job, "plain quad job after the loads");
    endtask

    //-------------------------------------------------------------------------
    // collide_quad_kernel_bases: the base of one set written during the load of the other
    //-------------------------------------------------------------------------
    // Run a load while the base of the other set is written delay edges after its command,
    // then load the other set from the new base and run a quad job on both sets
    task automatic base_case(ngb_case frame_case, inout ngb_job_t job, input bit [31:0] command,
                             int unsigned delay, ref bit negated, ref bit extreme);
      bit odd = command == CMD_KLOAD_ODD;
      bit [31:0] other_command = odd ? CMD_KLOAD : CMD_KLOAD_ODD;
      bit [13:0] other_register = odd ? REG_KERNEL_BASE : 14'(REG_ODD_KERNEL_BASE);
      bit [31:0] other_base = (odd ? job.kernel_base : job.odd_kernel_base) ^ BASE_MOVE;
      string what = $sformatf(
          "%s with %s written %0d edges after it",
          command_name(
              command
          ),
          odd ? string'("KERNEL_BASE") : string'("ODD_KERNEL_BASE"),
          delay
      );
      bit [31:0] rdata;
      bit [31:0] status;
      bit error;
      int unsigned command_edge;
      int unsigned write_edge;
      clear_status();
      env.write(REG_IRQ_ENABLE, 32'hF);

      // Load this set from its own base, the other set changed
      if (odd) begin
        arm_odd_reload(job, !extreme);
      end else begin
        if (negated) env.place_kernels(first_set, job.kernel_base);
        else env.place_kernels(second_set, job.kernel_base);
        env.reader.set_kernels(job.kernel_base);
      end
      env.apb.access_at(1'b1, REG_CTRL, command, 4'hF, log.cycle + 4, delay == 2, rdata, error,
                        command_edge);
      if (error) log.fail({what, ": command refused"});
      env.apb.access_at(1'b1, other_register, other_base, 4'hF, command_edge + delay, 1'b0, rdata,
                        error, write_edge);
      if (error) log.fail({what, ": base write got PSLVERR"});
      env.read(REG_STATUS, status);
      if (!status[1])
        log.fail($sformatf("%s: the load had ended before the base write was checked", what));
      env.expect_read(other_register, other_base, {what, ": base read back during the load"});
      env.wait_irq(40000, what);
      env.wait_idle(40000, what);
      env.expect_irq_status(IRQ_KLOAD_DONE, what);
      env.expect_read(REG_ERR_CAUSE, 0, {what, ": ERR_CAUSE"});
      if (unread_bytes(command) != 0)
        log.fail($sformatf(
                 "%s: %0d bytes of the set not read from its own base", what, unread_bytes(command)
                 ));
      if (odd) extreme = !extreme;
      else negated = !negated;
      env.expect_read(other_register, other_base, {what, ": base read back after the load"});

      // Load the other set, changed too, from the base written during the first load
      log.note($sformatf(
               "%s: %s from the new base 0x%08h", what, command_name(other_command), other_base));
      if (odd) begin
        job.kernel_base = other_base;
        if (negated) env.place_kernels(first_set, other_base);
        else env.place_kernels(second_set, other_base);
        env.reader.set_kernels(other_base);
      end else begin
        job.odd_kernel_base = other_base;
        arm_odd_reload(job, !extreme);
      end
      env.write(REG_CTRL, other_command);
      env.wait_irq(40000, {what, ": second load"});
      env.wait_idle(40000, {what, ": second load"});
      env.expect_irq_status(IRQ_KLOAD_DONE, {what, ": second load"});
      if (unread_bytes(other_command) != 0)
        log.fail($sformatf(
                 "%s: %0d bytes of the other set not read from the new base",
                 what,
                 unread_bytes(
                     other_command
                 )
                 ));
      if (odd) negated = !negated;
      else extreme = !extreme;
      env.expect_read(REG_KVALID, KVALID_EVEN | KVALID_ODD, {what, ": KVALID"});

      // Filter with both new sets
      env.board.kernels = negated ? second_set : first_set;
      env.board.odd_kernels = extreme ? odd_extreme_set : odd_test_set;
      env.write_job(job);
      next_job(frame_case, job, $sformatf(
               "%s: %s job on the %s even set and the %s",
               what,
               quad_mode_name(
                   job
               ),
               negated ? string'("negated") : string'("first"),
               set_name(
                   extreme
               )
               ));
    endtask

    task automatic test_kernel_bases();
      ngb_case frame_case = env.load_case("mixed_64x64");
      ngb_job_t job = new_quad_job(frame_case, 1'b0);
      bit negated = 1'b0;
      bit extreme = 1'b0;
      int unsigned delays[2] = '{2, 300};
      bring_up_both(job);
      foreach (delays[i]) begin
        log.note($sformatf("KERNEL_BASE written %0d edges after KLOAD_ODD", delays[i]));
        base_case(frame_case, job, CMD_KLOAD_ODD, delays[i], negated, extreme);
        log.note($sformatf("ODD_KERNEL_BASE written %0d edges after KLOAD", delays[i]));
        base_case(frame_case, job, CMD_KLOAD, delays[i], negated, extreme);
      end
    endtask

    //-------------------------------------------------------------------------
    // collide_quad_kload_align: the ALIGN error of KLOAD_ODD two edges after the command
    //-------------------------------------------------------------------------
    typedef enum int {
      ALIGN_READ_LOG,
      ALIGN_CLEAR_LOG,
      ALIGN_READ_IRQ,
      ALIGN_READ_STATUS
    } align_access_e;

    function string align_access_name(align_access_e access);
      case (access)
        ALIGN_READ_LOG: return "ERR_CAUSE read";
        ALIGN_CLEAR_LOG: return "ERR_CAUSE clear";
        ALIGN_READ_IRQ: return "IRQ_STATUS read";
        default: return "STATUS read";
      endcase
    endfunction

    // KLOAD_ODD with ODD_KERNEL_BASE bit 2 set and KVALID at before, and one access offset edges
    // after it. With log_full the log holds SIZE from an earlier START.
    task automatic align_case(ngb_job_t job, align_access_e access, int offset, bit log_full,
                              bit [31:0] kvalid_before);
      string what = kload_odd_name(
          " misaligned",
          kvalid_before,
          log_full != 0 ? string'(", log full") : string'(""),
          align_access_name(
              access
          ),
          offset,
          "it"
      );
      log_entry_t errors[$];
      log_entry_t entry;
      int unsigned ar_before;
      int unsigned command_edge;
      int unsigned access_edge;
      int unsigned clear_edge = 0;
      bit [13:0] address = access == ALIGN_READ_IRQ ? REG_IRQ_STATUS :
          access == ALIGN_READ_STATUS ? REG_STATUS : REG_ERR_CAUSE;
      bit [31:0] rdata;
      bit [31:0] value;
      bit [31:0] status;
      bit [31:0] cause;
      bit [31:0] error_address;
      bit [31:0] expected;
      bit [31:0] expected_address;
      bit error;
      clear_status();
      if (log_full) begin
        fill_log_with_size(errors);
        env.write_job(job);
      end
      env.write(REG_KVALID, kvalid_before);
      env.write(REG_ODD_KERNEL_BASE, job.odd_kernel_base | 4);
      env.write(REG_IRQ_ENABLE, IRQ_ERROR);
      ar_before = env.ar_valid_cycles;
      clear_events();
      env.apb.access_at(1'b1, REG_CTRL, CMD_KLOAD_ODD, 4'hF, log.cycle + 4, offset == 2, rdata,
                        error, command_edge);
      if (error) log.fail({what, ": KLOAD_ODD refused"});
      env.apb.access_at(access == ALIGN_CLEAR_LOG, address, 0, 4'hF, command_edge + offset, 1'b0,
                        value, error, access_edge);
      if (error) log.fail({what, ": access got PSLVERR"});
      if (access == ALIGN_CLEAR_LOG) clear_edge = access_edge;
      env.wait_cycles(8);
      env.read(REG_IRQ_STATUS, status);
      env.read(REG_ERR_CAUSE, cause);
      env.read(REG_ERR_ADDR, error_address);
      log.note($sformatf(
               "%s: read 0x%0h at edge %0d, ERROR at %0d, IRQ_STATUS 0x%0h ERR_CAUSE 0x%0h",
               what,
               value,
               access_edge - command_edge,
               irq_rise == 0 ? 0 : status_edge() - command_edge,
               status,
               cause
               ));
      if (irq_rise == 0 || status_edge() != command_edge + 2)
        log.fail($sformatf(
                 "%s: ERROR set %0d edges after KLOAD_ODD, expected 2",
                 what,
                 irq_rise == 0 ? 0 : status_edge() - command_edge
                 ));
      if (status != (IRQ_ERROR | IRQ_KLOAD_DONE))
        log.fail($sformatf("%s: IRQ_STATUS 0x%0h, expected ERROR and KLOAD_DONE", what, status));

      // The failed check is logged on the edge that sets ERROR
      entry.log_edge = command_edge + 2;
      entry.cause = CAUSE_ALIGN;
      entry.address = 0;
      errors.push_back(entry);
      case (access)
        ALIGN_READ_LOG: begin
          expected = model_log(errors, 0, access_edge, expected_address);
          if (value != expected)
            log.fail($sformatf("%s: ERR_CAUSE read 0x%0h, expected 0x%0h", what, value, expected));
        end
        ALIGN_READ_IRQ: begin
          expected = access_edge > command_edge + 2 ? IRQ_ERROR | IRQ_KLOAD_DONE : 0;
          if (value != expected)
            log.fail($sformatf("%s: IRQ_STATUS read 0x%0h, expected 0x%0h", what, value, expected));
        end
        ALIGN_READ_STATUS: begin
          expected = {23'b0, 1'b0, 5'b0, kvalid_before[0], 2'b0};
          if (value != expected)
            log.fail($sformatf("%s: STATUS read 0x%0h, expected 0x%0h", what, value, expected));
        end
        default: ;
      endcase
      expected = model_log(errors, clear_edge, 32'hFFFF_FFFF, expected_address);
      if (cause != expected || error_address != expected_address)
        log.fail($sformatf(
                 "%s: ERR_CAUSE 0x%0h ERR_ADDR 0x%08h at the end, expected 0x%0h at 0x%08h",
                 what,
                 cause,
                 error_address,
                 expected,
                 expected_address
                 ));
      env.expect_read(REG_KVALID, kvalid_before & KVALID_EVEN, {what, ": KVALID"});
      if (env.ar_valid_cycles != ar_before) log.fail($sformatf("%s: read traffic", what));
      env.write(REG_ODD_KERNEL_BASE, job.odd_kernel_base);
      clear_status();
    endtask

    task automatic test_kload_align();
      ngb_case frame_case = env.load_case("mixed_64x64");
      ngb_job_t job = new_quad_job(frame_case, 1'b0);
      int unsigned index = 0;
      bring_up_both(job);
      for (int full = 0; full <= 1; full++)
        for (int access = 0; access < 4; access ++) begin
          log.note($sformatf(
                   "%s on the edges after a misaligned KLOAD_ODD%s",
                   align_access_name(
                       align_access_e'(access)
                   ),
                   full != 0 ? string'(", with the log full") : string'("")
                   ));
          for (int offset = 2; offset <= 4; offset++) begin
            align_case(job, align_access_e'(access), offset, full != 0,
                       index % 2 == 0 ? 32'h3 : 32'h2);
            index++;
          end
        end
      quad_job_after(frame_case, job, "plain quad job after the misaligned loads");
    endtask

    //-------------------------------------------------------------------------
    // collide_quad_kload_faults: read faults of KLOAD_ODD that set PROTOCOL or OVERFLOW
    //-------------------------------------------------------------------------
    // KLOAD_ODD from KVALID before with an R beat that arrives with no burst outstanding, with
    // or without SLVERR, and a read or clear of ERR_CAUSE offset edges after that beat
    task automatic stray_case(ngb_job_t job, bit with_slverr, int offset, bit clear,
                              bit [31:0] kvalid_before);
      string what = kload_odd_name(
          "",
          kvalid_before,
          with_slverr ? string'(", stray beat with SLVERR") : string'(", stray beat"),
          clear ? string'("clear") : string'("read"),
          offset,
          "it"
      );
      int unsigned release_edge;
      int unsigned access_edge;
      int unsigned beats_before = env.reader.error_beats;
      bit [31:0] rdata;
      bit [31:0] status;
      bit [31:0] cause;
      bit [31:0] address;
      bit logged;
      bit error;
      kload_odd_start(job, kvalid_before);
      env.reader.arm_fault(READ_FAULT_STRAY_BEAT, job.odd_kernel_base, 0, with_slverr);
      env.write(REG_IRQ_ENABLE, IRQ_ERROR);
      clear_events();
      start_held(CHANNEL_STRAY, CMD_KLOAD_ODD, job, 30, what, release_edge);
      if (release_edge == 0) begin
        env.reader.clear_fault();
        return;
      end
      release_with_access(CHANNEL_STRAY, release_edge, clear, REG_ERR_CAUSE, 0,
                          release_edge + offset, 1'b0, error, rdata, access_edge);
      if (error) log.fail({what, ": the access got PSLVERR"});
      env.wait_irq(40000, what);
      env.wait_idle(40000, what);
      env.read(REG_IRQ_STATUS, status);
      env.read(REG_ERR_CAUSE, cause);
      env.read(REG_ERR_ADDR, address);
      log.note($sformatf(
               "%s: stray beat at edge %0d, access at %0d, ERROR at %0d, read 0x%0h, IRQ_STATUS 0x%0h ERR_CAUSE 0x%0h ERR_ADDR 0x%08h",
               what,
               env.reader.fault_cycle,
               access_edge,
               status_edge(),
               rdata,
               status,
               cause,
               address
               ));
      if (env.reader.fault_cycle != int'(release_edge))
        log.fail($sformatf(
                 "%s: stray beat taken at edge %0d, expected %0d",
                 what,
                 env.reader.fault_cycle,
                 release_edge
                 ));
      if (env.reader.error_beats != beats_before)
        log.fail($sformatf(
                 "%s: %0d burst beats failed besides the stray one",
                 what,
                 env.reader.error_beats - beats_before
                 ));
      if (status != (IRQ_ERROR | IRQ_KLOAD_DONE))
        log.fail($sformatf("%s: IRQ_STATUS 0x%0h, expected ERROR and KLOAD_DONE", what, status));
      if (status_edge() < release_edge + 2)
        log.fail($sformatf(
                 "%s: ERROR set at edge %0d, before the logging edge %0d",
                 what,
                 status_edge(),
                 release_edge + 2
                 ));
      // Logged once as PROTOCOL at address 0, two edges after the beat
      if (!clear && rdata != (offset <= 2 ? 0 : 32'(CAUSE_PROTOCOL)))
        log.fail($sformatf(
                 "%s: read 0x%0h, expected %s",
                 what,
                 rdata,
                 offset <= 2 ? string'("the empty log") : string'("PROTOCOL alone")
                 ));
      logged = !clear || offset <= 2;
      if (cause != (logged ? 32'(CAUSE_PROTOCOL) : 0) || address != 0)
        log.fail($sformatf(
                 "%s: ERR_CAUSE 0x%0h ERR_ADDR 0x%08h at the end, expected %s",
                 what,
                 cause,
                 address,
                 logged ? string'("PROTOCOL alone at 0") : string'("an empty log")
                 ));
      env.expect_read(REG_KVALID, kvalid_before & KVALID_EVEN, {what, ": KVALID"});
      if (env.reader.bursts.size() != 0)
        log.fail($sformatf(
                 "%s: %0d read bursts outstanding after the end", what, env.reader.bursts.size()));
      env.reader.clear_fault();
      hold_channel(CHANNEL_STRAY, 0);
      clear_status();
    endtask

    // KLOAD_ODD from KVALID before with two failing beats: beats 0 and gap of the first burst,
    // or the last beat of the first burst and the first beat of the second, gap edges apart.
    // Read or clear ERR_CAUSE offset edges after the first failing beat. Return the read value.
    task automatic burst_case(ngb_job_t job, bit one_burst, int unsigned gap, int offset, bit clear,
                              bit [31:0] kvalid_before, output bit [31:0] read_value);
      string what = kload_odd_name(
          "",
          kvalid_before,
          $sformatf(
              ", %s %0d edges after the first",
              one_burst ? string'("second failing beat of the burst") :
                  string'("failing beat of the next burst"),
              gap
          ),
          clear ? string'("clear") : string'("read"),
          offset,
          "the first"
      );
      log_entry_t errors[$];
      log_entry_t entry;
      int unsigned start;
      int unsigned release_edge;
      int unsigned first_index;
      int unsigned first_edge;
      int unsigned access_edge;
      int unsigned clear_edge = 0;
      int unsigned read_edge = 0;
      int unsigned beats_before = env.reader.error_beats;
      int unsigned indexes[2];
      bit [31:0] unused;
      bit [31:0] status;
      bit [31:0] cause;
      bit [31:0] address;
      bit [31:0] expected;
      bit [31:0] expected_address;
      bit error;
      read_value = 0;
      kload_odd_start(job, kvalid_before);
      env.write(REG_IRQ_ENABLE, IRQ_ERROR);
      clear_events();

      // Hold R until two bursts wait
      hold_channel(CHANNEL_READ_DATA, 32'hFFFF_FFFF);
      env.write(REG_CTRL, CMD_KLOAD_ODD);
      start = log.cycle;
      while (env.reader.bursts.size() < 2 && log.cycle - start < 40000) env.wait_cycles(1);
      if (env.reader.bursts.size() < 2) begin
        log.fail({what, ": fewer than two read bursts waited"});
        hold_channel(CHANNEL_READ_DATA, 0);
        return;
      end
      release_edge  = log.cycle + 30;

      // Fail two beats, the second with DECERR
      entry.cause   = CAUSE_KERNEL_READ;
      entry.address = env.reader.bursts[0].address;
      if (one_burst) begin
        if (gap == 0 || gap > env.reader.bursts[0].length)
          log.fail($sformatf(
                   "%s: beat %0d is not in the first burst of %0d beats",
                   what,
                   gap,
                   env.reader.bursts[0].length + 1
                   ));
        first_index = 0;
        indexes = '{0, gap};
        env.reader.error_ranges.push_back(beat_error(entry.address, AXI_RESP_SLVERR));
        env.reader.error_ranges.push_back(beat_error(entry.address + 8 * gap, AXI_RESP_DECERR));
      end else begin
        first_index = env.reader.bursts[0].length;
        indexes = '{first_index, first_index + 1};
        env.reader.error_ranges.push_back(beat_error(
                                          entry.address + 8 * first_index, AXI_RESP_SLVERR));
        env.reader.error_ranges.push_back(beat_error(env.reader.bursts[1].address, AXI_RESP_DECERR
                                          ));
      end
      first_edge = release_edge + first_index;
      entry.log_edge = first_edge + 2;
      errors.push_back(entry);
      // A failing beat of another burst is a new error, a later one of the same burst is not
      if (!one_burst) begin
        entry.log_edge = first_edge + gap + 2;
        entry.address  = env.reader.bursts[1].address;
        errors.push_back(entry);
      end
      env.reader.error_per_beat = 1'b1;

      // Release R and place the access
      fork
        release_twice(CHANNEL_READ_DATA, release_edge, first_edge, one_burst ? 0 : gap);
        env.apb.access_at(clear, REG_ERR_CAUSE, 0, 4'hF, int'(first_edge) + offset, 1'b0,
                          read_value, error, access_edge);
      join
      if (error) log.fail({what, ": the access got PSLVERR"});
      if (clear) clear_edge = access_edge;
      else read_edge = access_edge;
      env.wait_irq(40000, what);
      env.wait_idle(40000, what);
      env.read(REG_IRQ_STATUS, status);
      env.read(REG_ERR_CAUSE, cause);
      env.read(REG_ERR_ADDR, address);
      log.note($sformatf(
               "%s: failing beats at edges %0d and %0d, access at %0d gave 0x%0h, ERROR at %0d, ERR_CAUSE 0x%0h ERR_ADDR 0x%08h",
               what,
               r_edges.size() > indexes[0] ? r_edges[indexes[0]] : 0,
               r_edges.size() > indexes[1] ? r_edges[indexes[1]] : 0,
               access_edge,
               read_value,
               status_edge(),
               cause,
               address
               ));

      // Check the failing beats and the status
      if (env.reader.error_beats - beats_before != 2)
        log.fail($sformatf(
                 "%s: %0d failing beats, expected 2", what, env.reader.error_beats - beats_before));
      for (int i = 0; i < 2; i++) begin
        int unsigned expected_edge = first_edge + (i == 0 ? 0 : gap);
        if (r_edges.size() <= indexes[i] || r_edges[indexes[i]] != expected_edge)
          log.fail($sformatf(
                   "%s: failing beat %0d at edge %0d, expected %0d",
                   what,
                   i + 1,
                   r_edges.size() > indexes[i] ? r_edges[indexes[i]] : 0,
                   expected_edge
                   ));
      end
      if (status != (IRQ_ERROR | IRQ_KLOAD_DONE))
        log.fail($sformatf("%s: IRQ_STATUS 0x%0h, expected ERROR and KLOAD_DONE", what, status));
      if (status_edge() < errors[errors.size()-1].log_edge)
        log.fail($sformatf(
                 "%s: ERROR set at edge %0d, before the logging edge %0d of the last error",
                 what,
                 status_edge(),
                 errors[errors.size()-1].log_edge
                 ));

      // Check the read and the log at the end against the rules
      if (!clear) begin
        expected = model_log(errors, 0, read_edge, unused);
        if (read_value != expected)
          log.fail($sformatf(
                   "%s: read at edge %0d gave 0x%0h, expected 0x%0h",
                   what,
                   read_edge,
                   read_value,
                   expected
                   ));
      end
      expected = model_log(errors, clear_edge, 32'hFFFF_FFFF, expected_address);
      if (cause != expected || address != expected_address)
        log.fail($sformatf(
                 "%s: ERR_CAUSE 0x%0h ERR_ADDR 0x%08h at the end, expected 0x%0h at 0x%08h",
                 what,
                 cause,
                 address,
                 expected,
                 expected_address
                 ));
      env.expect_read(REG_KVALID, kvalid_before & KVALID_EVEN, {what, ": KVALID"});
      if (env.reader.bursts.size() != 0)
        log.fail($sformatf(
                 "%s: %0d read bursts outstanding after the end", what, env.reader.bursts.size()));
      env.reader.error_ranges.delete();
      env.reader.error_per_beat = 1'b0;
      hold_channel(CHANNEL_READ_DATA, 0);
      clear_status();
    endtask

    // Read, then clear, the log on each edge from the first failing beat to 4 edges after the
    // second. Return the first read offset that shows OVERFLOW, -1 for none.
    task automatic burst_sweep(ngb_job_t job, bit one_burst, int unsigned gap,
                               output int first_overflow);
      bit [31:0] read_value;
      first_overflow = -1;
      for (int offset = 0; offset <= int'(gap) + 4; offset++) begin
        burst_case(job, one_burst, gap, offset, 1'b0, offset % 2 == 0 ? 32'h3 : 32'h2, read_value);
        if (read_value[8] && first_overflow < 0) first_overflow = offset;
      end
      for (int offset = 0; offset <= int'(gap) + 4; offset++)
        burst_case(job, one_burst, gap, offset, 1'b1, offset % 2 == 0 ? 32'h2 : 32'h3, read_value);
    endtask

    task automatic test_kload_faults();
      ngb_case frame_case = env.load_case("mixed_64x64");
      ngb_job_t job = new_quad_job(frame_case, 1'b0);
      int unsigned gaps[2] = '{1, 3};
      int first_overflow;
      bring_up_both(job);

      log.note("KLOAD_ODD with an R beat that arrives with no burst outstanding");
      for (int slverr = 0; slverr <= 1; slverr++)
        for (int clear = 0; clear <= 1; clear++)
          for (int offset = 0; offset <= 5; offset++)
            stray_case(job, slverr != 0, offset, clear != 0, offset % 2 == 0 ? 32'h3 : 32'h2);

      log.note("KLOAD_ODD with a second failing beat of one burst, 8 edges after the first");
      burst_sweep(job, 1'b1, 8, first_overflow);
      if (first_overflow >= 0)
        log.fail($sformatf(
                 "second failing beat of one burst: OVERFLOW read %0d edges after the first",
                 first_overflow
                 ));

      foreach (gaps[i]) begin
        log.note(
            $sformatf(
            "KLOAD_ODD with a failing beat of the next burst %0d edges after the first", gaps[i]));
        burst_sweep(job, 1'b0, gaps[i], first_overflow);
        log.note($sformatf(
                 "OVERFLOW first read %0d edges after the first failing beat", first_overflow));
        // The second error sets OVERFLOW on its logging edge, so the read after it shows it
        if (first_overflow != int'(gaps[i]) + 3)
          log.fail($sformatf(
                   "failing beat of the next burst %0d edges after the first: OVERFLOW first read at offset %0d, expected %0d",
                   gaps[i],
                   first_overflow,
                   gaps[i] + 3
                   ));
      end
      quad_job_after(frame_case, job, "plain quad job after the failed loads");
    endtask
`endif

  endclass

endpackage
