// Ningbo-GFB coverage tests
package ngb_tb_cover_tests_pkg;
  import ngb_pkg::*;
  import ngb_tb_pkg::*;

  class ngb_cover_tests;
    localparam int WRITE_LIMIT = 4;
    localparam int ATTEMPTS = 6;

    virtual ngb_tb_if vif;
    ngb_env env;
    ngb_log log;

    // Write bursts seen on the bus, and the count outstanding at the last error response
    int unsigned aw_handshakes;
    int unsigned b_handshakes;
    int error_outstanding;

    function new(virtual ngb_tb_if vif, ngb_env env);
      this.vif = vif;
      this.env = env;
      this.log = env.log;
    endfunction

    // Dispatch on the test name
    task automatic run(string name);
      case (name)
        "cover_frames": test_frames();
        "cover_write_errors": test_write_errors();
        "cover_read_errors": test_read_errors();
        "cover_ignored_commands": test_ignored_commands();
        "cover_qchannel_end": test_qchannel_end();
        default: log.fail($sformatf("unknown coverage test '%s'", name));
      endcase
    endtask

    // Count write bursts on the bus, as the next rising edge sees them
    task automatic watch_writes();
      forever begin
        @(negedge vif.clk);
        #READ_TIME;
        if (!vif.rst_n) begin
          aw_handshakes = 0;
          b_handshakes  = 0;
          continue;
        end
        if (vif.bvalid && vif.bready) begin
          if (vif.bresp == AXI_RESP_SLVERR || vif.bresp == AXI_RESP_DECERR)
            error_outstanding = aw_handshakes - b_handshakes;
          b_handshakes++;
        end
        if (vif.awvalid && vif.awready) aw_handshakes++;
      end
    endtask

    //-------------------------------------------------------------------------
    // Frames for the data cover points
    //-------------------------------------------------------------------------
    task automatic frame_job(string name);
      ngb_case  frame_case = env.load_case(name);
      ngb_job_t job = env.default_job(frame_case.width, frame_case.height);
      env.job_on_case(frame_case, job, name);
    endtask

    task automatic test_frames();
      ngb_job_t job = env.default_job(64, 64);
      env.bring_up(job);
      env.backpressure(1);
      frame_job("cover_edges_64x64");
      frame_job("cover_fill_in_128x128");
      frame_job("cover_kernels_128x64");
    endtask

    //-------------------------------------------------------------------------
    // Write errors with 1 to 4 bursts outstanding
    //-------------------------------------------------------------------------
    // One job whose write to the image row 'row' fails, returns the bursts outstanding
    task automatic write_error_job(ngb_case frame_case, bit [1:0] resp, int unsigned row,
                                   int unsigned latency, output int outstanding);
      ngb_job_t job = env.default_job(frame_case.width, frame_case.height);
      string what = $sformatf(
          "%s at row %0d, response latency %0d",
          resp == AXI_RESP_SLVERR ? "SLVERR" : "DECERR",
          row,
          latency
      );
      env.writer.latency_min = latency;
      env.writer.latency_max = latency;
      env.writer.error_ranges.delete();
      env.writer.error_ranges.push_back(beat_error(job.image_base + job.width * row, resp));
      error_outstanding = -1;
      env.prepare_job(frame_case, job);
      env.run_job(job, IRQ_ERROR, what);
      env.expect_error(CAUSE_WRITE, env.writer.first_error_address, what);
      env.check_partial(job, what);
      env.write(REG_ERR_CAUSE, 0);
      outstanding = error_outstanding;
      log.note($sformatf("%s: %0d bursts outstanding at the error response", what, outstanding));
    endtask

    task automatic test_write_errors();
      ngb_case frame_case = env.load_case("stripes_030_64x64");
      ngb_job_t job = env.default_job(64, 64);
      bit [1:0] responses[2] = '{AXI_RESP_SLVERR, AXI_RESP_DECERR};
      int unsigned latencies[WRITE_LIMIT] = '{1, 100, 200, 500};
      bit seen[WRITE_LIMIT+1];
      int outstanding;
      env.bring_up(job);
      env.backpressure(0);
      fork
        watch_writes();
      join_none
      foreach (responses[r]) begin
        foreach (seen[i]) seen[i] = 1'b0;
        for (int target = 1; target <= WRITE_LIMIT; target++) begin
          for (int attempt = 0; attempt < ATTEMPTS && !seen[target]; attempt++) begin
            write_error_job(frame_case, responses[r], 20 + 7 * attempt, latencies[target-1],
                            outstanding);
            if (outstanding >= 1 && outstanding <= WRITE_LIMIT) seen[outstanding] = 1'b1;
          end
          if (!seen[target])
            log.note($sformatf(
                     "response %0d: no error with %0d bursts outstanding in %0d attempts",
                     responses[r],
                     target,
                     ATTEMPTS
                     ));
        end
      end
      env.writer.error_ranges.delete();
      env.writer.latency_min = 1;
      env.writer.latency_max = 1;
      env.job_on_case(frame_case, job, "job after the write errors");
    endtask

    //-------------------------------------------------------------------------
    // DECERR on reads of the frame and of the kernels
    //-------------------------------------------------------------------------
    task automatic test_read_errors();
      ngb_case frame_case = env.load_case("small_80x80");
      ngb_job_t job = env.default_job(80, 80);
      bit [31:0] value;
      env.bring_up(job);
      env.backpressure(1);

      log.note("frame read with DECERR");
      env.reader.error_ranges.push_back(beat_error(job.frame_base + 80 * 41 + 24, AXI_RESP_DECERR));
      env.prepare_job(frame_case, job);
      env.run_job(job, IRQ_ERROR, "frame read DECERR");
      env.expect_error(CAUSE_READ, env.reader.first_error_address, "frame read DECERR");
      env.write(REG_ERR_CAUSE, 0);
      env.reader.error_ranges.delete();

      log.note("kernel load with DECERR");
      env.reader.error_ranges.push_back(beat_error(job.kernel_base + 5000, AXI_RESP_DECERR));
      env.reader.set_kernels(job.kernel_base);
      env.write(REG_CTRL, CMD_KLOAD);
      env.wait_irq(40000, "kernel load DECERR");
      env.expect_irq_status(IRQ_KLOAD_DONE | IRQ_ERROR, "kernel load DECERR");
      env.expect_error(CAUSE_KERNEL_READ, env.reader.first_error_address, "kernel load DECERR");
      env.expect_read(REG_KVALID, 0, "KVALID after a failed load");
      env.write(REG_ERR_CAUSE, 0);
      env.reader.error_ranges.delete();

      log.note("reload the kernels and run a job");
      env.load_kernels(job, env.board.kernels);
      env.job_on_case(frame_case, job, "job after the read errors");
    endtask

    //-------------------------------------------------------------------------
    // Commands and requests that must be ignored or denied
    //-------------------------------------------------------------------------
    // Lower QREQn, wait for the answer and release it
    task automatic q_request(output bit accepted, input string what);
      bit denied;
      env.q_request(accepted, denied, what);
      env.q_release(what);
    endtask

    task automatic test_ignored_commands();
      ngb_case frame_case = env.load_case("stripes_030_64x64");
      ngb_job_t job = env.default_job(64, 64);
      bit [31:0] status;
      bit accepted;
      int unsigned start;
      env.bring_up(job);
      env.backpressure(0);

      log.note("ABORT and a Q-channel request during a kernel load");
      env.reader.latency_min = 20;
      env.reader.latency_max = 40;
      env.reader.set_kernels(job.kernel_base);
      env.write(REG_CTRL, CMD_KLOAD);
      env.write(REG_CTRL, CMD_ABORT);
      env.read(REG_STATUS, status);
      if (status[1] != 1'b1) log.fail($sformatf("STATUS 0x%0h, kernel load not busy", status));
      q_request(accepted, "request during a kernel load");
      if (accepted) log.fail("request during a kernel load was accepted");
      env.wait_irq(40000, "kernel load with ABORT");
      env.expect_irq_status(IRQ_KLOAD_DONE, "ABORT during a kernel load is ignored");
      env.expect_read(REG_KVALID, 1, "KVALID after a kernel load with ABORT");
      env.reader.latency_min = 1;
      env.reader.latency_max = 1;

      log.note("ABORT during the abort drain of a write error");
      env.writer.latency_min = 150;
      env.writer.latency_max = 150;
      env.writer.error_ranges.push_back(beat_error(job.image_base + 64 * 20, AXI_RESP_SLVERR));
      env.start_job(frame_case, job);
      start = log.cycle;
      do begin
        env.read(REG_STATUS, status);
      end while (status[7:4] != PHASE_ABORT && status[0] && log.cycle - start < env.job_bound(
          job
      ));
      if (status[7:4] != PHASE_ABORT) log.fail("abort drain not seen in STATUS");
      else env.write(REG_CTRL, CMD_ABORT);
      env.wait_irq(env.job_bound(job), "ABORT in the abort drain");
      env.expect_irq_status(IRQ_ERROR, "ABORT in the abort drain is ignored");
      env.expect_error(CAUSE_WRITE, env.writer.first_error_address, "ABORT in the abort drain");
      env.check_partial(job, "ABORT in the abort drain");
      env.write(REG_ERR_CAUSE, 0);
      env.writer.error_ranges.delete();
      env.writer.latency_min = 1;
      env.writer.latency_max = 1;

      log.note("ABORT when idle");
      env.write(REG_CTRL, CMD_ABORT);
      env.expect_read(REG_IRQ_STATUS, 0, "ABORT with no job is ignored");
      env.job_on_case(frame_case, job, "job after the ignored commands");
    endtask

    //-------------------------------------------------------------------------
    // Q-channel requests around the end of a job
    //-------------------------------------------------------------------------
    // A request decided in the cycle a job ends must be denied, and an
    // accepted request must never see a status bit set after it
    task automatic test_qchannel_end();
      ngb_case frame_case = env.load_case("stripes_030_64x64");
      ngb_job_t job = env.default_job(64, 64);
      int unsigned start;
      int unsigned length;
      int unsigned delay;
      bit accepted;
      bit [31:0] status;
      string answer;
      env.bring_up(job);
      env.backpressure(0);
      void'(env.board.predict(frame_case, job));

      log.note("measure the job from the START write to the interrupt");
      env.arm_job(frame_case, job);
      env.write_job(job);
      env.write(REG_IRQ_ENABLE, IRQ_DONE);
      env.write(REG_CTRL, CMD_START);
      start = log.cycle;
      env.wait_irq(env.job_bound(job), "job to measure");
      length = log.cycle - start;
      env.check_done(job, "job to measure");
      env.expect_irq_status(IRQ_DONE, "job to measure");
      log.note($sformatf("the interrupt rises %0d cycles after the START write", length));

      for (int offset = -8; offset <= 2; offset++) begin
        delay = length + offset;
        env.arm_job(frame_case, job);
        env.write_job(job);
        env.write(REG_CTRL, CMD_START);
        repeat (delay) @(negedge vif.clk);
        q_request(accepted, $sformatf("request %0d cycles after START", delay));
        if (accepted) begin
          env.wait_cycles(4);
          env.read(REG_STATUS, status);
          if (status[0]) log.fail($sformatf("offset %0d: request accepted during a job", offset));
          env.read(REG_IRQ_STATUS, status);
          if (status != 0)
            log.fail($sformatf("offset %0d: request accepted, then IRQ_STATUS 0x%0h", offset, status
                     ));
        end
        answer = "denied";
        if (accepted) answer = "accepted";
        log.note($sformatf("request lowered %0d cycles after START: %s", delay, answer));
        env.wait_idle(env.job_bound(job), "job with a request near its end");
        env.check_done(job, $sformatf("job with a request at offset %0d", offset));
        env.expect_irq_status(IRQ_DONE, "job with a request near its end");
      end
      env.job_on_case(frame_case, job, "job after the requests");
    endtask
  endclass

endpackage
