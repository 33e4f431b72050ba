// Ningbo-GFB random thin-mode tests
package ngb_tb_random_thin_pkg;
  import ngb_pkg::*;
  import ngb_tb_pkg::*;
  import ngb_tb_random_pkg::*;
  import ngb_tb_random_blend_pkg::*;
  import ngb_tb_random_quad_pkg::*;

  class ngb_random_thin_tests extends ngb_random_quad_tests;
    // Ways a round runs its job
    typedef enum int {
      RUN_CLEAN,
      RUN_STALLED,
      RUN_ABORT,
      RUN_ERROR
    } run_e;

    // THIN_STATUS as the block should hold it now
    bit [31:0] held_status;
    int unsigned thin_jobs[4];
    int unsigned plain_jobs;
    int unsigned stalled_thin;
    int unsigned aborted_pass4;
    int unsigned bit_errors;
    int unsigned zero_iterations;

    function new(virtual ngb_tb_if vif, ngb_env env);
      super.new(vif, env);
      held_status = 0;
    endfunction

    //-------------------------------------------------------------------------
    // Jobs
    //-------------------------------------------------------------------------
    // Mostly small frames, so that the run stays short
    function void thin_size(output int unsigned width, output int unsigned height);
      if (log.chance(85)) begin
        width  = 16 * log.between(4, 9);
        height = 16 * log.between(4, 8);
      end else begin
        width  = 16 * log.between(10, 16);
        height = 16 * log.between(4, 15);
      end
    endfunction

    // Place a bit image of a job apart from the other regions, sometimes right after one
    function bit [31:0] place_bits(ngb_job_t job, bit [31:0] after, int unsigned after_bytes,
                                   bit [31:0] other, int unsigned other_bytes);
      int unsigned image_bytes = job.width * job.height;
      int unsigned bytes = job.height * bit_row_bytes(job.width);
      for (int attempt = 0; attempt < 50; attempt++) begin
        bit [31:0] base = log.chance(30) ? after + after_bytes : free_slot() + slot_offset();
        if (overlaps(
                base, bytes, job.frame_base, image_bytes
            ) || overlaps(
                base, bytes, job.image_base, image_bytes
            ) || overlaps(
                base, bytes, job.map_base, map_bytes(job)
            ) || (job.quad && overlaps(
                base, bytes, job.odd_base, image_bytes
            )) || (other_bytes > 0 && overlaps(
                base, bytes, other, other_bytes
            )) || base > 32'hFFFF_FFFF - bytes)
          continue;
        return base;
      end
      return free_slot();
    endfunction

    // A job of a mode: THRESHOLD mostly near the output offset, MAX_ITER often at its ends
    function ngb_job_t new_thin_job(bit thin, bit blend, bit quad, string what);
      int unsigned width;
      int unsigned height;
      int unsigned roll = log.below(100);
      ngb_job_t job;
      thin_size(width, height);
      job = random_job(width, height);
      job.blend = blend;
      job.quad = quad;
      job.odd_shift = random_odd_shift();
      place_odd(job);
`ifdef NGB_STREAM
      if (log.chance(50)) job.frame_base = log.next();
`endif
      new_frame(width, height, what);
      fit_thresholds(job);
      job.thin = thin;
      job.thin_polarity = log.chance(50);
      if (log.chance(10)) begin
        job.thin_threshold = log.chance(50) ? 0 : 255;
      end else if (log.chance(70)) begin
        int threshold = int'(job.output_offset) + int'(log.below(81)) - 40;
        job.thin_threshold = threshold < 0 ? 0 : threshold > 255 ? 255 : threshold;
      end else begin
        job.thin_threshold = log.below(256);
      end
      if (roll < 15) job.thin_max_iterations = 0;
      else if (roll < 30) job.thin_max_iterations = 1;
      else if (roll < 45) job.thin_max_iterations = 2;
      else if (roll < 75) job.thin_max_iterations = 15;
      else job.thin_max_iterations = log.between(3, 14);
      job.bin_base = place_bits(job, job.map_base, map_bytes(job), 0, 0);
      job.skel_base = place_bits(
          job,
          job.bin_base,
          job.height * bit_row_bytes(
              job.width
          ),
          job.bin_base,
          job.height * bit_row_bytes(
              job.width)
      );
      return job;
    endfunction

    function string mode_text(ngb_job_t job);
      return $sformatf("%s%s%s", job.blend ? "blend" : "plain", job.quad ? " quad" : "",
                       job.thin ? " thin" : "");
    endfunction

    function bit [31:0] predicted_status();
      bit [31:0] value = env.board.thin_status.iterations;
      if (env.board.thin_status.converged) value |= THIN_STATUS_CONVERGED;
      return value;
    endfunction

    // Predict, arm the bus models for both bit images and write the registers
    function void prepare_thin(ngb_job_t job, string what);
      prepare(job, what);
      if (job.thin) begin
        env.writer.set_bit_regions(job.bin_base, job.skel_base, job.width, job.height);
        log.note($sformatf(
                 "%s: THRESHOLD %0d POLARITY %0d MAX_ITER %0d, binary image 0x%08h, skeleton 0x%08h, model %0d iterations, CONVERGED %0d, %0d passes",
                 what,
                 job.thin_threshold,
                 job.thin_polarity,
                 job.thin_max_iterations,
                 job.bin_base,
                 job.skel_base,
                 env.board.thin_status.iterations,
                 env.board.thin_status.converged,
                 env.board.thin_status.passes
                 ));
      end
    endfunction

    //-------------------------------------------------------------------------
    // Checks
    //-------------------------------------------------------------------------
    // THIN_STATUS, the pass 4 counter and the thin enable count after a job that ended DONE
    task automatic check_thin_done(ngb_job_t job, string what);
      bit [31:0] pass3;
      bit [31:0] pass4;
      bit [31:0] enables;
      bit [31:0] mode;
      env.read(REG_CYCLES + 4 * PASS3_COUNTER, pass3);
      env.read(REG_PASS4_CYCLES, pass4);
      env.read(REG_THIN_ENABLES, enables);
      if (job.thin) held_status = predicted_status();
      env.expect_read(REG_THIN_STATUS, held_status, {what, ": THIN_STATUS"});
      if (job.thin && (pass4 == 0 || enables != pass3 + pass4))
        log.fail($sformatf(
                 "%s: pass 4 counter %0d, thin enable count %0d, expected nonzero and %0d",
                 what,
                 pass4,
                 enables,
                 pass3 + pass4
                 ));
      if (!job.thin && (pass4 != 0 || enables != 0))
        log.fail(
            $sformatf(
            "%s: pass 4 counter %0d, thin enable count %0d with THIN clear", what, pass4, enables));
      if (!queued_written) begin
        env.read(REG_MODE, mode);
        if (mode != env.mode_value(job))
          log.fail($sformatf("%s: MODE 0x%0h, expected 0x%0h", what, mode, env.mode_value(job)));
      end
      log.note(
          $sformatf(
          "%s: pass 3 %0d cycles, pass 4 %0d, THIN_STATUS 0x%03h", what, pass3, pass4, held_status
          ));
    endtask

    // THIN_STATUS after a thin job that stopped: 0, or the result when pass 4 ended before
    // the stop
    task automatic check_thin_stopped(string what);
      bit [31:0] value;
      env.read(REG_THIN_STATUS, value);
      if (value != 0 && value != predicted_status())
        log.fail($sformatf(
                 "%s: THIN_STATUS 0x%03h after the stop, expected 0 or 0x%03h",
                 what,
                 value,
                 predicted_status()
                 ));
      held_status = value;
      log.note($sformatf(
               "%s: THIN_STATUS 0x%03h, %0d binary-image and %0d skeleton beats written",
               what,
               value,
               env.writer.bin_beats,
               env.writer.skel_beats
               ));
    endtask

    //-------------------------------------------------------------------------
    // Rounds
    //-------------------------------------------------------------------------
    // Stall AW, W or B again and again while STATUS shows pass 4, until the job ends
    task automatic stall_pass4(ngb_job_t job, string what, output int unsigned end_cycle);
      int unsigned bound = env.job_bound(job) + 200_000;
      int unsigned next_poll = 0;
      int unsigned next_stall = 0;
      int unsigned stalls = 0;
      bit [31:0] status;
      while (vif.irq !== 1'b1) begin
        if (log.cycle - job_start > bound) begin
          log.fail($sformatf("%s: no interrupt within %0d cycles", what, bound));
          break;
        end
        if (log.cycle >= next_poll) begin
          env.read(REG_STATUS, status);
          next_poll = log.cycle + 8;
          if (status[7:4] == PHASE_PASS4 && log.cycle >= next_stall) begin
            long_stall(stall_e'(STALL_AW + log.below(3)), log.between(10, 400));
            next_stall = log.cycle + log.between(20, 300);
            stalls++;
          end
          continue;
        end
        @(negedge vif.clk);
        #READ_TIME;
      end
      end_cycle = log.cycle;
      env.writer.aw_stall_until = 0;
      env.writer.w_stall_until = 0;
      env.writer.b_stall_until = 0;
      log.note($sformatf("%s: %0d stalls placed in pass 4", what, stalls));
      if (stalls > 0) stalled_thin++;
    endtask

    // A job that must end with DONE, under random backpressure or with pass 4 stalled
    task automatic done_round(ngb_job_t job, bit stalled, string what);
      int unsigned end_cycle;
      int unsigned abort_cycle;
      prepare_thin(job, what);
      env.write_job(job);
      start_job(1'b1, 1'b0);
      if (stalled) begin
        queued_written = 1'b0;
        stall_pass4(job, what, end_cycle);
      end else begin
        wait_job(job, what, 0, 1'b0, end_cycle, abort_cycle);
      end
      check_memory(job, what);
      check_idle(job, what, end_cycle);
      check_thin_done(job, what);
    endtask

    // A thin job aborted at a random cycle of pass 4
    task automatic abort_round(ngb_job_t job, string what);
      bit reached;
      bit [31:0] status;
      int unsigned delay = log.below(2 * thin_pass_bound(job.width, job.height));
      prepare_thin(job, what);
      env.write_job(job);
      start_job(1'b1, 1'b0);
      env.wait_phase(PHASE_PASS4, env.job_bound(job), reached);
      if (reached) begin
        env.wait_cycles(delay);
        log.note($sformatf("%s: ABORT %0d cycles after pass 4 was seen", what, delay));
        env.write(REG_CTRL, CMD_ABORT);
        env.writer.stop_cycle = log.cycle + 4;
        env.reader.stop_cycle = log.cycle + 4;
      end else begin
        log.fail($sformatf("%s: STATUS never showed pass 4", what));
      end
      env.wait_irq(env.job_bound(job), what);
      env.read(REG_IRQ_STATUS, status);
      env.write(REG_IRQ_STATUS, status);
      if (status == IRQ_DONE) begin
        log.note($sformatf("%s: the job ended before the ABORT", what));
        env.check_done(job, what);
        check_thin_done(job, what);
      end else if (status == IRQ_ABORTED) begin
        env.check_partial(job, what);
        check_thin_stopped(what);
        aborted_pass4++;
      end else begin
        log.fail($sformatf("%s: IRQ_STATUS 0x%0h, expected DONE or ABORTED", what, status));
      end
      env.expect_read(REG_STATUS, 0, {what, ": STATUS"}, STATUS_BUSY | STATUS_KLOAD_BUSY | 32'hF0);
    endtask

    // A job with one failing write beat, of a bit image mostly
    task automatic error_round(ngb_job_t job, string what);
      bit [1:0] resp = log.chance(50) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
      bit [31:0] base = job.image_base;
      int unsigned bytes = job.width * job.height;
      string region = "image";
      int unsigned end_cycle;
      int unsigned abort_cycle;
      if (job.thin && log.chance(75)) begin
        bytes = job.height * bit_row_bytes(job.width);
        if (log.chance(50)) begin
          base   = job.bin_base;
          region = "binary image";
        end else begin
          base   = job.skel_base;
          region = "skeleton";
        end
        bit_errors++;
      end
      prepare_thin(job, what);
      env.writer.error_ranges.push_back(error_word(base, bytes, resp));
      log.note($sformatf(
               "%s: %s on the %s beat at 0x%08h",
               what,
               resp == AXI_RESP_SLVERR ? "SLVERR" : "DECERR",
               region,
               env.writer.error_ranges[0].low
               ));
      env.write_job(job);
      start_job(1'b1, 1'b0);
      wait_job(job, what, 0, 1'b0, end_cycle, abort_cycle);
      env.expect_irq_status(IRQ_ERROR, what);
      if (env.writer.error_responses == 0)
        log.fail($sformatf("%s: the error was never given", what));
      expect_log(CAUSE_WRITE, env.writer.first_error_address, env.writer.error_responses, what);
      env.check_partial(job, what);
      if (job.thin) check_thin_stopped(what);
      else env.expect_read(REG_THIN_STATUS, held_status, {what, ": THIN_STATUS"});
      env.expect_read(REG_STATUS, 0, {what, ": STATUS"}, STATUS_BUSY | STATUS_KLOAD_BUSY | 32'hF0);
      env.writer.error_ranges.delete();
    endtask

    //-------------------------------------------------------------------------
    // random_thin and random_thin_stream
    //-------------------------------------------------------------------------
    task automatic test_random_thin(int unsigned count);
      string names[$] = '{"loop_256x400", "whorl_256x400", "mixed_256x400", "partial_256x400"};
      int unsigned modes[$];
      env.cycle_limit = 12_000_000;
      load_sources(names);
      test_kernels = env.board.kernels;
      test_odd_kernels = env.board.odd_kernels;
      bring_up();
      reload_bank("bank 0");
      reload_odd_bank("odd bank 0");

      // Thin jobs in all four modes first, then a drawn mix, a fifth of them with THIN clear
      for (int i = 0; i < count; i++)
        modes.push_back(i < 4 ? 4 + i : log.chance(20) ? log.below(4) : 4 + log.below(4));
      for (int i = modes.size() - 1; i > 0; i--) begin
        int j = log.below(i + 1);
        int unsigned swap = modes[i];
        modes[i] = modes[j];
        modes[j] = swap;
      end

      foreach (modes[index]) begin
        string what = $sformatf("round %0d", index);
        ngb_job_t job = new_thin_job(modes[index][2], modes[index][0], modes[index][1], what);
        run_e round = RUN_CLEAN;
        int unsigned roll = log.below(100);
        if (job.thin) begin
          if (roll < 25 || stalled_thin == 0 && index + 3 >= modes.size()) round = RUN_STALLED;
          else if (roll < 40) round = RUN_ABORT;
          else if (roll < 60 || bit_errors == 0 && index + 2 >= modes.size()) round = RUN_ERROR;
        end else if (roll < 20) begin
          round = RUN_ERROR;
        end
        if (job.thin && job.thin_max_iterations == 0) zero_iterations++;
        what = $sformatf("%s, %s, %s", what, mode_text(job), round.name());
        case (round)
          RUN_STALLED: done_round(job, 1'b1, what);
          RUN_ABORT: abort_round(job, what);
          RUN_ERROR: error_round(job, what);
          default: done_round(job, 1'b0, what);
        endcase
        if (job.thin) thin_jobs[2*job.quad+job.blend]++;
        else plain_jobs++;
        log.note($sformatf("%s: finished, %0d errors so far", what, log.errors));
      end

      log.note($sformatf(
               "random thin: thin jobs in plain, blend, quad and blend quad mode: %0d, %0d, %0d, %0d; %0d with THIN clear; %0d with pass 4 stalled, %0d aborted in pass 4, %0d bit-image errors, %0d at MAX_ITER 0",
               thin_jobs[0],
               thin_jobs[1],
               thin_jobs[2],
               thin_jobs[3],
               plain_jobs,
               stalled_thin,
               aborted_pass4,
               bit_errors,
               zero_iterations
               ));
      foreach (thin_jobs[m])
        if (thin_jobs[m] == 0) log.fail($sformatf("random thin: no thin job in mode %0d", m));
      if (stalled_thin == 0) log.fail("random thin: no thin job with pass 4 stalled");
      if (bit_errors == 0) log.fail("random thin: no write error on a bit image");
    endtask
  endclass

endpackage
