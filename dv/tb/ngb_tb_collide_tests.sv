// Ningbo-GFB collision tests
package ngb_tb_collide_tests_pkg;
  import ngb_pkg::*;
  import ngb_tb_pkg::*;

  class ngb_collide_tests;
    virtual ngb_tb_if vif;
    ngb_env env;
    ngb_log log;
    string test_name;
    int unsigned seed;

    // Port events, stamped with the edge that sees them
    int unsigned irq_rise;
    int unsigned b_first_edge;
    int unsigned b_last_edge;
    int unsigned b_handshakes;
    int unsigned b_edges[$];
    int unsigned r_first_edge;
    int unsigned r_handshakes;
    int unsigned r_edges[$];
    int unsigned t_second_edge;
    int unsigned t_handshakes;
    int unsigned t_edges[$];
    // Edges with a read burst outstanding and no R beat offered
    int unsigned read_idle_edges;
    bit stall_b_when_written;

    function new(virtual ngb_tb_if vif);
      string case_directory;
      this.vif = vif;
      if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
      if (!$value$plusargs("CASES=%s", case_directory)) case_directory = "dv/tests/cases";
      if (!$value$plusargs("SEED=%d", seed)) seed = 1;
      env = new(vif, seed, case_directory);
      log = env.log;
      stall_b_when_written = 1'b0;
      read_idle_edges = 0;
    endfunction

    // Tests of this class
    static function bit owns(string name);
      return (name.len() > 8 && name.substr(0, 7) == "collide_") ||
          (name.len() > 15 && name.substr(0, 14) == "stream_collide_");
    endfunction

    // Fail a test that the other build runs
    function void build_only(string build);
      log.fail($sformatf("%s runs in the %s build only", test_name, build));
    endfunction

    // Dispatch on +TEST
    task automatic run();
      fork
        env.run_clock();
        watch();
      join_none
      log.note($sformatf("test %s, seed %0d", test_name, seed));
      if (!env.board.load_kernels({env.case_directory, "/kernels.hex"})) env.finish();
      env.cycle_limit = 4_000_000;
      case (test_name)
        "collide_irq_clear", "stream_collide_irq_clear": test_irq_clear();
        "collide_error_log": test_error_log();
        "collide_abort_error": test_abort_error();
        "collide_abort_end": test_abort_end();
        "collide_qchannel_denied", "stream_collide_qchannel_denied": test_qchannel_denied();
        "stream_collide_window": test_window_stopped();
        "stream_collide_qchannel_start": test_qchannel_start();
`ifndef NGB_STREAM
        // Run the tests of this build and fail those of the other
        "collide_abort_read_error": test_abort_read_error();
        "collide_kload_registers": test_kload_registers();
        "collide_read_overflow": test_read_overflow();
        "collide_log_timing": test_log_timing();
        "collide_log_timing_read": test_log_timing_read();
        "collide_log_timing_decerr": test_log_timing_decerr();
        "collide_log_timing_protocol": test_log_timing_protocol();
        "collide_log_overflow": test_log_overflow();
        "collide_log_loss": test_log_loss();
        "collide_log_timing_kernel": test_log_timing_kernel();
        "collide_log_timing_both": test_log_timing_both();
        "collide_log_overflow_late": test_log_overflow_late();
        "collide_log_kernel_errors": test_log_kernel_errors();
        "collide_log_burst_clear": test_log_burst_clear();
        "collide_log_backpressure": test_log_backpressure();
        "collide_qchannel_kload": test_qchannel_kload();
        "stream_collide_abort_frame", "stream_collide_log_timing", "stream_collide_log_overflow",
            "stream_collide_log_loss":
        build_only("stream");
`else
        "stream_collide_abort_frame": test_abort_frame_error();
        "stream_collide_log_timing": test_log_timing_stream();
        "stream_collide_log_overflow": test_log_overflow_stream();
        "stream_collide_log_loss": test_log_loss();
        "collide_abort_read_error", "collide_kload_registers", "collide_read_overflow",
            "collide_log_timing", "collide_log_timing_read", "collide_log_timing_decerr",
            "collide_log_timing_protocol", "collide_log_overflow", "collide_log_loss",
            "collide_log_timing_kernel", "collide_log_timing_both", "collide_log_overflow_late",
            "collide_log_kernel_errors", "collide_log_burst_clear", "collide_log_backpressure",
            "collide_qchannel_kload":
        build_only("memory");
`endif
        default: log.fail($sformatf("unknown collision test '%s'", test_name));
      endcase
      env.wait_cycles(10);
      env.finish();
    endtask

    //-------------------------------------------------------------------------
    // Helpers
    //-------------------------------------------------------------------------
    // Record o_irq rises and B handshakes. A sample taken at READ_TIME after falling edge k sees
    // the outputs of rising edge k - 1 and the inputs that rising edge k will take.
    task automatic watch();
      bit irq_before = 1'b0;
      forever begin
        @(negedge vif.clk);
        #READ_TIME;
        if (vif.irq === 1'b1 && !irq_before && irq_rise == 0) irq_rise = log.cycle - 1;
        irq_before = vif.irq === 1'b1;
        if (vif.rst_n === 1'b1 && vif.bvalid === 1'b1 && vif.bready === 1'b1) begin
          if (b_handshakes == 0) b_first_edge = log.cycle;
          b_last_edge = log.cycle;
          b_handshakes++;
          b_edges.push_back(log.cycle);
        end
        if (vif.rst_n === 1'b1 && vif.rvalid === 1'b1 && vif.rready === 1'b1) begin
          if (r_handshakes == 0) r_first_edge = log.cycle;
          r_handshakes++;
          r_edges.push_back(log.cycle);
        end
        if (vif.rst_n === 1'b1 && vif.tvalid === 1'b1 && vif.tready === 1'b1) begin
          t_handshakes++;
          t_edges.push_back(log.cycle);
          if (t_handshakes == 2) t_second_edge = log.cycle;
        end
        if (vif.rst_n === 1'b1 && env.reader.bursts.size() != 0 && vif.rvalid !== 1'b1)
          read_idle_edges++;
        // Hold every further write response once the image and map are complete
        if (stall_b_when_written && env.writer.unwritten_bytes() == 0) begin
          env.writer.b_stall_until = 32'hFFFF_FFFF;
          stall_b_when_written = 1'b0;
        end
      end
    endtask

    // Clear the event stamps before an action
    function void clear_events();
      irq_rise = 0;
      b_first_edge = 0;
      b_last_edge = 0;
      b_handshakes = 0;
      b_edges.delete();
      r_first_edge = 0;
      r_handshakes = 0;
      r_edges.delete();
      t_second_edge = 0;
      t_handshakes  = 0;
      t_edges.delete();
    endfunction

    // Edge at which the status bit behind o_irq was set. o_irq rises one edge after the status.
    function int unsigned status_edge();
      return irq_rise - 1;
    endfunction

    // Port channels that a test holds and then releases at one edge
    typedef enum int {
      CHANNEL_WRITE_RESPONSE,
      CHANNEL_READ_DATA,
      CHANNEL_STREAM,
      CHANNEL_STRAY
    } channel_e;

    function string channel_beat(channel_e channel);
      case (channel)
        CHANNEL_WRITE_RESPONSE: return "error response";
        CHANNEL_READ_DATA: return "failing read beat";
        CHANNEL_STRAY: return "R beat with no burst outstanding";
        default: return "malformed stream beat";
      endcase
    endfunction

    // Hold the channel up to edge last_held, and release it after
    function void hold_channel(channel_e channel, int unsigned last_held);
      case (channel)
        CHANNEL_WRITE_RESPONSE: env.writer.b_stall_until = last_held;
        CHANNEL_READ_DATA: env.reader.r_stall_until = last_held;
        CHANNEL_STRAY: env.reader.stray_hold_until = last_held;
        default: env.stream.gap_until = last_held;
      endcase
    endfunction

    // Something waits on the held channel: a write response, a read burst, a stray beat with
    // no burst left outstanding or a ready capture
    function bit channel_waiting(channel_e channel);
      case (channel)
        CHANNEL_WRITE_RESPONSE: return env.writer.responses.size() != 0;
        CHANNEL_READ_DATA: return env.reader.bursts.size() != 0;
        CHANNEL_STRAY: return env.reader.stray_pending && env.reader.bursts.size() == 0;
        default: return vif.tready === 1'b1;
      endcase
    endfunction

    // Fail every burst that the bus model sees issued after edge stop
    function void stop_channel(channel_e channel, int unsigned stop);
      case (channel)
        CHANNEL_WRITE_RESPONSE: env.writer.stop_cycle = stop;
        CHANNEL_READ_DATA, CHANNEL_STRAY: env.reader.stop_cycle = stop;
        default: ;
      endcase
    endfunction

    // Edge that took the first handshake on the channel since clear_events
    function int unsigned channel_first_edge(channel_e channel);
      case (channel)
        CHANNEL_WRITE_RESPONSE: return b_first_edge;
        CHANNEL_READ_DATA: return r_first_edge;
        CHANNEL_STRAY: return env.reader.fault_cycle < 0 ? 0 : env.reader.fault_cycle;
        default: return t_edges.size() == 0 ? 0 : t_edges[0];
      endcase
    endfunction

    function bit [3:0] channel_cause(channel_e channel);
      case (channel)
        CHANNEL_WRITE_RESPONSE: return CAUSE_WRITE;
        CHANNEL_READ_DATA: return CAUSE_READ;
        CHANNEL_STRAY: return CAUSE_PROTOCOL;
        default: return CAUSE_FRAME;
      endcase
    endfunction

    // Write the command with the channel held, and return the edge lead edges after something
    // waits on it. Return 0 if nothing came within the job's bound.
    task automatic start_held(channel_e channel, bit [31:0] command, ngb_job_t job,
                              int unsigned lead, string what, output int unsigned release_edge);
      int unsigned start;
      int unsigned bound = env.job_bound(job);
      release_edge = 0;
      hold_channel(channel, 32'hFFFF_FFFF);
      env.write(REG_CTRL, command);
      start = log.cycle;
      while (!channel_waiting(channel) && log.cycle - start < bound) env.wait_cycles(1);
      if (!channel_waiting(channel)) begin
        log.fail($sformatf("%s: nothing arrived on the held channel", what));
        hold_channel(channel, 0);
        return;
      end
      release_edge = log.cycle + lead;
    endtask

    // Release the held channel for rising edge release_edge. Change the stall after the bus
    // models drove a cycle, before they drive the next.
    task automatic release_channel(channel_e channel, int unsigned release_edge);
      @(negedge vif.clk);
      #READ_TIME;
      while (log.cycle + 1 < release_edge) begin
        @(negedge vif.clk);
        #READ_TIME;
      end
      hold_channel(channel, release_edge - 1);
    endtask

    // Release the held channel for rising edge release_edge and run one APB access at edge
    // target. With aborts set the bus model fails any burst issued 5 edges or more after it.
    task automatic release_with_access(channel_e channel, int unsigned release_edge, bit write,
                                       bit [13:0] address, bit [31:0] data, int unsigned target,
                                       bit aborts, output bit error, output bit [31:0] rdata,
                                       output int unsigned transfer_edge);
      // Keep a random R gap off the released beat
      if (env.reader.r_gap_percent != 0) env.reader.r_sure_edge = release_edge;
      fork
        release_channel(channel, release_edge);
        begin
          env.apb.access_at(write, address, data, 4'hF, target, 1'b0, rdata, error, transfer_edge);
          if (aborts) stop_channel(channel, transfer_edge + 4);
        end
      join
    endtask

    // Load the 64x64 stripes and bring the design up for a 64x64 job. With predict set, run
    // the model on the job.
    task automatic bring_up_stripes(output ngb_case frame_case, output ngb_job_t job,
                                    input bit predict = 1'b0, input int unsigned backpressure = 0);
      frame_case = env.load_case("stripes_030_64x64");
      job = env.default_job(64, 64);
      env.bring_up(job);
      env.backpressure(backpressure);
      if (predict) void'(env.board.predict(frame_case, job));
    endtask

    // Load the kernels again after failed loads and run a job on the case
    task automatic reload_and_run(ngb_case frame_case, ngb_job_t job, string what,
                                  string loads = "the failed loads");
      log.note({"load the kernels again after ", loads});
      env.load_kernels(job, env.board.kernels);
      env.job_on_case(frame_case, job, what);
    endtask

    // Write a START with a bad size and, offset edges after it, write or read ERR_CAUSE
    task automatic size_error_access(bit write, int offset, output int unsigned start_edge,
                                     output int unsigned access_edge, output bit [31:0] rdata);
      bit error;
      env.write(REG_WIDTH, 48);
      env.write(REG_IRQ_ENABLE, IRQ_ERROR);
      clear_events();
      env.apb.access_at(1'b1, REG_CTRL, CMD_START, 4'hF, log.cycle + 4, offset == 2, rdata, error,
                        start_edge);
      env.apb.access_at(write, REG_ERR_CAUSE, 0, 4'hF, start_edge + offset, 1'b0, rdata, error,
                        access_edge);
      env.wait_cycles(10);
    endtask

    // Leave ERROR pending from a START with a bad size, with the error log cleared
    task automatic leave_error_pending();
      env.write(REG_WIDTH, 48);
      env.write(REG_CTRL, CMD_START);
      env.wait_cycles(10);
      env.write(REG_ERR_CAUSE, 0);
    endtask

    // Clear the interrupt status and the error log
    task automatic clear_status();
      env.write(REG_IRQ_STATUS, 32'hF);
      env.write(REG_ERR_CAUSE, 0);
      env.wait_cycles(3);
    endtask

    //-------------------------------------------------------------------------
    // IRQ_STATUS cleared in the cycle its bit is set
    //-------------------------------------------------------------------------
    // The action that sets a status bit: a good job, a kernel load or a START with a bad size
    typedef enum int {
      ACTION_JOB,
      ACTION_KLOAD,
      ACTION_SIZE_ERROR
    } action_e;

    function string action_name(action_e action);
      case (action)
        ACTION_JOB: return "job end";
        ACTION_KLOAD: return "kernel load end";
        default: return "START with a bad size";
      endcase
    endfunction

    // Prepare the action, so that it runs the same way every time
    task automatic arm_action(action_e action, ngb_case frame_case, ngb_job_t job);
      case (action)
        ACTION_JOB: begin
          env.arm_job(frame_case, job);
          env.write_job(job);
        end
        ACTION_KLOAD: begin
          env.place_kernels(env.board.kernels, job.kernel_base);
          env.reader.set_kernels(job.kernel_base);
          env.write(REG_KERNEL_BASE, job.kernel_base);
        end
        default: begin
          env.write_job(job);
          env.write(REG_WIDTH, 48);
        end
      endcase
    endtask

    // Issue the command of an action at a given edge
    task automatic issue_action(action_e action, int unsigned target, bit chain,
                                output int unsigned transfer_edge);
      bit error;
      bit [31:0] rdata;
      env.apb.access_at(1'b1, REG_CTRL, action == ACTION_KLOAD ? CMD_KLOAD : CMD_START, 4'hF,
                        target, chain, rdata, error, transfer_edge);
      if (error) log.fail($sformatf("%s: command refused", action_name(action)));
    endtask

    function bit [31:0] action_bit(action_e action);
      case (action)
        ACTION_JOB: return IRQ_DONE;
        ACTION_KLOAD: return IRQ_KLOAD_DONE;
        default: return IRQ_ERROR;
      endcase
    endfunction

    // Sweep a write-one-to-clear of the action's status bit across the edge that sets it
    task automatic clear_race(action_e action, ngb_case frame_case, ngb_job_t job);
      string what = action_name(action);
      bit [31:0] mask = action_bit(action);
      int unsigned start_edge;
      int unsigned length;
      int unsigned bound = action == ACTION_JOB ? env.job_bound(job) : 40000;
      bit [31:0] status;
      bit seen_same = 1'b0;
      bit seen_before = 1'b0;
      bit seen_after = 1'b0;

      log.note($sformatf("%s: measure from the command to the status bit", what));
      void'(env.board.predict(frame_case, job));
      clear_status();
      env.write(REG_IRQ_ENABLE, mask);
      arm_action(action, frame_case, job);
      clear_events();
      issue_action(action, log.cycle + 4, 1'b0, start_edge);
      env.wait_irq(bound, what);
      env.wait_idle(bound, what);
      length = status_edge() - start_edge;
      log.note($sformatf("%s: status bit set %0d edges after the command", what, length));
      if (action == ACTION_JOB) env.check_done(job, what);
      clear_status();

      for (int offset = -3; offset <= 3; offset++) begin
        int unsigned target;
        int unsigned clear_edge;
        int delta;
        bit error;
        bit [31:0] rdata;
        bit expected;
        string step = $sformatf("%s, clear aimed %0d edges from the set", what, offset);
        if (int'(length) + offset < 2) continue;
        arm_action(action, frame_case, job);
        clear_events();
        target = log.cycle + 6;
        issue_action(action, target, int'(length) + offset == 2, start_edge);
        env.apb.access_at(1'b1, REG_IRQ_STATUS, mask, 4'hF, start_edge + length + offset, 1'b0,
                          rdata, error, clear_edge);
        if (error) log.fail($sformatf("%s: IRQ_STATUS write got PSLVERR", step));
        // Wait for the bit, which must become visible in every case
        for (int i = 0; i < bound && irq_rise == 0; i++) env.wait_cycles(1);
        env.wait_idle(bound, step);
        env.wait_cycles(4);
        env.read(REG_IRQ_STATUS, status);
        if (irq_rise == 0) begin
          log.fail($sformatf(
                   "%s: the status bit was never visible on o_irq, IRQ_STATUS 0x%0h (set lost)",
                   step,
                   status
                   ));
          clear_status();
          continue;
        end
        delta = int'(clear_edge) - int'(status_edge());
        expected = delta <= 0;
        log.note($sformatf(
                 "%s: clear at edge %0d, set at edge %0d (%0d), IRQ_STATUS 0x%0h afterwards",
                 step,
                 clear_edge,
                 status_edge(),
                 delta,
                 status
                 ));
        if (delta == 0) seen_same = 1'b1;
        if (delta < 0) seen_before = 1'b1;
        if (delta > 0) seen_after = 1'b1;
        if (((status & mask) != 0) != expected)
          log.fail($sformatf(
                   "%s: clear %0d edges after the set left IRQ_STATUS 0x%0h, expected the bit %s",
                   step,
                   delta,
                   status,
                   expected ? string'("set") : string'("clear")
                   ));
        if ((status & ~mask) != 0)
          log.fail($sformatf("%s: IRQ_STATUS 0x%0h has other bits set", step, status));
        if (action == ACTION_JOB) env.check_done(job, step);
        clear_status();
      end
      if (!seen_same)
        log.fail($sformatf(
                 "%s: no clear landed in the cycle of the set, the check did not run", what));
      // A clear cannot come before the set of a configuration error, two edges after START
      if ((!seen_before && action != ACTION_SIZE_ERROR) || !seen_after)
        log.fail($sformatf("%s: the sweep did not reach both sides of the set", what));
    endtask

    task automatic test_irq_clear();
      ngb_case  frame_case;
      ngb_job_t job;
      bring_up_stripes(frame_case, job);
      log.note("write-one-to-clear in the cycle DONE is set");
      clear_race(ACTION_JOB, frame_case, job);
      log.note("write-one-to-clear in the cycle ERROR is set by a configuration check");
      clear_race(ACTION_SIZE_ERROR, frame_case, job);
`ifndef NGB_STREAM
      log.note("write-one-to-clear in the cycle KLOAD_DONE is set");
      clear_race(ACTION_KLOAD, frame_case, job);
