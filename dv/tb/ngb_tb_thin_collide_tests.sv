// Ningbo-GFB thin-mode collision tests
package ngb_tb_thin_collide_tests_pkg;
  import ngb_pkg::*;
  import ngb_tb_pkg::*;
  import ngb_tb_collide_tests_pkg::*;
  import ngb_tb_random_thin_pkg::*;

  class ngb_thin_collide_tests extends ngb_collide_tests;
    // Kinds of pass 4 pass that a stop aims at
    typedef enum int {
      AIM_FIRST,
      AIM_MIDDLE,
      AIM_READ_OUT,
      AIM_BINARY_READ,
      AIM_SKELETON_READ
    } aim_e;

    // Figures of a job measured with the write channel always ready
    typedef struct {
      int unsigned job;
      int unsigned pass3;
      int unsigned pass4;
      int unsigned drain;
      int unsigned passes;
      // Edges from the START edge to the edge that ends pass 4
      int unsigned end_offset;
      bit [31:0]   status;
    } measure_t;

    // Bit-image row of the failing beats, early enough that pass 4 is still running when the
    // response is taken
    localparam int unsigned ERROR_ROW = 3;

    function new(virtual ngb_tb_if vif);
      super.new(vif);
    endfunction

    // Tests of this class
    static function bit owns(string name);
      string names[$] = '{
          "thin_write_slverr",
          "thin_write_decerr",
          "thin_abort_pass3",
          "thin_abort_pass4",
          "thin_reset_pass4",
          "thin_qchannel",
          "thin_modes",
          "thin_status_stops"
      };
      foreach (names[i]) if (name == names[i] || name == {"stream_", names[i]}) return 1'b1;
      return name == "random_thin" || name == "random_thin_stream";
    endfunction

    // Dispatch on +TEST
    task automatic run();
      string name = test_name;
      fork
        env.run_clock();
        watch();
      join_none
      log.note($sformatf("test %s, seed %0d", test_name, seed));
      if (!env.board.load_kernels({env.case_directory, "/kernels.hex"})) env.finish();
      if (!env.board.load_odd_kernels({env.case_directory, "/kernels_odd.hex"})) env.finish();
      env.cycle_limit = 6_000_000;
      if (name.len() > 7 && name.substr(0, 6) == "stream_") name = name.substr(7, name.len() - 1);
      case (name)
        "thin_write_slverr": test_write_error(AXI_RESP_SLVERR);
        "thin_write_decerr": test_write_error(AXI_RESP_DECERR);
        "thin_abort_pass3": test_abort_pass3();
        "thin_abort_pass4": test_abort_pass4();
        "thin_reset_pass4": test_reset_pass4();
        "thin_qchannel": test_qchannel();
        "thin_modes": test_modes();
        "thin_status_stops": test_status_stops();
        "random_thin": begin
          ngb_random_thin_tests random_tests = new(vif, env);
          random_tests.test_random_thin(12);
        end
        "random_thin_stream": begin
          ngb_random_thin_tests random_tests = new(vif, env);
          random_tests.test_random_thin(8);
        end
        default: log.fail($sformatf("unknown thin collision test '%s'", test_name));
      endcase
      env.wait_cycles(10);
      env.finish();
    endtask

    //-------------------------------------------------------------------------
    // Helpers
    //-------------------------------------------------------------------------
    function ngb_job_t thin_job(ngb_case frame_case, int unsigned max_iterations);
      ngb_job_t job = env.default_job(frame_case.width, frame_case.height);
      job.thin = 1'b1;
      job.thin_max_iterations = max_iterations;
      return job;
    endfunction

    function string aim_name(aim_e aim);
      case (aim)
        AIM_FIRST: return "the first pass";
        AIM_MIDDLE: return "a middle pass";
        AIM_READ_OUT: return "the read-out pass";
        AIM_BINARY_READ: return "read pass A";
        default: return "read pass B";
      endcase
    endfunction

    // THIN_STATUS of the last thin prediction
    function bit [31:0] predicted_status();
      bit [31:0] value = env.board.thin_status.iterations;
      if (env.board.thin_status.converged) value |= THIN_STATUS_CONVERGED;
      return value;
    endfunction

    function int unsigned count_written(const ref byte unsigned count[]);
      int unsigned written = 0;
      foreach (count[i]) if (count[i] != 0) written++;
      return written;
    endfunction

    function int unsigned bin_written();
      return count_written(env.writer.bin_count);
    endfunction

    function int unsigned skel_written();
      return count_written(env.writer.skel_count);
    endfunction

    // Bring the block up with both kernel sets and the write channel always ready
    task automatic bring_up_ready(ngb_job_t job);
      env.bring_up_quad(job);
      env.backpressure(0);
      env.write(REG_IRQ_ENABLE, 32'hF);
    endtask

    // Start a prepared job and return its START edge
    task automatic start_edge_of(output int unsigned start_edge);
      bit [31:0] rdata;
      bit error;
      env.write(REG_IRQ_ENABLE, 32'hF);
      clear_events();
      env.apb.access_at(1'b1, REG_CTRL, CMD_START, 4'hF, 0, 1'b0, rdata, error, start_edge);
      if (error) log.fail("START refused");
    endtask

    // Wait for STATUS to show pass 4, then read the pass 4 counter. Return the edge of that
    // read and the count, or reached 0 when the job never showed pass 4.
    task automatic enter_pass4(ngb_job_t job, string what, output bit reached,
                               output int unsigned read_edge, output int unsigned count);
      bit [31:0] rdata;
      bit error;
      env.wait_phase(PHASE_PASS4, env.job_bound(job), reached);
      if (!reached) begin
        log.fail($sformatf("%s: STATUS never showed pass 4", what));
        return;
      end
      env.apb.access_at(1'b0, REG_PASS4_CYCLES, 0, 4'h0, 0, 1'b0, rdata, error, read_edge);
      count = rdata;
    endtask

    // Write ABORT on an edge, and fail any burst issued 4 edges or more after it
    task automatic abort_at(int unsigned target, string what, output int unsigned abort_edge);
      bit [31:0] rdata;
      bit error;
      env.apb.access_at(1'b1, REG_CTRL, CMD_ABORT, 4'hF, target, 1'b0, rdata, error, abort_edge);
      if (error) log.fail($sformatf("%s: ABORT refused", what));
      env.writer.stop_cycle = abort_edge + 4;
      env.reader.stop_cycle = abort_edge + 4;
    endtask

    // Expect THIN_STATUS to read a value
    task automatic expect_status(bit [31:0] expected, string what);
      env.expect_read(REG_THIN_STATUS, expected, {what, ": THIN_STATUS"});
    endtask

    // Run a clean thin job, bit exact, with its THIN_STATUS, and return that status
    task automatic clean_thin(ngb_case frame_case, ngb_job_t job, string what,
                              output bit [31:0] status);
      env.job_on_case(frame_case, job, what);
      status = predicted_status();
      expect_status(status, what);
      log.note($sformatf(
               "%s: THIN_STATUS 0x%03h, %0d passes", what, status, env.board.thin_status.passes));
    endtask

    // Run a job with the write channel always ready and read its counters and end edges
    task automatic measure(ngb_case frame_case, ngb_job_t job, string what,
                           output measure_t figures);
      int unsigned start_edge;
      bit [31:0] value;
      env.prepare_job(frame_case, job);
      start_edge_of(start_edge);
      env.wait_irq(env.job_bound(job), what);
      env.expect_irq_status(IRQ_DONE, what);
      env.check_done(job, what);
      env.read(REG_CYCLES, value);
      figures.job = value;
      env.read(REG_CYCLES + 4 * PASS3_COUNTER, value);
      figures.pass3 = value;
      env.read(REG_CYCLES + 4 * DRAIN_COUNTER, value);
      figures.drain = value;
      env.read(REG_PASS4_CYCLES, value);
      figures.pass4 = value;
      figures.passes = env.board.thin_status.passes;
      figures.status = predicted_status();
      figures.end_offset = figures.job - figures.drain;
      expect_status(figures.status, what);
      // BUSY reads low on the edge that sets DONE, so the job counter is one short of the edges
      if (status_edge() - start_edge != figures.job + 1)
        log.fail($sformatf(
                 "%s: DONE %0d edges after START, the job counter reads %0d",
                 what,
                 status_edge() - start_edge,
                 figures.job
                 ));
      log.note($sformatf(
               "%s: job %0d cycles, pass 3 %0d, pass 4 %0d in %0d passes, drain %0d, pass 4 ends %0d edges after START, THIN_STATUS 0x%03h",
               what,
               figures.job,
               figures.pass3,
               figures.pass4,
               figures.passes,
               figures.drain,
               figures.end_offset,
               figures.status
               ));
    endtask

    // Cycles into pass 4 at the middle of the aimed pass, taking the passes as equal
    function int unsigned aim_offset(measure_t figures, aim_e aim);
      int unsigned index;
      case (aim)
        AIM_FIRST, AIM_BINARY_READ: index = 0;
        AIM_MIDDLE: index = figures.passes / 2;
        default: index = figures.passes - 1;
      endcase
      return figures.pass4 * (2 * index + 1) / (2 * figures.passes);
    endfunction

    // Check which bit-image bytes a stop in the aimed pass leaves written
    function void check_bits_at_stop(aim_e aim, string what);
      int unsigned total = env.writer.bit_bytes;
      int unsigned binary = bin_written();
      int unsigned skeleton = skel_written();
      bit binary_ok;
      bit skeleton_ok;
      log.note($sformatf(
               "%s: %0d of %0d binary-image bytes and %0d skeleton bytes written",
               what,
               binary,
               total,
               skeleton
               ));
      case (aim)
        AIM_FIRST, AIM_BINARY_READ: begin
          binary_ok   = binary > 0 && binary < total;
          skeleton_ok = skeleton == 0;
        end
        AIM_MIDDLE: begin
          binary_ok   = binary == total;
          skeleton_ok = skeleton == 0;
        end
        default: begin
          binary_ok   = binary == total;
          skeleton_ok = skeleton > 0 && skeleton < total;
        end
      endcase
      if (!binary_ok || !skeleton_ok)
        log.fail($sformatf(
                 "%s: %0d binary-image and %0d skeleton bytes of %0d written, not a stop in %s",
                 what,
                 binary,
                 skeleton,
                 total,
                 aim_name(
                     aim
                 )
                 ));
    endfunction

    // Check the thin enable counter against pass 3 and pass 4, plus the abort drain cycle
    task automatic check_thin_enables(int unsigned extra, string what);
      bit [31:0] pass3;
      bit [31:0] pass4;
      env.read(REG_CYCLES + 4 * PASS3_COUNTER, pass3);
      env.read(REG_PASS4_CYCLES, pass4);
      env.expect_read(
          REG_THIN_ENABLES, pass3 + pass4 + extra, $sformatf(
          "%s: thin enable count, pass 3 %0d, pass 4 %0d, plus %0d", what, pass3, pass4, extra));
    endtask

    // Check a job that ended with ERROR on a write: log, bursts, THIN_STATUS
    task automatic check_write_stop(ngb_job_t job, bit [31:0] thin_status, string what);
      if (env.writer.error_responses == 0) log.fail($sformatf("%s: no error response given", what));
      env.expect_error(CAUSE_WRITE, env.writer.first_error_address, what);
      env.check_partial(job, what);
      expect_status(thin_status, what);
      env.expect_read(REG_STATUS, 0, {what, ": STATUS"}, STATUS_BUSY | 32'hF0);
      env.write(REG_ERR_CAUSE, 0);
      env.writer.error_ranges.delete();
    endtask

    //-------------------------------------------------------------------------
    // thin_write_slverr, thin_write_decerr: a failing bit-image burst
    //-------------------------------------------------------------------------
    // Fail one beat of a region, with a job that must end with ERROR and THIN_STATUS 0
    task automatic bit_error_job(ngb_case frame_case, ngb_job_t job, bit [1:0] resp, bit skeleton,
                                 string what);
      bit [31:0] base = skeleton ? job.skel_base : job.bin_base;
      bit [31:0] pass4;
      bit [31:0] address = base + ERROR_ROW * bit_row_bytes(job.width) + 8;
      log.note($sformatf("%s: failing beat at 0x%08h", what, address));
      env.writer.error_ranges.push_back(beat_error(address, resp));
      env.prepare_job(frame_case, job);
      env.run_job(job, IRQ_ERROR, what);
      if (skeleton ? !env.writer.in_skel(
              env.writer.first_error_address
          ) : !env.writer.in_bin(
              env.writer.first_error_address
          ))
        log.fail($sformatf(
                 "%s: the first failing burst 0x%08h is not in the %s",
                 what,
                 env.writer.first_error_address,
                 skeleton ? "skeleton" : "binary image"
                 ));
      check_write_stop(job, 0, what);
      if (skeleton && bin_written() != env.writer.bit_bytes)
        log.fail($sformatf(
                 "%s: %0d binary-image bytes written before the skeleton, expected %0d",
                 what,
                 bin_written(),
                 env.writer.bit_bytes
                 ));
      if (!skeleton && skel_written() != 0)
        log.fail($sformatf("%s: %0d skeleton bytes written after the error", what, skel_written()));
      env.read(REG_PASS4_CYCLES, pass4);
      if (pass4 == 0) log.fail($sformatf("%s: the pass 4 counter reads 0", what));
      log.note($sformatf(
               "%s: burst 0x%08h failed, %0d bit-image bytes written, pass 4 stopped after %0d cycles",
               what,
               env.writer.first_error_address,
               bin_written() + skel_written(),
               pass4
               ));
    endtask

    task automatic test_write_error(bit [1:0] resp);
      ngb_case frame_case = env.load_case("mixed_144x64");
      ngb_job_t job = thin_job(frame_case, 15);
      string name = resp == AXI_RESP_SLVERR ? "SLVERR" : "DECERR";
      bit [31:0] status;
      bit [31:0] pass4;
      env.bring_up(job);
      env.backpressure(1);
      env.writer.latency_min = 10;
      env.writer.latency_max = 40;
      bit_error_job(frame_case, job, resp, 1'b0, {name, " on a binary-image burst"});
      bit_error_job(frame_case, job, resp, 1'b1, {name, " on a skeleton burst"});

      log.note("the same on the enhanced image in pass 3, so pass 4 never starts");
      env.writer.error_ranges.push_back(beat_error(job.image_base + job.width * 9 + 16, resp));
      env.prepare_job(frame_case, job);
      env.run_job(job, IRQ_ERROR, {name, " on an image burst"});
      check_write_stop(job, 0, {name, " on an image burst"});
      env.read(REG_PASS4_CYCLES, pass4);
      if (pass4 != 0 || bin_written() + skel_written() != 0)
        log.fail($sformatf(
                 "%s on an image burst: pass 4 counter %0d, %0d bit-image bytes written",
                 name,
                 pass4,
                 bin_written() + skel_written()
                 ));

      log.note("clean thin jobs after the errors, of the same width and narrower");
      clean_thin(frame_case, job, "thin job after the errors", status);
      wide_image_error(resp, {name, " on an image burst of a 256 x 64 thin job"});
      narrow_job("after the image error");
    endtask

    // Fail an image beat in the middle of pass 3 of a 256 x 64 thin job
    task automatic wide_image_error(bit [1:0] resp, string what);
      ngb_case  frame_case = env.load_case("rowsfb_256x64");
      ngb_job_t job = thin_job(frame_case, 0);
      env.writer.error_ranges.push_back(beat_error(job.image_base + job.width * 33 + 136, resp));
      env.prepare_job(frame_case, job);
      env.run_job(job, IRQ_ERROR, what);
      check_write_stop(job, 0, what);
    endtask

    // A clean thin job on a 64 x 64 frame, narrower than the one before
    task automatic narrow_job(string what);
      ngb_case frame_case = env.load_case("mixed_64x64");
      ngb_job_t job = thin_job(frame_case, 15);
      bit [31:0] status;
      clean_thin(frame_case, job, {"64 x 64 thin job ", what}, status);
    endtask

    //-------------------------------------------------------------------------
    // thin_abort_pass3: ABORT in pass 3 of a thin job
    //-------------------------------------------------------------------------
    // Abort a thin job in pass 3 once a write is in flight
    task automatic abort_in_pass3(ngb_case frame_case, ngb_job_t job, string what);
      bit reached;
      int unsigned start;
      int unsigned abort_edge;
      bit [31:0] pass4;
      env.prepare_job(frame_case, job);
      env.write(REG_IRQ_ENABLE, 32'hF);
      env.write(REG_CTRL, CMD_START);
      env.wait_phase(PHASE_PASS3, env.job_bound(job), reached);
      if (!reached) log.fail($sformatf("%s: STATUS never showed pass 3", what));
      start = log.cycle;
      while (env.writer.outstanding == 0 && log.cycle - start < 20000) env.wait_cycles(1);
      abort_at(0, what, abort_edge);
      env.wait_irq(env.job_bound(job), what);
      env.expect_irq_status(IRQ_ABORTED, what);
      env.check_partial(job, what);
      expect_status(0, what);
      env.read(REG_PASS4_CYCLES, pass4);
      if (pass4 != 0)
        log.fail($sformatf("%s: pass 4 counter %0d after an abort in pass 3", what, pass4));
      if (bin_written() + skel_written() != 0)
        log.fail($sformatf(
                 "%s: %0d bit-image bytes written after an abort in pass 3",
                 what,
                 bin_written() + skel_written()
                 ));
      check_thin_enables(1, what);
      log.note($sformatf(
               "%s: %0d image bytes written before the abort", what, env.writer.written_bytes()));
    endtask

    task automatic test_abort_pass3();
      ngb_case frame_case = env.load_case("mixed_80x80");
      ngb_job_t job = thin_job(frame_case, 15);
      bit [31:0] status;
      bring_up_ready(job);
      env.backpressure(1);
      clean_thin(frame_case, job, "thin job before the aborts", status);
      abort_in_pass3(frame_case, job, "ABORT in pass 3 of a plain thin job");
      job.blend = 1'b1;
      job.quad  = 1'b1;
      abort_in_pass3(frame_case, job, "ABORT in pass 3 of a blend quad thin job");
      clean_thin(frame_case, job, "blend quad thin job after the aborts", status);
      abort_in_pass3(frame_case, job, "ABORT in pass 3 before a narrower job");
      narrow_job("after the abort in pass 3");
    endtask

    //-------------------------------------------------------------------------
    // thin_abort_pass4: ABORT in each kind of pass and around the end of pass 4
    //-------------------------------------------------------------------------
    // Abort in the middle of the aimed pass, timed from STATUS.PHASE and the pass 4 counter
    task automatic abort_in_pass(ngb_case frame_case, ngb_job_t job, measure_t figures, aim_e aim);
      string what = $sformatf("ABORT in %s (MAX_ITER %0d)", aim_name(aim), job.thin_max_iterations);
      int unsigned offset = aim_offset(figures, aim);
      int unsigned start_edge;
      int unsigned read_edge;
      int unsigned count;
      int unsigned abort_edge;
      bit reached;
      bit [31:0] pass4;
      env.prepare_job(frame_case, job);
      start_edge_of(start_edge);
      enter_pass4(job, what, reached, read_edge, count);
      if (!reached) return;
      if (count >= offset) begin
        log.fail($sformatf("%s: pass 4 had run %0d cycles, past the aim %0d", what, count, offset));
        offset = count + 2;
      end
      abort_at(read_edge + offset - count, what, abort_edge);
      env.wait_irq(env.job_bound(job), what);
      env.expect_irq_status(IRQ_ABORTED, what);
      env.check_partial(job, what);
      expect_status(0, what);
      env.read(REG_PASS4_CYCLES, pass4);
      log.note($sformatf(
               "%s: aimed at pass 4 cycle %0d of %0d, stopped after %0d",
               what,
               offset,
               figures.pass4,
               pass4
               ));
      if (pass4 + 1 < offset || pass4 > offset + 1)
        log.fail($sformatf(
                 "%s: the pass 4 counter reads %0d, the ABORT was aimed at cycle %0d",
                 what,
                 pass4,
                 offset
                 ));
      check_bits_at_stop(aim, what);
      check_thin_enables(1, what);
      env.expect_read(REG_STATUS, 0, {what, ": STATUS"}, STATUS_BUSY | 32'hF0);
    endtask

    // Abort on an edge counted from the end of pass 4: delta 0 is E, the edge that writes
    // THIN_STATUS, and delta 1 the edge that ends pass 4
    task automatic abort_at_end(ngb_case frame_case, ngb_job_t job, measure_t figures, int delta);
      string what = $sformatf("ABORT on edge E%s%0d", delta < 0 ? "" : "+", delta);
      int unsigned start_edge;
      int unsigned abort_edge;
      bit [31:0] pass4;
      bit [31:0] expected_pass4;
      bit status_written = delta >= 0;
      env.prepare_job(frame_case, job);
      start_edge_of(start_edge);
      abort_at(start_edge + figures.end_offset - 1 + delta, what, abort_edge);
      env.wait_irq(env.job_bound(job), what);
      env.expect_irq_status(IRQ_ABORTED, what);
      env.check_partial(job, what);
      expect_status(status_written ? figures.status : 0, what);
      // The pass 4 counter stops at the edge that accepts the ABORT
      expected_pass4 = delta >= 1 ? figures.pass4 : figures.pass4 + delta - 1;
      env.read(REG_PASS4_CYCLES, pass4);
      if (pass4 != expected_pass4)
        log.fail($sformatf(
                 "%s: the pass 4 counter reads %0d, expected %0d", what, pass4, expected_pass4));
      check_thin_enables(1, what);
      log.note($sformatf(
               "%s: ABORTED, pass 4 counter %0d, %0d skeleton bytes of %0d written",
               what,
               pass4,
               skel_written(),
               env.writer.bit_bytes
               ));
    endtask

    task automatic test_abort_pass4();
      ngb_case frame_case = env.load_case("mixed_80x80");
      ngb_job_t job = thin_job(frame_case, 15);
      measure_t figures;
      aim_e aims[3] = '{AIM_FIRST, AIM_MIDDLE, AIM_READ_OUT};
      bit [31:0] status;
      bring_up_ready(job);

      log.note("ABORT in the first, a middle and the read-out pass, MAX_ITER 15");
      measure(frame_case, job, "thin job to measure, MAX_ITER 15", figures);
      if (figures.passes < 5)
        log.fail($sformatf(
                 "%s gives %0d passes, too few for a middle pass", frame_case.name, figures.passes
                 ));
      foreach (aims[i]) abort_in_pass(frame_case, job, figures, aims[i]);

      log.note("ABORT on the edges around the end of pass 4");
      for (int delta = -2; delta <= 2; delta++) abort_at_end(frame_case, job, figures, delta);

      log.note("ABORT in each read pass, MAX_ITER 0");
      job.thin_max_iterations = 0;
      measure(frame_case, job, "thin job to measure, MAX_ITER 0", figures);
      if (figures.passes != 2)
        log.fail($sformatf("MAX_ITER 0 gives %0d passes in the model, expected 2", figures.passes));
      abort_in_pass(frame_case, job, figures, AIM_BINARY_READ);
      abort_in_pass(frame_case, job, figures, AIM_SKELETON_READ);
      abort_at_end(frame_case, job, figures, -1);
      abort_at_end(frame_case, job, figures, 0);

      job.thin_max_iterations = 15;
      clean_thin(frame_case, job, "thin job after the aborts", status);
    endtask

    //-------------------------------------------------------------------------
    // thin_reset_pass4: reset in pass 4 and an access in the first cycle after it
    //-------------------------------------------------------------------------
    task automatic reset_after_job(string what);
      bit [31:0] rdata;
      bit error;
      int unsigned transfer_edge;
      int unsigned waits;
      int unsigned aw_before;
      env.reset(4);
      // Read ID with its setup phase in the first cycle after reset
      env.apb.access_now(1'b0, REG_ID, 0, 4'h0, 1'b0, rdata, error, transfer_edge, waits);
      if (error || waits != 0 || rdata != ID_VALUE)
        log.fail($sformatf(
                 "%s: ID read in the first cycle after reset gave 0x%08h, PSLVERR %0d, %0d wait states",
                 what,
                 rdata,
                 error,
                 waits
                 ));
      aw_before = env.aw_valid_cycles + env.w_valid_cycles;
      env.expect_read(REG_STATUS, 0, {what, ": STATUS after reset"});
      env.expect_read(REG_IRQ_STATUS, 0, {what, ": IRQ_STATUS after reset"});
      env.expect_read(REG_MODE, 0, {what, ": MODE after reset"});
      env.expect_read(REG_THIN_CTRL, 0, {what, ": THIN_CTRL after reset"});
      env.expect_read(REG_BIN_BASE, 0, {what, ": BIN_BASE after reset"});
      env.expect_read(REG_SKEL_BASE, 0, {what, ": SKEL_BASE after reset"});
      env.expect_read(REG_THIN_STATUS, 0, {what, ": THIN_STATUS after reset"});
      env.expect_read(REG_PASS4_CYCLES, 0, {what, ": pass 4 counter after reset"});
      env.expect_read(REG_THIN_ENABLES, 0, {what, ": thin enable count after reset"});
      env.wait_cycles(100);
      if (env.aw_valid_cycles + env.w_valid_cycles != aw_before)
        log.fail($sformatf("%s: write traffic after the reset", what));
    endtask

    // Reset in the aimed pass with writes in flight, then reload and run a clean job
    task automatic reset_in_pass(ngb_case frame_case, ngb_job_t job, measure_t figures, aim_e aim);
      string what = $sformatf("reset in %s", aim_name(aim));
      int unsigned offset = aim_offset(figures, aim);
      int unsigned start_edge;
      int unsigned read_edge;
      int unsigned count;
      bit reached;
      bit [31:0] status;
      env.prepare_job(frame_case, job);
      start_edge_of(start_edge);
      enter_pass4(job, what, reached, read_edge, count);
      if (reached && offset > count) env.wait_cycles(offset - count);
      log.note($sformatf(
               "%s: reset about pass 4 cycle %0d with %0d write bursts outstanding",
               what,
               offset,
               env.writer.outstanding
               ));
      reset_after_job(what);
      env.load_kernels(job, env.board.kernels);
      env.load_odd_kernels(job, env.board.odd_kernels);
      env.write(REG_IRQ_ENABLE, 32'hF);
      clean_thin(frame_case, job, {"thin job after the ", what}, status);
    endtask

    task automatic test_reset_pass4();
      ngb_case frame_case = env.load_case("mixed_80x80");
      ngb_job_t job = thin_job(frame_case, 15);
      ngb_job_t plain;
      measure_t figures;
      aim_e aims[3] = '{AIM_FIRST, AIM_MIDDLE, AIM_READ_OUT};
      bit reached;
      bring_up_ready(job);
      measure(frame_case, job, "thin job to measure", figures);
      foreach (aims[i]) reset_in_pass(frame_case, job, figures, aims[i]);

      log.note("reset in a plain job after a thin job clears THIN_STATUS");
      plain = job;
      plain.thin = 1'b0;
      env.prepare_job(frame_case, plain);
      env.write(REG_CTRL, CMD_START);
      env.wait_phase(PHASE_PASS3, env.job_bound(plain), reached);
      env.expect_read(REG_THIN_STATUS, figures.status, "THIN_STATUS in the plain job");
      reset_after_job("reset in pass 3 of a plain job");
    endtask

    //-------------------------------------------------------------------------
    // thin_qchannel: Q-channel requests in pass 4 and as it ends
    //-------------------------------------------------------------------------
    // Lower QREQn once the job has run a number of pass 4 cycles, or at an edge counted from
    // START when at_edge is set, expect the request denied and the job unchanged
    task automatic request_in_pass4(ngb_case frame_case, ngb_job_t job, measure_t figures,
                                    int unsigned offset, bit at_edge, string what);
      int unsigned start_edge;
      int unsigned read_edge;
      int unsigned count;
      int unsigned answer_edge;
      bit reached;
      bit accepted;
      bit denied;
      env.prepare_job(frame_case, job);
      start_edge_of(start_edge);
      if (at_edge) begin
        while (log.cycle + 1 < start_edge + offset) env.wait_cycles(1);
      end else begin
        enter_pass4(job, what, reached, read_edge, count);
        if (reached && offset > count) env.wait_cycles(offset - count);
      end
      vif.qreqn = 1'b0;
      env.q_answer(40, accepted, denied, answer_edge);
      log.note($sformatf(
               "%s: request answered on edge %0d after START (pass 4 ends on %0d), %s",
               what,
               answer_edge - start_edge,
               figures.end_offset,
               accepted ? "accepted" : denied ? "denied" : "unanswered"
               ));
      if (!denied || accepted) log.fail($sformatf("%s: request not denied", what));
      q_release(what);
      env.wait_irq(env.job_bound(job), what);
      env.expect_irq_status(IRQ_DONE, what);
      env.check_done(job, what);
      expect_status(figures.status, what);
      if (status_edge() - start_edge != figures.job + 1)
        log.fail($sformatf(
                 "%s: DONE %0d edges after START, %0d when measured",
                 what,
                 status_edge() - start_edge,
                 figures.job + 1
                 ));
    endtask

    task automatic test_qchannel();
      ngb_case frame_case = env.load_case("mixed_80x80");
      ngb_job_t job = thin_job(frame_case, 15);
      measure_t figures;
      aim_e aims[3] = '{AIM_FIRST, AIM_MIDDLE, AIM_READ_OUT};
      bit accepted;
      bit denied;
      bring_up_ready(job);
      measure(frame_case, job, "thin job to measure", figures);
      foreach (aims[i])
        request_in_pass4(frame_case, job, figures, aim_offset(figures, aims[i]), 1'b0, $sformatf(
                         "request in %s", aim_name(aims[i])));
      // Decide requests from 4 edges before to 2 after the edge that ends pass 4, allowing
      // the synchronizer its 2 or 3 cycles
      for (int delta = -6; delta <= 0; delta += 2)
        request_in_pass4(frame_case, job, figures, figures.end_offset + delta, 1'b1, $sformatf(
                         "request lowered %0d edges from the end of pass 4", delta));
      log.note("a request after the job is accepted");
      q_request(accepted, denied, "idle after the thin jobs");
      if (!accepted) log.fail("request after the thin jobs not accepted");
      q_release("idle after the thin jobs");
    endtask

    //-------------------------------------------------------------------------
    // thin_modes: THIN set and clear back to back, in every mode
    //-------------------------------------------------------------------------
    task automatic test_modes();
      ngb_case  frame_case = env.load_case("mixed_64x64");
      ngb_job_t job = thin_job(frame_case, 15);
      // Mode, MAX_ITER, threshold and polarity of each job, THIN clear where thin is 0
      typedef struct {
        bit thin;
        bit blend;
        bit quad;
        int unsigned max_iterations;
        int unsigned threshold;
        bit polarity;
      } step_t;
      step_t steps[$] = '{
          '{1'b1, 1'b0, 1'b0, 15, 128, 1'b0},
          '{1'b0, 1'b0, 1'b0, 15, 128, 1'b0},
          '{1'b1, 1'b1, 1'b0, 1, 140, 1'b1},
          '{1'b0, 1'b0, 1'b1, 15, 128, 1'b0},
          '{1'b1, 1'b0, 1'b1, 0, 110, 1'b0},
          '{1'b0, 1'b1, 1'b0, 15, 128, 1'b0},
          '{1'b1, 1'b1, 1'b1, 2, 128, 1'b0},
          '{1'b0, 1'b0, 1'b0, 15, 128, 1'b0},
          '{1'b1, 1'b0, 1'b0, 15, 128, 1'b0}
      };
      bit [31:0] kept = 0;
      bring_up_ready(job);
      env.backpressure(1);
      foreach (steps[i]) begin
        string what = $sformatf(
            "job %0d, THIN %0d BLEND %0d QUAD %0d",
            i + 1,
            steps[i].thin,
            steps[i].blend,
            steps[i].quad
        );
        bit [31:0] value;
        job.thin = steps[i].thin;
        job.blend = steps[i].blend;
        job.quad = steps[i].quad;
        job.thin_max_iterations = steps[i].max_iterations;
        job.thin_threshold = steps[i].threshold;
        job.thin_polarity = steps[i].polarity;
        if (job.thin) begin
          clean_thin(frame_case, job, what, kept);
        end else begin
          env.job_on_case(frame_case, job, what);
          expect_status(kept, {what, ", THIN clear"});
          env.expect_read(REG_PASS4_CYCLES, 0, {what, ": pass 4 counter"});
          env.expect_read(REG_THIN_ENABLES, 0, {what, ": thin enable count"});
        end
        env.read(REG_MODE, value);
        if (value != env.mode_value(job))
          log.fail($sformatf("%s: MODE 0x%0h, expected 0x%0h", what, value, env.mode_value(job)));
      end
    endtask

    //-------------------------------------------------------------------------
    // thin_status_stops: THIN_STATUS after jobs that stop early (review case)
    //-------------------------------------------------------------------------
    task automatic test_status_stops();
      ngb_case frame_case = env.load_case("mixed_80x80");
      ngb_job_t job = thin_job(frame_case, 15);
      ngb_job_t plain;
      bit [31:0] done_status;
      bit [31:0] status;
      bit reached;
      int unsigned abort_edge;
      bring_up_ready(job);
      clean_thin(frame_case, job, "thin job 1", done_status);
      if (done_status == 0)
        log.fail($sformatf("%s gives THIN_STATUS 0, the test needs a nonzero one", frame_case.name
                 ));

      log.note("a thin job aborted in pass 3 after a thin job that completed");
      abort_in_pass3(frame_case, job, "thin job aborted in pass 3");
      clean_thin(frame_case, job, "thin job 2", status);

      log.note("a thin job with SLVERR in pass 4 after a thin job that completed");
      bit_error_job(frame_case, job, AXI_RESP_SLVERR, 1'b0, "SLVERR on the binary image");
      clean_thin(frame_case, job, "thin job 3", status);
      bit_error_job(frame_case, job, AXI_RESP_SLVERR, 1'b1, "SLVERR on the skeleton");
      clean_thin(frame_case, job, "thin job 4", status);

      log.note("SLVERR on the last skeleton burst, taken after THIN_STATUS is written");
      env.writer.error_ranges.push_back(beat_error(
                                        job.skel_base + env.writer.bit_bytes - 8, AXI_RESP_SLVERR));
      env.prepare_job(frame_case, job);
      env.run_job(job, IRQ_ERROR, "SLVERR on the last skeleton burst");
      check_write_stop(job, done_status, "SLVERR on the last skeleton burst");
      if (bin_written() + skel_written() != 2 * env.writer.bit_bytes)
        log.fail("SLVERR on the last skeleton burst: a bit-image byte is unwritten");

      log.note("a thin START that fails its ALIGN check clears THIN_STATUS");
      clean_thin(frame_case, job, "thin job 5", status);
      job.skel_base += 4;
      env.write_job(job);
      env.start_with_config_error("thin START with SKEL_BASE unaligned");
      env.expect_error(CAUSE_ALIGN, 0, "thin START with SKEL_BASE unaligned");
      expect_status(0, "thin START with SKEL_BASE unaligned");
      env.write(REG_ERR_CAUSE, 0);
      job.skel_base -= 4;

      log.note("plain jobs that stop early keep THIN_STATUS");
      clean_thin(frame_case, job, "thin job 6", status);
      plain = job;
      plain.thin = 1'b0;
      env.prepare_job(frame_case, plain);
      env.write(REG_CTRL, CMD_START);
      env.wait_phase(PHASE_PASS3, env.job_bound(plain), reached);
      abort_at(0, "plain job aborted in pass 3", abort_edge);
      env.wait_irq(env.job_bound(plain), "plain job aborted in pass 3");
      env.expect_irq_status(IRQ_ABORTED, "plain job aborted in pass 3");
      env.check_partial(plain, "plain job aborted in pass 3");
      expect_status(done_status, "plain job aborted in pass 3");
      env.writer.error_ranges.push_back(beat_error(plain.image_base + 80 * 40, AXI_RESP_SLVERR));
      env.prepare_job(frame_case, plain);
      env.run_job(plain, IRQ_ERROR, "plain job with SLVERR");
      check_write_stop(plain, done_status, "plain job with SLVERR");
      clean_thin(frame_case, job, "thin job 7", status);
    endtask

  endclass

endpackage