`endif
      env.write(REG_IRQ_ENABLE, 32'hF);
      env.job_on_case(frame_case, job, "job after the races");
    endtask

    //-------------------------------------------------------------------------
    // Error log cleared while an error arrives, and read while one is logged
    //-------------------------------------------------------------------------
    // Clear the log at each edge from 2 to 6 after a START with a bad size. With prefill the
    // log already holds ALIGN. Return the last offset that kept the new error, -1 if none.
    task automatic log_race(ngb_job_t job, bit prefill, output int boundary);
      string what = prefill ? "log holding ALIGN" : "empty log";
      bit [31:0] cause;
      bit [31:0] address;
      bit stored_seen = 1'b0;
      bit cleared_seen = 1'b0;
      bit cleared_before = 1'b0;
      int status_offset = -1;
      boundary = -1;
      for (int offset = 2; offset <= 6; offset++) begin
        int unsigned start_edge;
        int unsigned clear_edge;
        bit [31:0] rdata;
        string step = $sformatf("%s, clear %0d edges after START", what, offset);
        clear_status();
        env.write_job(job);
        if (prefill) begin
          env.write(REG_IMAGE_BASE, job.image_base | 4);
          env.write(REG_CTRL, CMD_START);
          env.wait_cycles(10);
          env.expect_read(REG_ERR_CAUSE, CAUSE_ALIGN, {step, ": prefilled log"});
          env.write(REG_IRQ_STATUS, 32'hF);
          env.write(REG_IMAGE_BASE, job.image_base);
        end
        size_error_access(1'b1, offset, start_edge, clear_edge, rdata);
        env.read(REG_ERR_CAUSE, cause);
        env.read(REG_ERR_ADDR, address);
        log.note($sformatf(
                 "%s: ERROR set at edge %0d, clear at %0d, ERR_CAUSE 0x%0h ERR_ADDR 0x%0h",
                 step,
                 status_edge() - start_edge,
                 clear_edge - start_edge,
                 cause,
                 address
                 ));
        if (irq_rise == 0) log.fail($sformatf("%s: ERROR never reached o_irq", step));
        else status_offset = int'(status_edge()) - int'(start_edge);
        if (address != 0) log.fail($sformatf("%s: ERR_ADDR 0x%08h, expected 0", step, address));
        if (cause == CAUSE_SIZE) begin
          stored_seen = 1'b1;
          if (cleared_before)
            log.fail($sformatf("%s: error kept after an earlier clear lost it", step));
          boundary = offset;
        end else if (cause == 0) begin
          cleared_seen   = 1'b1;
          cleared_before = 1'b1;
        end else begin
          log.fail($sformatf("%s: ERR_CAUSE 0x%0h, expected SIZE alone or an empty log", step, cause
                   ));
        end
      end
      if (!stored_seen || !cleared_seen)
        log.fail($sformatf(
                 "%s: the clears did not reach both sides of the logging edge, the check did not run",
                 what
                 ));
      // A failed check is logged on the edge that sets ERROR, two edges after START
      if (boundary != status_offset || boundary != 2)
        log.fail($sformatf(
                 "%s: the error was kept up to a clear %0d edges after START, ERROR set at %0d, expected both at 2",
                 what,
                 boundary,
                 status_offset
                 ));
      clear_status();
      env.write_job(job);
    endtask

    // Poll the log during a job whose write responses all fail
    task automatic log_reads(ngb_case frame_case, ngb_job_t job);
      ngb_error_range_t range;
      bit [31:0] cause_seen = 0;
      bit [31:0] address_seen = 0;
      bit [31:0] value;
      int unsigned reads = 0;
      int unsigned first_set = 0;
      clear_status();
      env.writer.latency_min = 30;
      env.writer.latency_max = 30;
      range.low = job.image_base;
      range.high = job.image_base + job.width * job.height - 1;
      range.resp = AXI_RESP_SLVERR;
      env.writer.error_ranges.push_back(range);
      void'(env.board.predict(frame_case, job));
      env.arm_job(frame_case, job);
      env.write_job(job);
      env.write(REG_IRQ_ENABLE, 32'hF);
      env.write(REG_CTRL, CMD_START);
      while (vif.irq !== 1'b1 && reads < 200000) begin
        env.read(REG_ERR_CAUSE, value);
        reads++;
        if (value != 0 && cause_seen == 0) first_set = reads;
        if (cause_seen != 0 && (value[3:0] != cause_seen[3:0] || value[8] < cause_seen[8]))
          log.fail($sformatf("log reads: ERR_CAUSE went from 0x%0h to 0x%0h", cause_seen, value));
        if (value != 0 && value[3:0] != CAUSE_WRITE)
          log.fail($sformatf("log reads: ERR_CAUSE 0x%0h, expected WRITE", value));
        cause_seen = value;
        env.read(REG_ERR_ADDR, value);
        reads++;
        if (address_seen != 0 && value != address_seen)
          log.fail($sformatf("log reads: ERR_ADDR went from 0x%08h to 0x%08h", address_seen, value
                   ));
        if (cause_seen != 0 && value != env.writer.first_error_address)
          log.fail($sformatf(
                   "log reads: ERR_ADDR 0x%08h after the cause was seen, expected 0x%08h",
                   value,
                   env.writer.first_error_address
                   ));
        address_seen = value;
      end
      env.wait_irq(env.job_bound(job), "log reads");
      env.expect_irq_status(IRQ_ERROR, "log reads");
      env.read(REG_ERR_CAUSE, value);
      log.note($sformatf(
               "log reads: %0d reads, the cause first seen at read %0d, ERR_CAUSE 0x%0h at the end, %0d error responses",
               reads,
               first_set,
               value,
               env.writer.error_responses
               ));
      if (value[3:0] != CAUSE_WRITE || value[8] != (env.writer.error_responses > 1))
        log.fail($sformatf(
                 "log reads: ERR_CAUSE 0x%0h after %0d error responses",
                 value,
                 env.writer.error_responses
                 ));
      env.expect_read(REG_ERR_ADDR, env.writer.first_error_address, "log reads: ERR_ADDR");
      env.check_partial(job, "log reads");
      log.note("a write with no strobes clears the log");
      env.write(REG_ERR_CAUSE, 32'hFFFF_FFFF, 4'h0);
      env.expect_read(REG_ERR_CAUSE, 0, "ERR_CAUSE after a write with no strobes");
      env.expect_read(REG_ERR_ADDR, 0, "ERR_ADDR after a write with no strobes");
      env.writer.error_ranges.delete();
      env.writer.latency_min = 1;
      env.writer.latency_max = 1;
      clear_status();
    endtask

    task automatic test_error_log();
      ngb_case frame_case;
      ngb_job_t job;
      int empty_boundary;
      int full_boundary;
      bring_up_stripes(frame_case, job);
      log.note("clear the log in the cycles around a configuration error");
      log_race(job, 1'b0, empty_boundary);
      log_race(job, 1'b1, full_boundary);
      log.note($sformatf(
               "last clear that kept the error: %0d edges after START with an empty log, %0d with a full one",
               empty_boundary,
               full_boundary
               ));
      if (empty_boundary != full_boundary)
        log.fail("the error is kept up to a different clear edge when the log was full");
      log.note("read the log while a write error is logged");
      log_reads(frame_case, job);
      env.job_on_case(frame_case, job, "job after the log tests");
    endtask

    //-------------------------------------------------------------------------
    // ABORT against a write or read error
    //-------------------------------------------------------------------------
    // Fail every write response, or every beat of the frame read, and hold the channel. Release
    // it at one edge and place the ABORT offset edges from it. Return 1 if the job ended
    // ABORTED.
    task automatic abort_error_case(channel_e channel, ngb_case frame_case, ngb_job_t job,
                                    int offset, output bit aborted);
      bit read = channel == CHANNEL_READ_DATA;
      ngb_error_range_t range;
      string noun = read ? "beat" : "response";
      string cause_name = read ? "READ" : "WRITE";
      int unsigned release_edge;
      int unsigned abort_edge;
      int unsigned first_edge;
      int unsigned writes_before;
      int unsigned errors;
      int unsigned beats_before = env.reader.error_beats;
      bit [31:0] first_address;
      bit error;
      bit [31:0] rdata;
      bit [31:0] status;
      bit [31:0] cause;
      string what = $sformatf("ABORT %0d edges from the first %s", offset, channel_beat(channel));
      aborted = 1'b0;
      clear_status();

      // Fail the whole image and map, or the whole frame
      range.resp = AXI_RESP_SLVERR;
      if (read) begin
        env.reader.error_ranges.delete();
        range.low  = job.frame_base;
        range.high = job.frame_base + job.width * job.height - 1;
        env.reader.error_ranges.push_back(range);
      end else begin
        env.writer.error_ranges.delete();
        range.low  = job.image_base;
        range.high = job.image_base + job.width * job.height - 1;
        env.writer.error_ranges.push_back(range);
        range.low  = job.map_base;
        range.high = job.map_base + 4 * (job.width / 16) * (job.height / 16) - 1;
        env.writer.error_ranges.push_back(range);
      end
      env.arm_job(frame_case, job);
      env.write_job(job);
      env.write(REG_IRQ_ENABLE, 32'hF);
      writes_before = env.aw_valid_cycles + env.w_valid_cycles;
      clear_events();

      // Start, release the held channel and place the ABORT
      start_held(channel, CMD_START, job, 60, what, release_edge);
      if (release_edge == 0) return;
      abort_edge = release_edge + offset;
      release_with_access(channel, release_edge, 1'b1, REG_CTRL, CMD_ABORT, abort_edge, 1'b1, error,
                          rdata, abort_edge);
      env.wait_irq(env.job_bound(job), what);
      env.wait_idle(env.job_bound(job), what);
      env.read(REG_IRQ_STATUS, status);
      env.read(REG_ERR_CAUSE, cause);
      errors = read ? env.reader.error_beats - beats_before : env.writer.error_responses;
      first_address = read ? env.reader.first_error_address : env.writer.first_error_address;
      first_edge = channel_first_edge(channel);
      log.note($sformatf(
               "%s: first %s at edge %0d, ABORT at edge %0d (%0d), IRQ_STATUS 0x%0h ERR_CAUSE 0x%0h, %0d error %ss",
               what,
               noun,
               first_edge,
               abort_edge,
               int'(abort_edge) - int'(first_edge),
               status,
               cause,
               errors,
               noun
               ));
      if (first_edge != release_edge)
        log.fail($sformatf(
                 "%s: first %s at edge %0d, released at %0d", what, noun, first_edge, release_edge
                 ));
      if (error) log.fail($sformatf("%s: ABORT got PSLVERR", what));
      if (status != IRQ_ERROR && status != IRQ_ABORTED)
        log.fail($sformatf("%s: IRQ_STATUS 0x%0h, expected ERROR or ABORTED alone", what, status));
      aborted = status == IRQ_ABORTED;

      // Check that the error reaches the log whichever came first. OVERFLOW is checked for the
      // write responses only, because every failing response is an error of its own while
      // the later failing beats of a read burst are not.
      if (cause[3:0] != channel_cause(channel) || (!read && cause[8] != (errors > 1)))
        log.fail($sformatf(
                 "%s: ERR_CAUSE 0x%0h after %0d error %ss, expected %s",
                 what,
                 cause,
                 errors,
                 noun,
                 cause_name
                 ));
      env.expect_read(REG_ERR_ADDR, first_address, {what, ": ERR_ADDR"});
      if (read) begin
        if (env.reader.bursts.size() != 0)
          log.fail($sformatf(
                   "%s: %0d read bursts outstanding after the end", what, env.reader.bursts.size()
                   ));
        if (env.aw_valid_cycles + env.w_valid_cycles != writes_before)
          log.fail($sformatf("%s: writes after a frame read error", what));
        env.reader.error_ranges.delete();
      end else begin
        env.check_partial(job, what);
        env.writer.error_ranges.delete();
      end
      hold_channel(channel, 0);
      clear_status();
    endtask

    // Check the endings of an ABORT sweep against an error
    function void check_abort_sweep(int offsets[$], bit outcome[int]);
      int first_error = 99;
      int last_abort = -99;
      foreach (offsets[i]) begin
        if (outcome[offsets[i]] && offsets[i] > last_abort) last_abort = offsets[i];
        if (!outcome[offsets[i]] && offsets[i] < first_error) first_error = offsets[i];
      end
      log.note($sformatf(
               "ABORTED up to offset %0d, ERROR from offset %0d (ABORT edge minus first error edge)",
               last_abort,
               first_error
               ));
      if (last_abort >= first_error)
        log.fail("ABORTED after an ERROR at an earlier offset: the outcome is not ordered by time");
      // An ABORT accepted at the edge that takes the first error meets it in the same cycle
      foreach (offsets[i]) begin
        if (offsets[i] < 0 && !outcome[offsets[i]])
          log.fail($sformatf(
                   "ABORT %0d edges before the first error ended with ERROR, expected ABORTED",
                   -offsets[i]
                   ));
        if (offsets[i] >= 0 && outcome[offsets[i]])
          log.fail(
              $sformatf(
              "ABORT %0d edges after the first error ended with ABORTED, expected ERROR", offsets[i]
              ));
      end
    endfunction

    // Sweep the ABORT across the first failing response or beat
    task automatic abort_sweep(channel_e channel);
      ngb_case frame_case;
      ngb_job_t job;
      int offsets[$] = '{-40, -6, -5, -4, -3, -2, -1, 0, 1, 2, 3, 4, 5, 6, 40};
      bit aborted;
      bit outcome[int];
      bring_up_stripes(frame_case, job);
      foreach (offsets[i]) begin
        abort_case(channel, frame_case, job, offsets[i], aborted);
        outcome[offsets[i]] = aborted;
      end
      check_abort_sweep(offsets, outcome);
      env.job_on_case(frame_case, job, "job after the races");
    endtask

    // Run one ABORT case against the first failing response, read beat or stream beat
    task automatic abort_case(channel_e channel, ngb_case frame_case, ngb_job_t job, int offset,
                              output bit aborted);
`ifdef NGB_STREAM
      if (channel == CHANNEL_STREAM) begin
        abort_frame_case(job, offset, aborted);
        return;
      end
`endif
      abort_error_case(channel, frame_case, job, offset, aborted);
    endtask

    task automatic test_abort_error();
      abort_sweep(CHANNEL_WRITE_RESPONSE);
    endtask

`ifndef NGB_STREAM
    task automatic test_abort_read_error();
      abort_sweep(CHANNEL_READ_DATA);
    endtask
`endif

`ifdef NGB_STREAM
    // Queue a first beat and a second one with TUSER, which makes the frame malformed. Hold
    // both, release them so that the second is taken at one edge and place the ABORT offset
    // edges from it. Return 1 if the job ended ABORTED.
    task automatic abort_frame_case(ngb_job_t job, int offset, output bit aborted);
      int unsigned release_edge;
      int unsigned malformed_edge;
      int unsigned abort_edge;
      int unsigned writes_before;
      bit error;
      bit [31:0] rdata;
      bit [31:0] status;
      bit [31:0] cause;
      bit ended;
      bit drain_valid;
      int unsigned late_ready;
      int unsigned late_handshakes;
      int unsigned first_late_edge;
      string what = $sformatf("ABORT %0d edges from the malformed stream beat", offset);
      aborted = 1'b0;
      clear_status();
      env.stream.clear();
      // Hold the beats from the start, or the first one waits valid before the job
      hold_channel(CHANNEL_STREAM, 32'hFFFF_FFFF);
      env.stream.push_beat(16'h0101, 1'b1, 1'b0);
      env.stream.push_beat(16'h0202, 1'b1, 1'b0);
      env.write_job(job);
      env.write(REG_IRQ_ENABLE, 32'hF);
      writes_before = env.aw_valid_cycles + env.w_valid_cycles;
      clear_events();
      start_held(CHANNEL_STREAM, CMD_START, job, 60, what, release_edge);
      if (release_edge == 0) return;
      malformed_edge = release_edge + 1;
      abort_edge = malformed_edge + offset;
      ended = 1'b0;
      drain_valid = 1'b0;
      late_ready = 0;
      late_handshakes = 0;
      first_late_edge = 0;
      fork
        // Watch o_tready from the first abort drain cycle until the job is idle
        watch_abort_ready(abort_edge, ended, drain_valid, late_ready, late_handshakes,
                          first_late_edge);
        begin
          // Release the first beat for edge release_edge, the second follows at the next edge
          release_with_access(CHANNEL_STREAM, release_edge, 1'b1, REG_CTRL, CMD_ABORT, abort_edge,
                              1'b0, error, rdata, abort_edge);
          env.wait_irq(env.job_bound(job), what);
          env.wait_idle(env.job_bound(job), what);
          ended = 1'b1;
        end
      join
      env.read(REG_IRQ_STATUS, status);
      env.read(REG_ERR_CAUSE, cause);
      log.note($sformatf(
               "%s: second beat at edge %0d (%0d beats), ABORT at edge %0d (%0d), IRQ_STATUS 0x%0h ERR_CAUSE 0x%0h, beat waiting in the first drain cycle %0d",
               what,
               t_second_edge,
               t_handshakes,
               abort_edge,
               int'(abort_edge) - int'(malformed_edge),
               status,
               cause,
               drain_valid
               ));
      if (t_handshakes >= 2 && t_second_edge != malformed_edge)
        log.fail($sformatf(
                 "%s: second beat at edge %0d, expected %0d", what, t_second_edge, malformed_edge));
      if (offset >= 0 && t_handshakes < 2)
        log.fail($sformatf("%s: the malformed beat was not taken", what));
      // o_tready falls on the edge that takes the ABORT, so no later edge takes a beat
      if (late_handshakes != 0)
        log.fail($sformatf(
                 "%s: %0d beats taken after the ABORT at edge %0d, the first at edge %0d",
                 what,
                 late_handshakes,
                 abort_edge,
                 first_late_edge
                 ));
      if (late_ready != 0)
        log.fail($sformatf(
                 "%s: o_tready high in %0d cycles after the ABORT at edge %0d",
                 what,
                 late_ready,
                 abort_edge
                 ));
      // The ABORT one or two edges before the malformed beat meets a valid beat in the first
      // abort drain cycle. Without it the sweep does not reach the rule above.
      if ((offset == -1 || offset == -2) && !drain_valid)
        log.fail($sformatf("%s: no valid beat in the first abort drain cycle", what));
      if (error) log.fail($sformatf("%s: ABORT got PSLVERR", what));
      if (status != IRQ_ERROR && status != IRQ_ABORTED)
        log.fail($sformatf("%s: IRQ_STATUS 0x%0h, expected ERROR or ABORTED alone", what, status));
      aborted = status == IRQ_ABORTED;
      // No beat is taken after the ABORT, so an aborted job logs nothing
      if (status == IRQ_ERROR && cause != 32'(CAUSE_FRAME))
        log.fail($sformatf("%s: ERR_CAUSE 0x%0h, expected FRAME", what, cause));
      if (aborted && cause != 0)
        log.fail($sformatf("%s: ERR_CAUSE 0x%0h after ABORTED, expected an empty log", what, cause
                 ));
      env.expect_read(REG_ERR_ADDR, 0, {what, ": ERR_ADDR"});
      if (env.aw_valid_cycles + env.w_valid_cycles != writes_before)
        log.fail($sformatf("%s: writes after a malformed frame", what));
      env.stream.clear();
      clear_status();
    endtask

    // Count the cycles after the ABORT edge with o_tready high and the beats taken, until
    // ended is set. Note whether a valid beat waits in the first abort drain cycle.
    task automatic watch_abort_ready(int unsigned abort_edge, ref bit ended, ref bit drain_valid,
                                     ref int unsigned late_ready, ref int unsigned late_handshakes,
                                     ref int unsigned first_late_edge);
      while (!ended) begin
        @(negedge vif.clk);
        #READ_TIME;
        if (vif.rst_n === 1'b1 && log.cycle > abort_edge) begin
          if (log.cycle == abort_edge + 1) drain_valid = vif.tvalid === 1'b1;
          if (vif.tready !== 1'b0) late_ready++;
          if (vif.tvalid === 1'b1 && vif.tready === 1'b1) begin
            if (late_handshakes == 0) first_late_edge = log.cycle;
            late_handshakes++;
          end
        end
      end
    endtask

    task automatic test_abort_frame_error();
      abort_sweep(CHANNEL_STREAM);
    endtask
`endif

    //-------------------------------------------------------------------------
    // ABORT against the end of a job
    //-------------------------------------------------------------------------
    // Hold the last write responses once the image and map are written, release them at one
    // edge and place the ABORT offset edges from the last one.
    task automatic abort_end_case(ngb_case frame_case, ngb_job_t job, int offset,
                                  output bit aborted, output int delta, output int after_status);
      int unsigned release_edge;
      int unsigned abort_edge;
      int unsigned start;
      int unsigned pending;
      int unsigned predicted_last;
      bit error;
      bit [31:0] rdata;
      bit [31:0] status;
      string what = $sformatf("ABORT aimed %0d edges from the last write response", offset);
      aborted = 1'b0;
      delta = 0;
      after_status = 0;
      clear_status();
      env.writer.latency_min = 3;
      env.writer.latency_max = 3;
      env.arm_job(frame_case, job);
      env.write_job(job);
      env.write(REG_IRQ_ENABLE, 32'hF);
      clear_events();
      stall_b_when_written = 1'b1;
      env.write(REG_CTRL, CMD_START);
      start = log.cycle;
      while (stall_b_when_written && log.cycle - start < env.job_bound(job)) env.wait_cycles(1);
      if (stall_b_when_written) begin
        log.fail($sformatf("%s: the image and map were never complete", what));
        stall_b_when_written = 1'b0;
        return;
      end
      pending = env.writer.responses.size();
      release_edge = log.cycle + 30;
      predicted_last = release_edge + pending - 1;
      abort_edge = predicted_last + offset;
      release_with_access(CHANNEL_WRITE_RESPONSE, release_edge, 1'b1, REG_CTRL, CMD_ABORT,
                          abort_edge, 1'b1, error, rdata, abort_edge);
      env.wait_irq(env.job_bound(job), what);
      env.wait_idle(env.job_bound(job), what);
      env.read(REG_IRQ_STATUS, status);
      delta = int'(abort_edge) - int'(b_last_edge);
      after_status = int'(abort_edge) - int'(status_edge());
      log.note($sformatf(
               "%s: %0d responses held, last at edge %0d, status at %0d, ABORT at %0d (%0d from the last response, %0d from the status), IRQ_STATUS 0x%0h",
               what,
               pending,
               b_last_edge,
               status_edge(),
               abort_edge,
               delta,
               after_status,
               status
               ));
      if (pending == 0) log.fail($sformatf("%s: no write response was held", what));
      if (error) log.fail($sformatf("%s: ABORT got PSLVERR", what));
      if (status == IRQ_ABORTED) begin
        aborted = 1'b1;
        env.check_partial(job, what);
        if (env.writer.unwritten_bytes() != 0)
          log.fail($sformatf("%s: %0d bytes unwritten", what, env.writer.unwritten_bytes()));
      end else if (status == IRQ_DONE) begin
        env.check_done(job, what);
      end else begin
        log.fail($sformatf("%s: IRQ_STATUS 0x%0h, expected DONE or ABORTED alone", what, status));
      end
      env.expect_read(REG_ERR_CAUSE, 0, {what, ": ERR_CAUSE"});
      // An ABORT accepted while a response is still outstanding must abort
      if (delta < 0 && !aborted)
        log.fail($sformatf(
                 "%s: ABORT %0d edges before the last write response ended with DONE", what, -delta
                 ));
      // An ABORT after the job ended is ignored
      if (after_status > 0 && aborted)
        log.fail($sformatf(
                 "%s: ABORT %0d edges after DONE was set ended with ABORTED", what, after_status));
      env.writer.b_stall_until = 0;
      env.writer.latency_min   = 1;
      env.writer.latency_max   = 1;
      clear_status();
    endtask

    task automatic test_abort_end();
      ngb_case frame_case;
      ngb_job_t job;
      int offsets[$] = '{-20, -3, -2, -1, 0, 1, 2, 3, 4, 5, 6, 7, 8, 10, 30};
      int deltas[$];
      bit outcomes[$];
      int done_lag = -99;
      bit before_seen = 1'b0;
      bit on_seen = 1'b0;
      bit aborted;
      int delta;
      int after_status;
      bring_up_stripes(frame_case, job, 1'b1);
      foreach (offsets[i]) begin
        abort_end_case(frame_case, job, offsets[i], aborted, delta, after_status);
        deltas.push_back(delta);
        outcomes.push_back(aborted);
        // Measure the DONE edge from the last write response
        if (!aborted) begin
          if (done_lag == -99) done_lag = delta - after_status;
          else if (done_lag != delta - after_status)
            log.fail($sformatf(
                     "DONE set %0d edges after the last write response, %0d in an earlier run",
                     delta - after_status,
                     done_lag
                     ));
        end
      end
      if (done_lag == -99) begin
        log.fail("no run ended with DONE, the DONE edge was not measured");
        return;
      end
      log.note($sformatf("DONE is set %0d edges after the last write response", done_lag));
      // Expect ABORTED exactly for an ABORT before the edge that sets DONE
      foreach (deltas[i]) begin
        int from_done = deltas[i] - done_lag;
        if (from_done == -1) before_seen = 1'b1;
        if (from_done == 0) on_seen = 1'b1;
        if (from_done < 0 && !outcomes[i])
          log.fail($sformatf("ABORT %0d edges before DONE was set ended with DONE", -from_done));
        if (from_done >= 0 && outcomes[i])
          log.fail($sformatf("ABORT %0d edges from the DONE edge ended with ABORTED", from_done));
      end
      if (!before_seen || !on_seen)
        log.fail("the sweep did not place an ABORT one edge before and on the DONE edge");
      env.job_on_case(frame_case, job, "job after the races");
    endtask

`ifndef NGB_STREAM
    //-------------------------------------------------------------------------
    // KVALID and KERNEL_BASE written during a kernel load and a job
    //-------------------------------------------------------------------------
    task automatic test_kload_registers();
      ngb_case frame_case = env.load_case("stripes_030_64x64");
      ngb_job_t job = env.default_job(64, 64);
      bit [31:0] other_base = job.kernel_base + 32'h0001_0000;
      ngb_error_range_t range;
      int unsigned kload_edge;
      int unsigned base_edge;
      int unsigned kvalid_edge;
      bit error;
      bit [31:0] rdata;
      env.bring_up(job);
      env.backpressure(0);
      env.reader.latency_min = 20;
      env.reader.latency_max = 20;
      clear_status();
      // Fail every read of the other base, so a load that followed it would end with ERROR
      range.low  = other_base;
      range.high = other_base + KERNEL_BYTES - 1;
      range.resp = AXI_RESP_SLVERR;
      env.reader.error_ranges.push_back(range);
      env.place_kernels(env.board.kernels, job.kernel_base);
      env.reader.set_kernels(job.kernel_base);
      env.write(REG_KERNEL_BASE, job.kernel_base);
      env.write(REG_IRQ_ENABLE, 32'hF);
      log.note("write KERNEL_BASE and KVALID on the first edges after KLOAD");
      clear_events();
      env.apb.access_at(1'b1, REG_CTRL, CMD_KLOAD, 4'hF, log.cycle + 4, 1'b1, rdata, error,
                        kload_edge);
      if (error) log.fail("KLOAD got PSLVERR");
      env.apb.access_at(1'b1, REG_KERNEL_BASE, other_base, 4'hF, kload_edge + 2, 1'b1, rdata, error,
                        base_edge);
      if (error) log.fail("KERNEL_BASE write during the kernel load got PSLVERR");
      env.apb.access_at(1'b1, REG_KVALID, 1, 4'hF, base_edge + 2, 1'b0, rdata, error, kvalid_edge);
      if (!error) log.fail("KVALID write of 1 during the kernel load was not refused");
      env.expect_read(REG_KVALID, 0, "KVALID after a refused write during the kernel load");
      env.write_refused(REG_KVALID, 0, "KVALID write of 0 during the kernel load");
      env.expect_read(REG_KERNEL_BASE, other_base, "KERNEL_BASE read back during the kernel load");
      env.expect_read(REG_STATUS, STATUS_KLOAD_BUSY, "STATUS after the writes", STATUS_KLOAD_BUSY);
      env.wait_irq(40000, "kernel load");
      env.expect_irq_status(IRQ_KLOAD_DONE, "kernel load after the writes");
      env.expect_read(REG_ERR_CAUSE, 0, "ERR_CAUSE after the kernel load");
      env.expect_read(REG_KVALID, 1, "KVALID after the kernel load");
      if (env.reader.unread_kernel_bytes() != 0)
        log.fail($sformatf(
                 "%0d kernel bytes not read from the base written before KLOAD",
                 env.reader.unread_kernel_bytes()
                 ));
      log.note($sformatf(
               "KLOAD at edge %0d, KERNEL_BASE written at %0d, KVALID refused at %0d",
               kload_edge,
               base_edge,
               kvalid_edge
               ));
      env.reader.error_ranges.delete();
      env.reader.latency_min = 1;
      env.reader.latency_max = 1;
      log.note("write KVALID during a job");
      env.start_job(frame_case, job);
      env.wait_cycles(20);
      env.write_refused(REG_KVALID, 0, "KVALID write of 0 during a job");
      env.expect_read(REG_STATUS, STATUS_BUSY | STATUS_KVALID, "STATUS after the refused write",
                      STATUS_BUSY | STATUS_KVALID);
      env.wait_irq(env.job_bound(job), "job after the refused write");
      env.expect_irq_status(IRQ_DONE, "job after the refused write");
      env.check_done(job, "job after the refused write");
      env.expect_read(REG_KVALID, 1, "KVALID after the job");
      env.job_on_case(frame_case, job, "job on the kernels of the load");
    endtask

    //-------------------------------------------------------------------------
    // OVERFLOW from the failing beats of one read burst and of two
    //-------------------------------------------------------------------------
    // Fail whole frame rows 1 to failing_rows, one 8-beat burst each. Hold the R channel until
    // 4 bursts are outstanding, so every failing beat arrives after the first one.
    task automatic read_overflow_case(ngb_case frame_case, ngb_job_t job,
                                      int unsigned failing_rows);
      ngb_error_range_t range;
      int unsigned start;
      int unsigned outstanding;
      int unsigned beats_before = env.reader.error_beats;
      bit [31:0] status;
      bit [31:0] cause;
      bit [31:0] address;
      string what = $sformatf("%0d failing read bursts", failing_rows);
      clear_status();
      env.reader.error_ranges.delete();
      range.low  = job.frame_base + job.width;
      range.high = job.frame_base + job.width * (failing_rows + 1) - 1;
      range.resp = AXI_RESP_SLVERR;
      env.reader.error_ranges.push_back(range);
      env.arm_job(frame_case, job);
      env.write_job(job);
      env.write(REG_IRQ_ENABLE, 32'hF);
      env.reader.r_stall_until = 32'hFFFF_FFFF;
      env.write(REG_CTRL, CMD_START);
      start = log.cycle;
      while (env.reader.bursts.size() < 4 && log.cycle - start < 2000) env.wait_cycles(1);
      outstanding = env.reader.bursts.size();
      env.reader.r_stall_until = 0;
      env.wait_irq(env.job_bound(job), what);
      env.wait_idle(env.job_bound(job), what);
      env.read(REG_IRQ_STATUS, status);
      env.read(REG_ERR_CAUSE, cause);
      env.read(REG_ERR_ADDR, address);
      log.note($sformatf(
               "%s: %0d bursts held, %0d error beats, IRQ_STATUS 0x%0h ERR_CAUSE 0x%0h ERR_ADDR 0x%08h",
               what,
               outstanding,
               env.reader.error_beats - beats_before,
               status,
               cause,
               address
               ));
      if (outstanding < failing_rows + 1)
        log.fail($sformatf(
                 "%s: only %0d bursts outstanding, the failing ones were not all issued",
                 what,
                 outstanding
                 ));
      if (env.reader.error_beats - beats_before != 8 * failing_rows)
        log.fail($sformatf(
                 "%s: %0d error beats taken, expected %0d",
                 what,
                 env.reader.error_beats - beats_before,
                 8 * failing_rows
                 ));
      if (status != IRQ_ERROR)
        log.fail($sformatf("%s: IRQ_STATUS 0x%0h, expected ERROR", what, status));
      if (cause[3:0] != CAUSE_READ)
        log.fail($sformatf("%s: ERR_CAUSE 0x%0h, expected READ", what, cause));
      if (cause[8] != (failing_rows > 1))
        log.fail($sformatf("%s: OVERFLOW %0d, expected %0d", what, cause[8], failing_rows > 1));
      if (address != job.frame_base + job.width)
        log.fail($sformatf(
                 "%s: ERR_ADDR 0x%08h, expected 0x%08h", what, address, job.frame_base + job.width
                 ));
      if (env.reader.bursts.size() != 0)
        log.fail($sformatf(
                 "%s: %0d read bursts outstanding after the end", what, env.reader.bursts.size()));
      env.reader.error_ranges.delete();
      clear_status();
    endtask

    task automatic test_read_overflow();
      ngb_case  frame_case;
      ngb_job_t job;
      bring_up_stripes(frame_case, job);
      log.note("later failing beats of the logged burst leave OVERFLOW clear");
      read_overflow_case(frame_case, job, 1);
      log.note("a failing beat of a second burst sets OVERFLOW");
      read_overflow_case(frame_case, job, 2);
      env.job_on_case(frame_case, job, "job after the read errors");
    endtask
`endif

    //-------------------------------------------------------------------------
    // Edge on which a port error is logged
    //-------------------------------------------------------------------------
    // Errors made at one handshake of a port
    typedef enum int {
      FAULT_WRITE_SLVERR,
      FAULT_READ_SLVERR,
      FAULT_READ_EARLY_LAST,
      FAULT_KERNEL_SLVERR,
      FAULT_TUSER_MID,
      FAULT_TLAST_EARLY,
      FAULT_TLAST_MISSING,
      FAULT_WRITE_DECERR,
      FAULT_READ_DECERR,
      FAULT_READ_MISSING_LAST,
      FAULT_READ_STRAY,
      FAULT_KERNEL_MISSING_LAST,
      FAULT_KERNEL_STRAY,
      FAULT_KERNEL_DECERR,
      FAULT_KERNEL_EARLY_LAST,
      FAULT_READ_EARLY_LAST_SLVERR,
      FAULT_KERNEL_MISSING_LAST_DECERR,
      FAULT_READ_STRAY_SLVERR
    } port_fault_e;

    function string fault_name(port_fault_e fault);
      case (fault)
        FAULT_WRITE_SLVERR: return "SLVERR on the write response of image row 0";
        FAULT_READ_SLVERR: return "SLVERR on the first frame beat";
        FAULT_READ_EARLY_LAST: return "RLAST on the first beat of an 8-beat frame burst";
        FAULT_KERNEL_SLVERR: return "SLVERR on the first kernel beat";
        FAULT_TUSER_MID: return "TUSER on the second stream beat";
        FAULT_TLAST_EARLY: return "TLAST on the second stream beat";
        FAULT_WRITE_DECERR: return "DECERR on the write response of image row 0";
        FAULT_READ_DECERR: return "DECERR on the first frame beat";
        FAULT_READ_MISSING_LAST: return "RLAST missing on the last beat of the first frame burst";
        FAULT_READ_STRAY: return "R beat with no burst outstanding in the frame read";
        FAULT_KERNEL_MISSING_LAST:
        return "RLAST missing on the last beat of the first kernel burst";
        FAULT_KERNEL_STRAY: return "R beat with no burst outstanding in a kernel load";
        FAULT_KERNEL_DECERR: return "DECERR on the first kernel beat";
        FAULT_KERNEL_EARLY_LAST: return "RLAST on the first beat of the first kernel burst";
        FAULT_READ_EARLY_LAST_SLVERR:
        return "RLAST and SLVERR on the first beat of an 8-beat frame burst";
        FAULT_KERNEL_MISSING_LAST_DECERR:
        return "RLAST missing and DECERR on the last beat of the first kernel burst";
        FAULT_READ_STRAY_SLVERR:
        return "R beat with SLVERR and no burst outstanding in the frame read";
        default: return "TLAST missing on the last beat of line 0";
      endcase
    endfunction

    function channel_e fault_channel(port_fault_e fault);
      case (fault)
        FAULT_WRITE_SLVERR, FAULT_WRITE_DECERR: return CHANNEL_WRITE_RESPONSE;
        FAULT_READ_SLVERR, FAULT_READ_EARLY_LAST, FAULT_KERNEL_SLVERR, FAULT_READ_DECERR,
            FAULT_READ_MISSING_LAST, FAULT_KERNEL_MISSING_LAST, FAULT_KERNEL_DECERR,
            FAULT_KERNEL_EARLY_LAST, FAULT_READ_EARLY_LAST_SLVERR,
            FAULT_KERNEL_MISSING_LAST_DECERR:
        return CHANNEL_READ_DATA;
        FAULT_READ_STRAY, FAULT_KERNEL_STRAY, FAULT_READ_STRAY_SLVERR: return CHANNEL_STRAY;
        default: return CHANNEL_STREAM;
      endcase
    endfunction

    function bit [31:0] fault_cause(port_fault_e fault);
      case (fault)
        FAULT_WRITE_SLVERR, FAULT_WRITE_DECERR: return 32'(CAUSE_WRITE);
        FAULT_READ_SLVERR, FAULT_READ_DECERR: return 32'(CAUSE_READ);
        FAULT_READ_EARLY_LAST, FAULT_READ_MISSING_LAST, FAULT_READ_STRAY,
            FAULT_KERNEL_MISSING_LAST, FAULT_KERNEL_STRAY, FAULT_KERNEL_EARLY_LAST,
            FAULT_READ_EARLY_LAST_SLVERR, FAULT_KERNEL_MISSING_LAST_DECERR,
            FAULT_READ_STRAY_SLVERR:
        return 32'(CAUSE_PROTOCOL);
        FAULT_KERNEL_SLVERR, FAULT_KERNEL_DECERR: return 32'(CAUSE_KERNEL_READ);
        default: return 32'(CAUSE_FRAME);
      endcase
    endfunction

    function bit fault_in_kernel_load(port_fault_e fault);
      return fault == FAULT_KERNEL_SLVERR || fault == FAULT_KERNEL_MISSING_LAST ||
          fault == FAULT_KERNEL_STRAY || fault == FAULT_KERNEL_DECERR ||
          fault == FAULT_KERNEL_EARLY_LAST || fault == FAULT_KERNEL_MISSING_LAST_DECERR;
    endfunction

    // A fault that shows on a later beat than the first one released
    function bit fault_late_beat(port_fault_e fault);
      return fault == FAULT_READ_MISSING_LAST || fault == FAULT_KERNEL_MISSING_LAST ||
          fault == FAULT_KERNEL_MISSING_LAST_DECERR;
    endfunction

    // A protocol fault whose beat also carries an error response
    function bit fault_with_response(port_fault_e fault);
      return fault == FAULT_READ_EARLY_LAST_SLVERR || fault == FAULT_KERNEL_MISSING_LAST_DECERR ||
          fault == FAULT_READ_STRAY_SLVERR;
    endfunction

    // Count the beats held ahead of the faulty one
    function int unsigned beats_before_fault();
      int unsigned beats = 0;
      foreach (env.reader.bursts[i]) begin
        if (env.reader.bursts[i].fault) return beats + env.reader.bursts[i].fault_beat;
        beats += env.reader.bursts[i].length + 1;
      end
      log.fail("the faulty read burst is not among the bursts held");
      return beats;
    endfunction

    // Queue a frame start and the beats up to the one that breaks the rule, then one more beat.
    // Return the index of the breaking beat.
    function int unsigned queue_malformed(port_fault_e fault, ngb_job_t job);
      int unsigned breaking = fault == FAULT_TLAST_MISSING ? job.width / 2 - 1 : 1;
      env.stream.clear();
      // Hold the beats at once, because a beat once offered stays valid until it is taken
      env.stream.gap_until = 32'hFFFF_FFFF;
      env.stream.push_beat(16'h0100, 1'b1, 1'b0);
      for (int unsigned beat = 1; beat <= breaking; beat++) begin
        env.stream.push_beat(16'(beat * 32'h0101), fault == FAULT_TUSER_MID,
                             fault == FAULT_TLAST_EARLY);
      end
      env.stream.push_beat(16'hFFFF, 1'b0, 1'b0);
      return breaking;
    endfunction

    // APB accesses placed against a port error
    typedef enum int {
      ACCESS_READ,
      ACCESS_CLEAR,
      ACCESS_ABORT
    } log_access_e;

    function string access_name(log_access_e access);
      case (access)
        ACCESS_READ: return "read";
        ACCESS_CLEAR: return "clear";
        default: return "ABORT";
      endcase
    endfunction

    // Make one error at a port handshake, hold the channel, release it at one edge and read or
    // clear the log, or write ABORT, offset edges from the failing handshake
    task automatic log_timing_case(port_fault_e fault, ngb_case frame_case, ngb_job_t job,
                                   int offset, log_access_e access);
      channel_e channel = fault_channel(fault);
      bit kernel = fault_in_kernel_load(fault);
      bit clear = access == ACCESS_CLEAR;
      bit aborting = access == ACCESS_ABORT;
      bit [31:0] expected_cause = fault_cause(fault);
      bit [31:0] expected_status = kernel ? IRQ_KLOAD_DONE | IRQ_ERROR : IRQ_ERROR;
      bit [31:0] expected_address;
      int unsigned release_edge;
      int unsigned failing_beat = 0;
      int unsigned failing_edge;
      int unsigned seen_edge;
      int unsigned access_edge;
      int unsigned writes_before;
      int unsigned beats_before = env.reader.error_beats;
      int unsigned errors = 0;
      bit [31:0] first_address = 0;
      bit error;
      bit [31:0] rdata;
      bit [31:0] status;
      bit [31:0] cause;
      bit [31:0] address;
      bit logged;
      bit aborted;
      string relation = access == ACCESS_ABORT ? string'("from") : string'("after");
      string what = $sformatf(
          "%s, %s %0d edges %s it", fault_name(fault), access_name(access), offset, relation
      );
      clear_status();

      // Arm one error
      env.writer.error_ranges.delete();
      env.reader.error_ranges.delete();
      env.reader.clear_fault();
      case (fault)
        FAULT_WRITE_SLVERR, FAULT_WRITE_DECERR: begin
          ngb_error_range_t range;
          range.low  = job.image_base;
          range.high = job.image_base + job.width - 1;
          range.resp = fault == FAULT_WRITE_DECERR ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
          env.writer.error_ranges.push_back(range);
          env.arm_job(frame_case, job);
          expected_address = job.image_base;
        end
        FAULT_READ_SLVERR, FAULT_READ_DECERR: begin
          env.reader.error_ranges.push_back(
              beat_error(
              job.frame_base, fault == FAULT_READ_DECERR ? AXI_RESP_DECERR : AXI_RESP_SLVERR));
          env.reader.error_per_beat = 1'b1;
          env.arm_job(frame_case, job);
          expected_address = job.frame_base;
        end
        FAULT_READ_EARLY_LAST, FAULT_READ_EARLY_LAST_SLVERR: begin
          env.reader.arm_fault(READ_FAULT_EARLY_LAST, job.frame_base, 0,
                               fault == FAULT_READ_EARLY_LAST_SLVERR);
          env.arm_job(frame_case, job);
          expected_address = job.frame_base;
        end
        FAULT_READ_MISSING_LAST, FAULT_READ_STRAY, FAULT_READ_STRAY_SLVERR: begin
          env.reader.arm_fault(
              fault == FAULT_READ_MISSING_LAST ? READ_FAULT_MISSING_LAST : READ_FAULT_STRAY_BEAT,
              job.frame_base, 0, fault == FAULT_READ_STRAY_SLVERR);
          env.arm_job(frame_case, job);
          expected_address = fault == FAULT_READ_MISSING_LAST ? job.frame_base : 0;
        end
        FAULT_KERNEL_SLVERR, FAULT_KERNEL_DECERR: begin
          env.reader.error_ranges.push_back(
              beat_error(
              job.kernel_base, fault == FAULT_KERNEL_DECERR ? AXI_RESP_DECERR : AXI_RESP_SLVERR));
          env.reader.error_per_beat = 1'b1;
          env.place_kernels(env.board.kernels, job.kernel_base);
          env.reader.set_kernels(job.kernel_base);
          expected_address = job.kernel_base;
        end
        FAULT_KERNEL_MISSING_LAST, FAULT_KERNEL_STRAY, FAULT_KERNEL_EARLY_LAST,
            FAULT_KERNEL_MISSING_LAST_DECERR: begin
          read_fault_e mode = READ_FAULT_MISSING_LAST;
          if (fault == FAULT_KERNEL_STRAY) mode = READ_FAULT_STRAY_BEAT;
          if (fault == FAULT_KERNEL_EARLY_LAST) mode = READ_FAULT_EARLY_LAST;
          env.place_kernels(env.board.kernels, job.kernel_base);
          env.reader.set_kernels(job.kernel_base);
          env.reader.arm_fault(mode, job.kernel_base, 0, fault_with_response(fault));
          if (fault == FAULT_KERNEL_MISSING_LAST_DECERR) env.reader.fault_resp = AXI_RESP_DECERR;
          expected_address = fault == FAULT_KERNEL_STRAY ? 0 : job.kernel_base;
        end
        default: begin
          failing_beat = queue_malformed(fault, job);
          expected_address = 0;
        end
      endcase
      env.write_job(job);
      // Enable ERROR alone, so that o_irq gives the edge that sets it, and ABORTED when aborting
      env.write(REG_IRQ_ENABLE, aborting ? IRQ_ERROR | IRQ_ABORTED : IRQ_ERROR);
      writes_before = env.aw_valid_cycles + env.w_valid_cycles;
      clear_events();

      // Start, release the held channel and place the access
      start_held(channel, kernel ? CMD_KLOAD : CMD_START, job, 30, what, release_edge);
      if (release_edge == 0) begin
        env.reader.error_per_beat = 1'b0;
        env.reader.clear_fault();
        return;
      end
      if (fault_late_beat(fault)) failing_beat = beats_before_fault();
      failing_edge = release_edge + failing_beat;
      release_with_access(channel, release_edge, !aborting ? clear : 1'b1,
                          aborting ? REG_CTRL : REG_ERR_CAUSE, aborting ? CMD_ABORT : 0,
                          failing_edge + offset, aborting && !kernel, error, rdata, access_edge);
      env.wait_irq(env.job_bound(job), what);
      env.wait_idle(env.job_bound(job), what);
      env.read(REG_IRQ_STATUS, status);
      env.read(REG_ERR_CAUSE, cause);
      env.read(REG_ERR_ADDR, address);
      if (channel == CHANNEL_STREAM)
        seen_edge = t_edges.size() > failing_beat ? t_edges[failing_beat] : 0;
      else if (fault_late_beat(fault))
        seen_edge = env.reader.fault_cycle < 0 ? 0 : env.reader.fault_cycle;
      else seen_edge = channel_first_edge(channel);
      log.note($sformatf(
               "%s: failing handshake at edge %0d, access at %0d, status set at %0d, read 0x%0h, IRQ_STATUS 0x%0h ERR_CAUSE 0x%0h ERR_ADDR 0x%08h",
               what,
               seen_edge,
               access_edge,
               status_edge(),
               rdata,
               status,
               cause,
               address
               ));
      if (error) log.fail($sformatf("%s: the access got PSLVERR", what));

      // An ABORT before the failing handshake ends a job as ABORTED. The error then reaches
      // the log if its handshake is taken in the abort drain. A stray beat may find RREADY low
      // once no burst is outstanding, and then it is never taken.
      aborted = aborting && !kernel && offset < 0;
      if (aborted) expected_status = IRQ_ABORTED;
      if (aborted && channel == CHANNEL_STRAY && seen_edge == 0) begin
        log.note($sformatf("%s: the stray beat was not taken after the ABORT", what));
        if (cause != 0 || address != 0)
          log.fail($sformatf(
                   "%s: ERR_CAUSE 0x%0h ERR_ADDR 0x%08h with no stray beat taken, expected an empty log",
                   what,
                   cause,
                   address
                   ));
        if (status != IRQ_ABORTED)
          log.fail($sformatf("%s: IRQ_STATUS 0x%0h, expected ABORTED", what, status));
        env.reader.clear_fault();
        hold_channel(channel, 0);
        clear_status();
        return;
      end
      if (seen_edge != failing_edge)
        log.fail($sformatf(
                 "%s: failing handshake at edge %0d, expected %0d", what, seen_edge, failing_edge));

      // Check that exactly one error was made at the port
      case (channel)
        CHANNEL_WRITE_RESPONSE: begin
          errors = env.writer.error_responses;
          first_address = env.writer.first_error_address;
        end
        CHANNEL_READ_DATA, CHANNEL_STRAY: begin
          // Count a burst beat with a protocol fault and an error response once
          bit both = channel == CHANNEL_READ_DATA && fault_with_response(fault);
          errors = env.reader.error_beats - beats_before;
          if (env.reader.fault_cycle >= 0 && !both) errors++;
          if (both && env.reader.error_cycle != env.reader.fault_cycle)
            log.fail($sformatf(
                     "%s: error response at edge %0d and protocol fault at edge %0d, expected one beat",
                     what,
                     env.reader.error_cycle,
                     env.reader.fault_cycle
                     ));
          first_address = env.reader.first_error_address;
        end
        default: begin
          errors = t_edges.size() > failing_beat ? 1 : 0;
          if (t_edges.size() > failing_beat + 1)
            log.note($sformatf("%s: the beat after the malformed one was taken too", what));
        end
      endcase
      if (errors != 1 || first_address != expected_address)
        log.fail($sformatf(
                 "%s: %0d errors at the port, the first for 0x%08h, expected one for 0x%08h",
                 what,
                 errors,
                 first_address,
                 expected_address
                 ));
      if (status != expected_status)
        log.fail($sformatf("%s: IRQ_STATUS 0x%0h, expected 0x%0h", what, status, expected_status));

      // Check the logging edge, two edges after the handshake and by the edge that sets ERROR
      if (!aborted && status_edge() < failing_edge + 2)
        log.fail($sformatf(
                 "%s: ERROR set at edge %0d, before the logging edge %0d",
                 what,
                 status_edge(),
                 failing_edge + 2
                 ));
      logged = clear ? offset <= 2 : 1'b1;
      if (access == ACCESS_READ && rdata != (offset <= 2 ? 0 : expected_cause))
        log.fail($sformatf(
                 "%s: read 0x%0h, expected %s",
                 what,
                 rdata,
                 offset <= 2 ? "the empty log" : $sformatf(
                     "cause %0d", expected_cause
                 )
                 ));
      if (cause != (logged ? expected_cause : 0) || address != (logged ? expected_address : 0))
        log.fail($sformatf(
                 "%s: ERR_CAUSE 0x%0h ERR_ADDR 0x%08h at the end, expected %s",
                 what,
                 cause,
                 address,
                 logged ? $sformatf(
                     "cause %0d at 0x%08h", expected_cause, expected_address
                 ) : "an empty log"
                 ));

      // Check what was written and tidy up
      if (channel == CHANNEL_WRITE_RESPONSE) begin
        env.check_partial(job, what);
      end else if (env.aw_valid_cycles + env.w_valid_cycles != writes_before) begin
        log.fail($sformatf("%s: writes after the error", what));
      end
      if (channel != CHANNEL_WRITE_RESPONSE && channel != CHANNEL_STREAM &&
          env.reader.bursts.size() != 0)
        log.fail($sformatf(
                 "%s: %0d read bursts outstanding after the end", what, env.reader.bursts.size()));
      if (kernel) env.expect_read(REG_KVALID, 0, {what, ": KVALID after the failed load"});
      env.writer.error_ranges.delete();
      env.reader.error_ranges.delete();
      env.reader.error_per_beat = 1'b0;
      env.reader.clear_fault();
      env.stream.clear();
      hold_channel(channel, 0);
      clear_status();
    endtask

    // Read the log on the edges 0 to 5 after the failing handshake, then clear it on them
    task automatic log_timing_sweep(port_fault_e fault, ngb_case frame_case, ngb_job_t job);
      log.note($sformatf("read and clear the log around the handshake of %s", fault_name(fault)));
      for (int offset = 0; offset <= 5; offset++)
        log_timing_case(fault, frame_case, job, offset, ACCESS_READ);
      for (int offset = 0; offset <= 5; offset++)
        log_timing_case(fault, frame_case, job, offset, ACCESS_CLEAR);
    endtask

    // The same, then write ABORT from 2 edges before to 1 edge after the failing handshake
    task automatic log_abort_sweep(port_fault_e fault, ngb_case frame_case, ngb_job_t job);
      log_timing_sweep(fault, frame_case, job);
      log.note($sformatf("write ABORT around the handshake of %s", fault_name(fault)));
      for (int offset = -2; offset <= 1; offset++)
        log_timing_case(fault, frame_case, job, offset, ACCESS_ABORT);
    endtask

`ifndef NGB_STREAM
    task automatic test_log_timing();
      ngb_case  frame_case;
      ngb_job_t job;
      bring_up_stripes(frame_case, job, 1'b1);
      log_timing_sweep(FAULT_WRITE_SLVERR, frame_case, job);
      log.note("read the log around the edge that logs a failed START check");
      for (int offset = 2; offset <= 4; offset++) begin
        int unsigned start_edge;
        int unsigned read_edge;
        bit [31:0] rdata;
        string step = $sformatf("read %0d edges after a START with a bad size", offset);
        clear_status();
        env.write_job(job);
        size_error_access(1'b0, offset, start_edge, read_edge, rdata);
        log.note($sformatf(
                 "%s: ERROR set at edge %0d, read 0x%0h at %0d",
                 step,
                 int'(status_edge()) - int'(start_edge),
                 rdata,
                 read_edge - start_edge
                 ));
        if (irq_rise == 0 || status_edge() != start_edge + 2)
          log.fail($sformatf("%s: ERROR not set 2 edges after START", step));
        if (rdata != (offset <= 2 ? 0 : 32'(CAUSE_SIZE)))
          log.fail($sformatf(
                   "%s: read 0x%0h, expected %s",
                   step,
                   rdata,
                   offset <= 2 ? string'("the empty log") : string'("SIZE")
                   ));
      end
      clear_status();
      env.write_job(job);
      env.job_on_case(frame_case, job, "job after the log timing");
    endtask

    task automatic test_log_timing_read();
      ngb_case  frame_case;
      ngb_job_t job;
      bring_up_stripes(frame_case, job);
      log_timing_sweep(FAULT_READ_SLVERR, frame_case, job);
      log_timing_sweep(FAULT_READ_EARLY_LAST, frame_case, job);
      log_timing_sweep(FAULT_KERNEL_SLVERR, frame_case, job);
      reload_and_run(frame_case, job, "job after the log timing");
    endtask

    task automatic test_log_timing_decerr();
      ngb_case  frame_case;
      ngb_job_t job;
      bring_up_stripes(frame_case, job, 1'b1);
      log_abort_sweep(FAULT_WRITE_DECERR, frame_case, job);
      log_abort_sweep(FAULT_READ_DECERR, frame_case, job);
      env.job_on_case(frame_case, job, "job after the log timing");
    endtask

    task automatic test_log_timing_protocol();
      ngb_case  frame_case;
      ngb_job_t job;
      bring_up_stripes(frame_case, job);
      log_abort_sweep(FAULT_READ_MISSING_LAST, frame_case, job);
      log_abort_sweep(FAULT_READ_STRAY, frame_case, job);
      log_abort_sweep(FAULT_KERNEL_MISSING_LAST, frame_case, job);
      log_abort_sweep(FAULT_KERNEL_STRAY, frame_case, job);
      reload_and_run(frame_case, job, "job after the log timing");
    endtask

    task automatic test_log_timing_kernel();
      ngb_case  frame_case;
      ngb_job_t job;
      bring_up_stripes(frame_case, job);
      log_abort_sweep(FAULT_KERNEL_DECERR, frame_case, job);
      log_abort_sweep(FAULT_KERNEL_EARLY_LAST, frame_case, job);
      reload_and_run(frame_case, job, "job after the log timing");
    endtask

    // A protocol fault and an error response on one beat, logged once as PROTOCOL
    task automatic test_log_timing_both();
      ngb_case  frame_case;
      ngb_job_t job;
      bring_up_stripes(frame_case, job);
      log_abort_sweep(FAULT_READ_EARLY_LAST_SLVERR, frame_case, job);
      log_abort_sweep(FAULT_READ_STRAY_SLVERR, frame_case, job);
      log_abort_sweep(FAULT_KERNEL_MISSING_LAST_DECERR, frame_case, job);
      reload_and_run(frame_case, job, "job after the log timing", "the failed load");
    endtask
`endif

    //-------------------------------------------------------------------------
    // Edge that sets OVERFLOW, and errors lost between a read and a clear
    //-------------------------------------------------------------------------
    // An error as the log takes it
    typedef struct {
      int unsigned log_edge;
      bit [3:0] cause;
      bit [31:0] address;
    } log_entry_t;

    // Offset of an access that is left out
    localparam int NO_ACCESS = -99;

    // Handshakes that errors_case fails
    typedef enum int {
      SOURCE_WRITE,
      SOURCE_FRAME,
      SOURCE_KERNEL,
      SOURCE_FRAME_BURST,
      SOURCE_KERNEL_BURST,
      SOURCE_STREAM
    } error_source_e;

    function string source_noun(error_source_e source);
      case (source)
        SOURCE_WRITE: return "write response";
        SOURCE_FRAME: return "frame beat";
        SOURCE_KERNEL: return "kernel beat";
        SOURCE_FRAME_BURST: return "beat of one frame burst";
        SOURCE_KERNEL_BURST: return "beat of one kernel burst";
        default: return "malformed stream beat";
      endcase
    endfunction

    function channel_e source_channel(error_source_e source);
      case (source)
        SOURCE_WRITE: return CHANNEL_WRITE_RESPONSE;
        SOURCE_STREAM: return CHANNEL_STREAM;
        default: return CHANNEL_READ_DATA;
      endcase
    endfunction

    function bit source_in_kernel_load(error_source_e source);
      return source == SOURCE_KERNEL || source == SOURCE_KERNEL_BURST;
    endfunction

    // Failing beats of one burst, which the log takes as one error
    function bit source_one_burst(error_source_e source);
      return source == SOURCE_FRAME_BURST || source == SOURCE_KERNEL_BURST;
    endfunction

    // Apply the error log rules to the errors, in edge order, and to a clear on clear_edge (0
    // for none), over the edges before end_edge. A clear on the logging edge of an error
    // comes first, so that error is stored. Return ERR_CAUSE, and ERR_ADDR in address.
    function bit [31:0] model_log(log_entry_t errors[$], int unsigned clear_edge,
                                  int unsigned end_edge, output bit [31:0] address);
      bit [3:0] cause = 0;
      bit overflow = 1'b0;
      bit cleared = clear_edge == 0;
      address = 0;
      foreach (errors[i]) begin
        if (errors[i].log_edge >= end_edge) break;
        if (!cleared && clear_edge <= errors[i].log_edge) begin
          cause = 0;
          overflow = 1'b0;
          address = 0;
          cleared = 1'b1;
        end
        if (cause == 0) begin
          cause   = errors[i].cause;
          address = errors[i].address;
        end else begin
          overflow = 1'b1;
        end
      end
      if (!cleared && clear_edge < end_edge) begin
        cause = 0;
        overflow = 1'b0;
        address = 0;
      end
      return {23'b0, overflow, 4'b0, cause};
    endfunction

    // Fill the log with SIZE from a START that fails its checks, with the interrupts disabled,
    // add that error to errors and clear IRQ_STATUS
    task automatic fill_log_with_size(ref log_entry_t errors[$]);
      log_entry_t entry;
      env.write(REG_IRQ_ENABLE, 0);
      env.write(REG_WIDTH, 48);
      env.write(REG_CTRL, CMD_START);
      env.wait_cycles(4);
      entry.log_edge = log.cycle;
      entry.cause = CAUSE_SIZE;
      entry.address = 0;
      errors.push_back(entry);
      env.write(REG_IRQ_STATUS, 32'hF);
    endtask

    // Release the held channel for edge release_edge. With gap above 1, hold it again after
    // edge first_edge, so that the next handshake comes gap edges after it.
    task automatic release_twice(channel_e channel, int unsigned release_edge,
                                 int unsigned first_edge, int unsigned gap);
      release_channel(channel, release_edge);
      if (gap < 2) return;
      while (log.cycle < first_edge) begin
        @(negedge vif.clk);
        #READ_TIME;
      end
      hold_channel(channel, first_edge + gap - 1);
    endtask

    // Enough handshakes wait on the held channel: two write responses, two read bursts or a
    // ready capture
    function bit source_waiting(error_source_e source);
      case (source)
        SOURCE_WRITE: return env.writer.responses.size() >= 2;
        SOURCE_STREAM: return vif.tready === 1'b1;
        default: return env.reader.bursts.size() >= 2;
      endcase
    endfunction

    // Fail count handshakes of a source, the second gap edges after the first: write
    // responses, the last beat of the first read burst and the first beat of the second, beats
    // 0 and gap of the first read burst, or the stream beat that makes the frame malformed.
    // With log_full the log holds SIZE before the job starts. Read ERR_CAUSE read_offset
    // edges and clear the log clear_offset edges from the first failing handshake, leaving out
    // an access at NO_ACCESS. Check the read and the log at the end against the rules. Return
    // the value read and the number of errors logged after the read and before the clear.
    task automatic errors_case(error_source_e source, ngb_case frame_case, ngb_job_t job,
                               int unsigned count, int unsigned gap, int read_offset,
                               int clear_offset, string what, output bit [31:0] read_value,
                               output int unsigned lost, input bit log_full = 1'b0,
                               input port_fault_e malformed = FAULT_TUSER_MID);
      channel_e channel = source_channel(source);
      bit write = source == SOURCE_WRITE;
      bit stream = source == SOURCE_STREAM;
      bit kernel = source_in_kernel_load(source);
      bit one_burst = source_one_burst(source);
      bit [3:0] cause_code;
      bit [31:0] expected_status = kernel ? IRQ_KLOAD_DONE | IRQ_ERROR : IRQ_ERROR;
      log_entry_t errors[$];
      log_entry_t entry;
      int unsigned start;
      int unsigned release_edge;
      int unsigned first_index = 0;
      int unsigned step = 1;
      int unsigned first_edge;
      int unsigned read_edge = 0;
      int unsigned clear_edge = 0;
      int unsigned writes_before;
      int unsigned beats_before = env.reader.error_beats;
      int unsigned failed;
      int unsigned taken[$];
      bit read_error = 1'b0;
      bit clear_error = 1'b0;
      bit [31:0] unused;
      bit [31:0] status;
      bit [31:0] cause;
      bit [31:0] address;
      bit [31:0] expected_read;
      bit [31:0] expected_cause;
      bit [31:0] expected_address;
      string edges = "";
      read_value = 0;
      lost = 0;
      case (source)
        SOURCE_WRITE: cause_code = CAUSE_WRITE;
        SOURCE_FRAME, SOURCE_FRAME_BURST: cause_code = CAUSE_READ;
        SOURCE_STREAM: cause_code = CAUSE_FRAME;
        default: cause_code = CAUSE_KERNEL_READ;
      endcase
      if (stream && count != 1) log.fail($sformatf("%s: a stream frame fails only once", what));
      clear_status();
      env.writer.error_ranges.delete();
      env.reader.error_ranges.delete();
      env.reader.clear_fault();

      // Fill the log with SIZE from a START that fails its checks
      if (log_full) fill_log_with_size(errors);

      // Arm the job or the kernel load
      if (kernel) begin
        env.place_kernels(env.board.kernels, job.kernel_base);
        env.reader.set_kernels(job.kernel_base);
      end else begin
        env.arm_job(frame_case, job);
      end
      if (stream) first_index = queue_malformed(malformed, job);
      env.write_job(job);
      env.write(REG_IRQ_ENABLE, IRQ_ERROR);
      writes_before = env.aw_valid_cycles + env.w_valid_cycles;
      clear_events();

      // Start with the channel held until enough handshakes wait on it
      hold_channel(channel, 32'hFFFF_FFFF);
      env.write(REG_CTRL, kernel ? CMD_KLOAD : CMD_START);
      start = log.cycle;
      while (!source_waiting(source) && log.cycle - start < env.job_bound(job)) env.wait_cycles(1);
      if (!source_waiting(source)) begin
        log.fail($sformatf("%s: too few handshakes waited on the held channel", what));
        hold_channel(channel, 0);
        return;
      end
      release_edge = log.cycle + 30;

      // Fail the first response and the second, the last beat of the first read burst and the
      // first beat of the second, or two beats of the first read burst. The second is DECERR.
      if (source == SOURCE_FRAME || source == SOURCE_KERNEL)
        first_index = env.reader.bursts[0].length;
      if (one_burst) begin
        step = gap;
        if (gap == 0 || gap > env.reader.bursts[0].length)
          log.fail($sformatf(
                   "%s: beat %0d is not in the first burst of %0d beats",
                   what,
                   gap,
                   env.reader.bursts[0].length + 1
                   ));
      end
      first_edge = release_edge + first_index;
      for (int unsigned i = 0; i < count; i++) begin
        bit [1:0] resp = i == 0 ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
        entry.log_edge = first_edge + i * gap + 2;
        entry.cause = cause_code;
        entry.address = 0;
        case (source)
          SOURCE_WRITE: begin
            env.writer.set_response(i, resp);
            entry.address = env.writer.responses[i].address;
          end
          SOURCE_FRAME, SOURCE_KERNEL: begin
            entry.address = env.reader.bursts[i].address;
            env.reader.error_ranges.push_back(
                beat_error(i == 0 ? entry.address + 8 * first_index : entry.address, resp));
          end
          SOURCE_FRAME_BURST, SOURCE_KERNEL_BURST: begin
            entry.address = env.reader.bursts[0].address;
            env.reader.error_ranges.push_back(beat_error(entry.address + 8 * i * gap, resp));
          end
          default: ;
        endcase
        // A later failing beat of the same burst is no new error
        if (i == 0 || !one_burst) errors.push_back(entry);
      end
      env.reader.error_per_beat = !write && !stream;

      // Release the channel and place the accesses
      fork
        release_twice(channel, release_edge, first_edge, count > 1 && !one_burst ? gap : 0);
        begin
          if (read_offset != NO_ACCESS)
            env.apb.access_at(1'b0, REG_ERR_CAUSE, 0, 4'hF, int'(first_edge) + read_offset,
                              clear_offset == read_offset + 2, read_value, read_error, read_edge);
          if (clear_offset != NO_ACCESS)
            env.apb.access_at(1'b1, REG_ERR_CAUSE, 0, 4'hF, int'(first_edge) + clear_offset, 1'b0,
                              unused, clear_error, clear_edge);
        end
      join
      env.wait_irq(env.job_bound(job), what);
      env.wait_idle(env.job_bound(job), what);
      env.read(REG_IRQ_STATUS, status);
      env.read(REG_ERR_CAUSE, cause);
      env.read(REG_ERR_ADDR, address);
      case (channel)
        CHANNEL_WRITE_RESPONSE: begin
          taken  = b_edges;
          failed = env.writer.error_responses;
        end
        CHANNEL_STREAM: begin
          taken  = t_edges;
          failed = t_edges.size() > first_index ? 1 : 0;
        end
        default: begin
          taken  = r_edges;
          failed = env.reader.error_beats - beats_before;
        end
      endcase
      for (int unsigned i = 0; i < count; i++) begin
        int unsigned index = first_index + i * step;
        edges = $sformatf(
            "%s%s%0d",
            edges,
            i == 0 ? string'("") : string'(" and "),
            taken.size() > index ? taken[index] : 0
        );
      end
      log.note($sformatf(
               "%s: failing handshakes at edges %s, read at %0d gave 0x%0h, clear at %0d, ERROR at %0d, ERR_CAUSE 0x%0h ERR_ADDR 0x%08h",
               what,
               edges,
               read_edge,
               read_value,
               clear_edge,
               status_edge(),
               cause,
               address
               ));
      if (read_error || clear_error) log.fail($sformatf("%s: an access got PSLVERR", what));

      // Check the handshakes that failed
      if (failed != count)
        log.fail($sformatf("%s: %0d failing handshakes, expected %0d", what, failed, count));
      for (int unsigned i = 0; i < count; i++) begin
        int unsigned expected_edge = first_edge + i * gap;
        int unsigned index = first_index + i * step;
        if (taken.size() <= index || taken[index] != expected_edge)
          log.fail($sformatf(
                   "%s: failing handshake %0d at edge %0d, expected %0d",
                   what,
                   i + 1,
                   taken.size() > index ? taken[index] : 0,
                   expected_edge
                   ));
      end
      if (status != expected_status)
        log.fail($sformatf("%s: IRQ_STATUS 0x%0h, expected 0x%0h", what, status, expected_status));
      if (status_edge() < errors[errors.size()-1].log_edge)
        log.fail($sformatf(
                 "%s: ERROR set at edge %0d, before the logging edge %0d of the last error",
                 what,
                 status_edge(),
                 errors[errors.size()-1].log_edge
                 ));

      // Check the read and the log at the end against the rules
      expected_read  = model_log(errors, clear_edge, read_edge, unused);
      expected_cause = model_log(errors, clear_edge, 32'hFFFF_FFFF, expected_address);
      if (read_offset != NO_ACCESS && read_value != expected_read)
        log.fail($sformatf(
                 "%s: read at edge %0d gave 0x%0h, expected 0x%0h",
                 what,
                 read_edge,
                 read_value,
                 expected_read
                 ));
      if (cause != expected_cause || address != expected_address)
        log.fail($sformatf(
                 "%s: ERR_CAUSE 0x%0h ERR_ADDR 0x%08h at the end, expected 0x%0h at 0x%08h",
                 what,
                 cause,
                 address,
                 expected_cause,
                 expected_address
                 ));
      if (read_offset != NO_ACCESS && clear_offset != NO_ACCESS)
        foreach (errors[i])
          if (errors[i].log_edge >= read_edge && errors[i].log_edge < clear_edge) lost++;

      // Check what was written and tidy up
      if (write) begin
        env.check_partial(job, what);
      end else begin
        if (env.aw_valid_cycles + env.w_valid_cycles != writes_before)
          log.fail($sformatf("%s: writes after the error", what));
        if (!stream && env.reader.bursts.size() != 0)
          log.fail($sformatf(
                   "%s: %0d read bursts outstanding after the end", what, env.reader.bursts.size()
                   ));
      end
      if (kernel) env.expect_read(REG_KVALID, 0, {what, ": KVALID after the failed load"});
      env.writer.error_ranges.delete();
      env.reader.error_ranges.delete();
      env.reader.error_per_beat = 1'b0;
      if (stream) env.stream.clear();
      hold_channel(channel, 0);
      clear_status();
    endtask

    // Read, then clear, the log on each edge from the first failing handshake to 4 edges after
    // the second, which comes first_gap to last_gap edges after the first. With near_second
    // set, read and clear only on the logging edge of the second and on the edge after it.
    // Two failing beats of one burst are one error, so no read may show OVERFLOW.
    task automatic overflow_sweep(error_source_e source, ngb_case frame_case, ngb_job_t job,
                                  int unsigned first_gap = 1, int unsigned last_gap = 3,
                                  bit near_second = 1'b0);
      string noun = source_noun(source);
      bit [31:0] read_value;
      int unsigned lost;
      for (int unsigned gap = first_gap; gap <= last_gap; gap++) begin
        int first_overflow = -1;
        // The second error is logged 2 edges after its handshake, and read on the next edge
        int expected_overflow = source_one_burst(source) ? -1 : int'(gap) + 3;
        int offsets[$];
        if (near_second) begin
          offsets.push_back(int'(gap) + 2);
          offsets.push_back(int'(gap) + 3);
        end else begin
          for (int offset = 0; offset <= int'(gap) + 4; offset++) offsets.push_back(offset);
        end
        log.note($sformatf(
                 "second failing %s %0d edges after the first: read, then clear, the log around both",
                 noun,
                 gap
                 ));
        foreach (offsets[i]) begin
          errors_case(source, frame_case, job, 2, gap, offsets[i], NO_ACCESS, $sformatf(
                      "second %s %0d edges after the first, read %0d edges after the first",
                      noun,
                      gap,
                      offsets[i]
                      ), read_value, lost);
          if (read_value[8] && first_overflow < 0) first_overflow = offsets[i];
        end
        log.note($sformatf(
                 "second %s %0d edges after the first: OVERFLOW first read %0d edges after the first",
                 noun,
                 gap,
                 first_overflow
                 ));
        if (first_overflow != expected_overflow)
          log.fail($sformatf(
                   "second %s %0d edges after the first: OVERFLOW first read at offset %0d, expected %0d",
                   noun,
                   gap,
                   first_overflow,
                   expected_overflow
                   ));
        foreach (offsets[i])
        errors_case(source, frame_case, job, 2, gap, NO_ACCESS, offsets[i], $sformatf(
                    "second %s %0d edges after the first, clear %0d edges after the first",
                    noun,
                    gap,
                    offsets[i]
                    ), read_value, lost);
      end
    endtask

    // Read, then clear, the log on the edges 0 to 5 after a malformed stream beat while the
    // log holds SIZE from an earlier START
    task automatic full_log_sweep(port_fault_e malformed, ngb_case frame_case, ngb_job_t job);
      string noun = fault_name(malformed);
      bit [31:0] read_value;
      int unsigned lost;
      int first_overflow = -1;
      log.note($sformatf("%s with the log full: read, then clear, the log around it", noun));
      for (int offset = 0; offset <= 5; offset++) begin
        errors_case(SOURCE_STREAM, frame_case, job, 1, 0, offset, NO_ACCESS, $sformatf(
                    "%s with the log full, read %0d edges after it", noun, offset), read_value,
                    lost, 1'b1, malformed);
        if (read_value[8] && first_overflow < 0) first_overflow = offset;
      end
      log.note($sformatf(
               "%s with the log full: OVERFLOW first read %0d edges after it", noun, first_overflow
               ));
      // The error sets OVERFLOW on its logging edge, 2 edges after the beat
      if (first_overflow != 3)
        log.fail($sformatf(
                 "%s with the log full: OVERFLOW first read at offset %0d, expected 3",
                 noun,
                 first_overflow
                 ));
      for (int offset = 0; offset <= 5; offset++)
        errors_case(SOURCE_STREAM, frame_case, job, 1, 0, NO_ACCESS, offset, $sformatf(
                    "%s with the log full, clear %0d edges after it", noun, offset), read_value,
                    lost, 1'b1, malformed);
    endtask

    // Read ERR_CAUSE and clear the log two edges later, as software does, while one error, or
    // a second one 2 edges after the first, is logged around the two accesses. Check the read
    // offsets at which an error is lost.
    task automatic loss_sweep(error_source_e source, ngb_case frame_case, ngb_job_t job,
                              int unsigned count, input port_fault_e malformed = FAULT_TUSER_MID);
      string noun = $sformatf("failing %s", source_noun(source));
      bit [31:0] read_value;
      int unsigned lost;
      string lost_offsets = "";
      if (source == SOURCE_STREAM) noun = fault_name(malformed);
      if (count == 1) begin
        log.note($sformatf("one error (%s): read, and clear 2 edges later, around it", noun));
        for (int offset = -1; offset <= 3; offset++) begin
          errors_case(
              source, frame_case, job, 1, 0, offset, offset + 2, $sformatf(
              "one error (%s), read %0d and clear %0d edges after it", noun, offset, offset + 2),
              read_value, lost, 1'b0, malformed);
          if (lost != 0) lost_offsets = $sformatf("%s %0d", lost_offsets, offset);
        end
        log.note($sformatf("one error (%s): lost with the read at offsets%s", noun, lost_offsets));
        // The read on the edge before the logging edge or on it still sees the empty log
        if (lost_offsets != " 1 2")
          log.fail($sformatf(
                   "one error (%s): lost with the read at offsets%s, expected 1 and 2",
                   noun,
                   lost_offsets
                   ));
        return;
      end
      log.note($sformatf("two errors (%s) 2 edges apart, read and clear around the second", noun));
      for (int offset = 1; offset <= 5; offset++) begin
        errors_case(source, frame_case, job, 2, 2, offset, offset + 2, $sformatf(
                    "two errors (%s), read %0d and clear %0d edges after the first",
                    noun,
                    offset,
                    offset + 2
                    ), read_value, lost);
        if (lost != 0) lost_offsets = $sformatf("%s %0d", lost_offsets, offset);
      end
      log.note($sformatf(
               "two errors (%s): an error lost with the read at offsets%s", noun, lost_offsets));
      // The first error is lost before the second is logged, the second's OVERFLOW after it
      if (lost_offsets != " 1 2 3 4")
        log.fail($sformatf(
                 "two errors (%s): an error lost with the read at offsets%s, expected 1 to 4",
                 noun,
                 lost_offsets
                 ));
    endtask

    // Read ERR_CAUSE and clear the log two edges later around failing write responses and, in
    // the stream build, malformed beats
    task automatic test_log_loss();
      ngb_case  frame_case;
      ngb_job_t job;
      bring_up_stripes(frame_case, job, 1'b1);
      loss_sweep(SOURCE_WRITE, frame_case, job, 1);
      loss_sweep(SOURCE_WRITE, frame_case, job, 2);
`ifdef NGB_STREAM
      loss_sweep(SOURCE_STREAM, frame_case, job, 1, FAULT_TUSER_MID);
      loss_sweep(SOURCE_STREAM, frame_case, job, 1, FAULT_TLAST_EARLY);
      loss_sweep(SOURCE_STREAM, frame_case, job, 1, FAULT_TLAST_MISSING);
`endif
      env.job_on_case(frame_case, job, "job after the lost errors");
    endtask

`ifndef NGB_STREAM
    task automatic test_log_overflow();
      ngb_case  frame_case;
      ngb_job_t job;
      bring_up_stripes(frame_case, job, 1'b1);
      overflow_sweep(SOURCE_WRITE, frame_case, job);
      overflow_sweep(SOURCE_FRAME, frame_case, job);
      env.job_on_case(frame_case, job, "job after the overflow sweeps");
    endtask

    // The second error 4 to 8 edges after the first
    task automatic test_log_overflow_late();
      ngb_case  frame_case;
      ngb_job_t job;
      bring_up_stripes(frame_case, job, 1'b1);
      overflow_sweep(SOURCE_WRITE, frame_case, job, 4, 8, 1'b1);
      overflow_sweep(SOURCE_FRAME, frame_case, job, 4, 8, 1'b0);
      env.job_on_case(frame_case, job, "job after the overflow sweeps");
    endtask

    // Two failing kernel bursts in one load, and the loss between a read and a clear
    task automatic test_log_kernel_errors();
      ngb_case  frame_case;
      ngb_job_t job;
      bring_up_stripes(frame_case, job);
      overflow_sweep(SOURCE_KERNEL, frame_case, job, 1, 8, 1'b0);
      loss_sweep(SOURCE_KERNEL, frame_case, job, 1);
      loss_sweep(SOURCE_KERNEL, frame_case, job, 2);
      reload_and_run(frame_case, job, "job after the kernel load errors");
    endtask

    // Two failing beats of one burst, read and cleared between them
    task automatic test_log_burst_clear();
      ngb_case  frame_case;
      ngb_job_t job;
      bring_up_stripes(frame_case, job);
      overflow_sweep(SOURCE_FRAME_BURST, frame_case, job, 4, 4, 1'b0);
      overflow_sweep(SOURCE_KERNEL_BURST, frame_case, job, 8, 8, 1'b0);
      reload_and_run(frame_case, job, "job after the burst errors");
    endtask

    // Place the failing handshakes while the other channels are held back at random
    task automatic test_log_backpressure();
      ngb_case frame_case;
      ngb_job_t job;
      int unsigned w_held_before;
      int unsigned r_idle_before;
      bring_up_stripes(frame_case, job, 1'b1, 1);
      w_held_before = env.writer.w_held_edges;
      r_idle_before = read_idle_edges;
      log.note("write responses fail under random AR, R, AW and W backpressure");
      overflow_sweep(SOURCE_WRITE, frame_case, job, 2, 2, 1'b1);
      log.note("a frame beat fails under the same backpressure");
      log_timing_sweep(FAULT_READ_SLVERR, frame_case, job);
      log.note($sformatf(
               "backpressure in the sweeps: %0d edges with W waiting, %0d edges with a read burst outstanding and no R beat",
               env.writer.w_held_edges - w_held_before,
               read_idle_edges - r_idle_before
               ));
      if (env.writer.w_held_edges == w_held_before || read_idle_edges == r_idle_before)
        log.fail("the sweeps ran without backpressure on W or R");
      env.job_on_case(frame_case, job, "job under backpressure after the sweeps");
    endtask
`endif

`ifdef NGB_STREAM
    task automatic test_log_timing_stream();
      ngb_case  frame_case;
      ngb_job_t job;
      bring_up_stripes(frame_case, job);
      log_timing_sweep(FAULT_TUSER_MID, frame_case, job);
      log_timing_sweep(FAULT_TLAST_EARLY, frame_case, job);
      log_timing_sweep(FAULT_TLAST_MISSING, frame_case, job);
      env.job_on_case(frame_case, job, "job after the log timing");
    endtask

    // Two failing write responses, and each malformed beat with the log already full
    task automatic test_log_overflow_stream();
      ngb_case  frame_case;
      ngb_job_t job;
      bring_up_stripes(frame_case, job, 1'b1);
      overflow_sweep(SOURCE_WRITE, frame_case, job, 1, 3, 1'b1);
      full_log_sweep(FAULT_TUSER_MID, frame_case, job);
      full_log_sweep(FAULT_TLAST_EARLY, frame_case, job);
      full_log_sweep(FAULT_TLAST_MISSING, frame_case, job);
      env.job_on_case(frame_case, job, "job after the overflow sweeps");
    endtask
`endif

    //-------------------------------------------------------------------------
    // Q-channel against a kernel load
    //-------------------------------------------------------------------------
    // Lower QREQn and wait for the answer, then raise it and wait for run
    task automatic q_request(output bit accepted, output bit denied, input string what);
      env.q_request(accepted, denied, what);
    endtask

    task automatic q_release(string what);
      env.q_release(what);
    endtask

    // Write a command to CTRL while a Q-channel request falls offset cycles after its setup,
    // check that the earlier of the two wins, and release the request. The request is decided
    // at the edge where o_qacceptn or o_qdeny changes, and the command is accepted at the edge
    // of its APB transfer. The note begins with head and names the command as object and name.
    task automatic race_request(input bit [31:0] command, input string name, input string object,
                                input string head, input int offset, output bit refused,
                                output bit same_edge);
      bit [31:0] rdata;
      int unsigned transfer_edge;
      int unsigned answer_edge = 0;
      int delta;
      bit q_accepted;
      bit q_denied;
      string answer;
      // Command transfer 6 edges after the fork, request lowered offset cycles after it
      fork
        env.apb.access_at(1'b1, REG_CTRL, command, 4'hF, log.cycle + 6, 1'b0, rdata, refused,
                          transfer_edge);
        env.q_request_after(offset, 60, q_accepted, q_denied, answer_edge);
      join
      delta  = int'(answer_edge) - int'(transfer_edge);
      answer = "unanswered";
      if (q_accepted) answer = "accepted";
      if (q_denied) answer = "denied";
      log.note($sformatf(
               "%s decided %0d edges from %s, %s %s, request %s",
               head,
               delta,
               object,
               name,
               refused ? string'("refused") : string'("accepted"),
               answer
               ));
      if (!q_accepted && !q_denied) log.fail($sformatf("offset %0d: request unanswered", offset));
      if (q_accepted && q_denied)
        log.fail($sformatf("offset %0d: QACCEPTn low and QDENY high at once", offset));
      same_edge = delta == 0;
      if (delta < 0 && (!q_accepted || !refused))
        log.fail($sformatf(
                 "offset %0d: request decided %0d edges before the %s, expected it accepted and the %s refused",
                 offset,
                 -delta,
                 name,
                 name
                 ));
      if (delta >= 0 && (!q_denied || refused))
        log.fail($sformatf(
                 "offset %0d: request decided %0d edges after the %s, expected it denied and the %s accepted",
                 offset,
                 delta,
                 name,
                 name
                 ));
      q_release($sformatf("offset %0d", offset));
    endtask

    // Write START or KLOAD while a request is decided, over a range of offsets
    task automatic command_against_request(bit [31:0] command, ngb_case frame_case, ngb_job_t job);
      string name = command == CMD_KLOAD ? "KLOAD" : "START";
      bit same_seen = 1'b0;
      log.note($sformatf("%s written while a request is decided, over a range of offsets", name));
      if (command == CMD_START) void'(env.board.predict(frame_case, job));
      for (int offset = 0; offset < 9; offset++) begin
        bit refused;
        bit same_edge;
        if (command == CMD_KLOAD) begin
          env.reader.set_kernels(job.kernel_base);
        end else begin
          env.arm_job(frame_case, job);
          env.write_job(job);
        end
        race_request(command, name, $sformatf("the %s transfer", name), $sformatf(
                     "request lowered %0d cycles after the fork:", offset), offset, refused,
                     same_edge);
        if (same_edge) same_seen = 1'b1;
        if (!refused && command == CMD_KLOAD) begin
          env.wait_idle(40000, "kernel load started against a request");
          env.expect_read(REG_IRQ_STATUS, IRQ_KLOAD_DONE, "kernel load started against a request");
          env.expect_read(REG_KVALID, 1, "KVALID after the kernel load");
          if (env.reader.unread_kernel_bytes() != 0)
            log.fail(
                $sformatf(
                "offset %0d: %0d kernel bytes not read", offset, env.reader.unread_kernel_bytes()));
        end else if (!refused) begin
          env.wait_idle(env.job_bound(job), "job started against a request");
          env.expect_read(REG_IRQ_STATUS, IRQ_DONE, "job started against a request");
          env.check_done(job, $sformatf("job started against a request, offset %0d", offset));
        end
        env.write(REG_IRQ_STATUS, 32'hF);
      end
      if (!same_seen)
        log.fail(
            $sformatf(
            "no request was decided at the edge of the %s transfer, the check did not run", name));
    endtask

    task automatic test_qchannel_start();
      ngb_case  frame_case;
      ngb_job_t job;
      bring_up_stripes(frame_case, job);
      command_against_request(CMD_START, frame_case, job);
      env.write(REG_IRQ_ENABLE, 32'hF);
      env.job_on_case(frame_case, job, "job after the requests");
    endtask

`ifndef NGB_STREAM
    // Lower a request from 8 cycles before to 2 cycles after the end of a kernel load that
    // command starts and that takes length cycles, and check that each is denied. The notes
    // call the load name.
    task automatic requests_at_load_end(bit [31:0] command, bit [31:0] kernel_base,
                                        int unsigned length, bit [31:0] kvalid, string name);
      bit accepted;
      bit denied;
      for (int offset = -8; offset <= 2; offset++) begin
        env.reader.set_kernels(kernel_base);
        env.write(REG_CTRL, command);
        repeat (length + offset) @(negedge vif.clk);
        q_request(accepted, denied, $sformatf("request %0d cycles from the load end", offset));
        log.note($sformatf(
                 "request lowered %0d cycles from the end of %s: %s",
                 offset,
                 name,
                 accepted ? string'("accepted") : string'("denied")
                 ));
        if (accepted)
          log.fail($sformatf("offset %0d: request accepted around the end of %s", offset, name));
        q_release($sformatf("offset %0d", offset));
        env.wait_idle(40000, {name, " with a request near its end"});
        env.expect_irq_status(IRQ_KLOAD_DONE, {name, " with a request near its end"});
        env.expect_read(REG_KVALID, kvalid, {"KVALID after ", name});
      end
    endtask

    task automatic test_qchannel_kload();
      ngb_case frame_case;
      ngb_job_t job;
      int unsigned start;
      int unsigned length;
      int unsigned qactive_low = 0;
      bring_up_stripes(frame_case, job);

      command_against_request(CMD_KLOAD, frame_case, job);

      log.note("measure the kernel load from the KLOAD write to the interrupt");
      env.reader.set_kernels(job.kernel_base);
      env.write(REG_IRQ_ENABLE, IRQ_KLOAD_DONE);
      env.write(REG_CTRL, CMD_KLOAD);
      start = log.cycle;
      // QACTIVE may fall up to 3 cycles before the interrupt, as the load ends
      while (vif.irq !== 1'b1 && log.cycle - start < 40000) begin
        @(negedge vif.clk);
        #READ_TIME;
        if (vif.irq === 1'b1) break;
        if (!vif.qactive && log.cycle - start > 4) begin
          qactive_low++;
        end else if (vif.qactive && qactive_low != 0) begin
          log.fail($sformatf(
                   "QACTIVE low for %0d cycles in the middle of a kernel load", qactive_low));
          qactive_low = 0;
        end
      end
      length = log.cycle - start;
      log.note($sformatf("QACTIVE low in the last %0d cycles before the interrupt", qactive_low));
      if (qactive_low > 3)
        log.fail($sformatf("QACTIVE low for the last %0d cycles of a kernel load", qactive_low));
      env.expect_irq_status(IRQ_KLOAD_DONE, "kernel load to measure");
      log.note($sformatf("the interrupt rises %0d cycles after the KLOAD write", length));

      log.note("requests around the end of a kernel load are denied");
      requests_at_load_end(CMD_KLOAD, job.kernel_base, length, 1, "a kernel load");
      env.write(REG_IRQ_ENABLE, 32'hF);
      env.job_on_case(frame_case, job, "job after the kernel loads");
    endtask
`endif

    //-------------------------------------------------------------------------
    // Commands in the denied state
    //-------------------------------------------------------------------------
    // Check once per cycle that the Q-channel stays denied until the interrupt
    task automatic hold_denied(int unsigned bound, string what);
      int unsigned start = log.cycle;
      int unsigned bad = 0;
      while (vif.irq !== 1'b1 && log.cycle - start < bound) begin
        @(negedge vif.clk);
        #READ_TIME;
        if (!vif.qdeny || !vif.qacceptn) bad++;
      end
      if (vif.irq !== 1'b1) log.fail($sformatf("%s: no interrupt within %0d cycles", what, bound));
      if (bad != 0)
        log.fail($sformatf("%s: Q-channel left the denied state in %0d cycles", what, bad));
    endtask

    // Enter the denied state on a pending status bit, then clear it and keep the request low
    task automatic enter_denied(string what);
      bit accepted;
      bit denied;
      q_request(accepted, denied, what);
      if (!denied) log.fail($sformatf("%s: request not denied with IRQ_STATUS pending", what));
      env.write(REG_IRQ_STATUS, 32'hF);
      env.wait_cycles(10);
      if (!vif.qdeny || !vif.qacceptn)
        log.fail($sformatf("%s: denied state left while the request stays low", what));
    endtask

    // Leave one status bit pending with its interrupt disabled, and expect a request denied
    task automatic pending_denied(ngb_case frame_case, ngb_job_t job, bit [31:0] pending);
      string what = $sformatf("IRQ_STATUS 0x%0h pending, IRQ_ENABLE 0", pending);
      bit accepted;
      bit denied;
      env.write(REG_IRQ_ENABLE, 0);
      if (pending == IRQ_KLOAD_DONE) begin
        env.reader.set_kernels(job.kernel_base);
        env.write(REG_CTRL, CMD_KLOAD);
      end else begin
        env.arm_job(frame_case, job);
        env.write_job(job);
        if (pending == IRQ_ERROR) env.write(REG_WIDTH, 48);
        env.write(REG_CTRL, CMD_START);
        if (pending == IRQ_ABORTED) begin
          env.wait_cycles(300);
          env.write(REG_CTRL, CMD_ABORT);
        end
      end
      env.wait_idle(env.job_bound(job), what);
      env.write(REG_ERR_CAUSE, 0);
      env.expect_read(REG_IRQ_STATUS, pending, what);
      if (pending == IRQ_DONE) env.check_done(job, what);
      if (pending == IRQ_ABORTED) env.check_partial(job, what);
      q_request(accepted, denied, what);
      if (!denied) log.fail($sformatf("%s: request not denied", what));
      q_release(what);
      env.write(REG_IRQ_STATUS, 32'hF);
      log.note($sformatf("%s: request %s", what, accepted ? string'("accepted") : string'("denied")
               ));
    endtask

    task automatic test_qchannel_denied();
      ngb_case frame_case;
      ngb_job_t job;
      bit error;
      bring_up_stripes(frame_case, job, 1'b0, 1);

      log.note("START in the denied state is accepted, and the state holds through the job");
      env.write(REG_IRQ_ENABLE, 32'hF);
      // Leave ERROR pending for the request to be denied on
      leave_error_pending();
      enter_denied("request before START");
      void'(env.board.predict(frame_case, job));
      env.arm_job(frame_case, job);
      env.write_job(job);
      env.apb.write(REG_CTRL, CMD_START, error);
      if (error) log.fail("START in the denied state got PSLVERR");
      hold_denied(env.job_bound(job), "job started in the denied state");
      env.wait_cycles(10);
      if (!vif.qdeny) log.fail("denied state left after the job with the request still low");
      q_release("job started in the denied state");
      env.expect_irq_status(IRQ_DONE, "job started in the denied state");
      env.check_done(job, "job started in the denied state");
`ifndef NGB_STREAM
      log.note("KLOAD in the denied state is accepted");
      leave_error_pending();
      enter_denied("request before KLOAD");
      env.reader.set_kernels(job.kernel_base);
      env.apb.write(REG_CTRL, CMD_KLOAD, error);
      if (error) log.fail("KLOAD in the denied state got PSLVERR");
      hold_denied(40000, "kernel load started in the denied state");
      q_release("kernel load started in the denied state");
      env.expect_irq_status(IRQ_KLOAD_DONE, "kernel load started in the denied state");
      env.expect_read(REG_KVALID, 1, "KVALID after the kernel load");
`endif

      log.note("each status bit alone denies a request, whatever IRQ_ENABLE holds");
      void'(env.board.predict(frame_case, job));
      pending_denied(frame_case, job, IRQ_DONE);
      pending_denied(frame_case, job, IRQ_ERROR);
      pending_denied(frame_case, job, IRQ_ABORTED);
`ifndef NGB_STREAM
      pending_denied(frame_case, job, IRQ_KLOAD_DONE);
`endif
      env.write(REG_IRQ_ENABLE, 32'hF);
      env.job_on_case(frame_case, job, "job after the denied state");
    endtask

    //-------------------------------------------------------------------------
    // Kernel window in the stopped and denied states
    //-------------------------------------------------------------------------
    function bit [31:0] kernel_word(int unsigned index);
      bit [31:0] word;
      for (int b = 0; b < 4; b++) word[8*b+:8] = env.board.kernels[4*index+b];
      return word;
    endfunction

    task automatic test_window_stopped();
      ngb_case frame_case = env.load_case("mixed_64x64");
      ngb_job_t job = env.default_job(64, 64);
      bit accepted;
      bit denied;
      bit error;
      bit [31:0] data;
      int unsigned index = 333;
      int unsigned qactive_cycles = 0;
      env.bring_up(job);
      env.backpressure(0);

      log.note("QACTIVE rises for a window access from idle");
      if (vif.qactive) log.fail("QACTIVE high while idle");
      fork
        env.apb.write(WINDOW_BASE + 4 * index, kernel_word(index), error);
        for (int c = 0; c < 30; c++) begin
          @(negedge vif.clk);
          #READ_TIME;
          if (vif.qactive) qactive_cycles++;
        end
      join
      log.note($sformatf("QACTIVE high for %0d cycles around a window write", qactive_cycles));
      if (error) log.fail("window write from idle got PSLVERR");
      if (qactive_cycles == 0) log.fail("QACTIVE stayed low through a window access");

      log.note("window accesses in the stopped state are refused");
      q_request(accepted, denied, "idle");
      if (!accepted) log.fail("idle: request not accepted");
      env.apb.write(WINDOW_BASE + 4 * index, 32'hDEAD_BEEF, error);
      if (!error) log.fail("window write in the stopped state not refused");
      env.apb.read(WINDOW_BASE + 4 * (index + 1), data, error);
      if (!error) log.fail("window read in the stopped state not refused");
      if (!vif.qactive) log.fail("QACTIVE low after window accesses in the stopped state");
      q_release("stopped");
      env.expect_read(WINDOW_BASE + 4 * index, kernel_word(index),
                      "window word after a refused write");
      env.expect_read(REG_KVALID, 1, "KVALID after the stopped state");

      log.note("window accesses in the denied state work");
      leave_error_pending();
      q_request(accepted, denied, "ERROR pending");
      if (!denied) log.fail("request with ERROR pending not denied");
      env.apb.write(WINDOW_BASE + 4 * index, 32'h0BAD_F00D, error);
      if (error) log.fail("window write in the denied state refused");
      env.apb.read(WINDOW_BASE + 4 * index, data, error);
      if (error || data != 32'h0BAD_F00D)
        log.fail(
            $sformatf(
            "window read in the denied state: 0x%08h PSLVERR %0d, expected 0x0BADF00D", data, error
            ));
      env.write(WINDOW_BASE + 4 * index, kernel_word(index));
      q_release("denied");
      env.write(REG_IRQ_STATUS, 32'hF);
      env.write(REG_IRQ_ENABLE, 32'hF);
      env.job_on_case(frame_case, job, "job after the window accesses");
    endtask

  endclass

endpackage
