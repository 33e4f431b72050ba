// Ningbo-GFB random quad-mode tests
package ngb_tb_random_quad_pkg;
  import ngb_pkg::*;
  import ngb_tb_pkg::*;
  import ngb_tb_random_pkg::*;
  import ngb_tb_random_blend_pkg::*;

  class ngb_random_quad_tests extends ngb_random_blend_tests;
    // Mode combinations, as the MODE register holds them
    localparam int MODES = 4;

    byte unsigned test_odd_kernels[KERNEL_BYTES];
    int unsigned mode_jobs[MODES];
    int unsigned stalled_quad;
    int unsigned odd_reloads;
    int unsigned both_lanes;
    bit watching;

    function new(virtual ngb_tb_if vif, ngb_env env);
      super.new(vif, env);
    endfunction

    //-------------------------------------------------------------------------
    // Odd kernel banks
    //-------------------------------------------------------------------------
    // Draw an odd bank from the test's odd kernels, with junk in coefficient 112, which the
    // block must take as 0, and in the bits of each word that hold no coefficient
    function void odd_bank(string what);
      byte unsigned even[KERNEL_BYTES] = env.board.kernels;
      int unsigned kinds[5] = '{0, 0, 0, 0, 0};
      env.board.kernels = test_odd_kernels;
      for (int q = 0; q < KERNEL_COUNT; q++) begin
        int unsigned roll = log.below(100);
        int unsigned kind = roll < 50 ? 0 : roll < 75 ? 1 : roll < 85 ? 2 : roll < 93 ? 3 : 4;
        bit [127:0] bits;
        kinds[kind]++;
        mix_kernel(q, kind);
        for (int i = 0; i < 16; i++) bits[8*i+:8] = env.board.kernels[16*(10*q+9)+i];
        bits[10*(ODD_COEF_COUNT-108)+:10] = 10'(log.below(1024));
        for (int i = 0; i < 16; i++) env.board.kernels[16*(10*q+9)+i] = bits[8*i+:8];
      end
      env.board.odd_kernels = env.board.kernels;
      env.board.kernels = even;
      log.note($sformatf(
               "%s: odd kernel bank of %0d kept, %0d negated, %0d random, %0d extreme, %0d tiny kernels, junk in coefficient 112",
               what,
               kinds[0],
               kinds[1],
               kinds[2],
               kinds[3],
               kinds[4]
               ));
    endfunction

    // Write a new odd bank between jobs, from a new base in the memory build
    task automatic reload_odd_bank(string what);
      ngb_job_t load;
      odd_bank(what);
      load.odd_kernel_base = 32'h0060_0000 + 32'h1000 * log.below(64) + 8 * log.between(1, 511);
`ifndef NGB_STREAM
      log.note($sformatf("%s: KLOAD_ODD from 0x%08h", what, load.odd_kernel_base));
`else
      log.note($sformatf("%s: odd kernel window written", what));
`endif
      env.load_odd_kernels(load, env.board.odd_kernels);
      odd_reloads++;
    endtask

    //-------------------------------------------------------------------------
    // Jobs
    //-------------------------------------------------------------------------
    // Place the odd image apart from the frame, the image and the map, sometimes right after one
    function void place_odd(ref ngb_job_t job);
      int unsigned image_bytes = job.width * job.height;
      for (int attempt = 0; attempt < 50; attempt++) begin
        bit [31:0] base;
        case (log.below(
            3
        ))
          0: base = job.image_base + image_bytes;
          1: base = job.map_base + map_bytes(job) + 8 * log.below(4);
          default: base = free_slot() + slot_offset();
        endcase
        if (overlaps(
                base, image_bytes, job.frame_base, image_bytes
            ) || overlaps(
                base, image_bytes, job.image_base, image_bytes
            ) || overlaps(
                base, image_bytes, job.map_base, map_bytes(job)
            ) || base > 32'hFFFF_FFFF - image_bytes)
          continue;
        job.odd_base = base;
        return;
      end
      job.odd_base = free_slot();
    endfunction

    function int unsigned random_odd_shift();
      case (log.below(
          6
      ))
        0: return 0;
        1: return log.between(1, 8);
        2: return 31;
        default: return log.between(9, 16);
      endcase
    endfunction

    // A job in one of the four modes
    function ngb_job_t new_quad_job(int unsigned index, int unsigned mode, string what);
      ngb_job_t job = new_blend_job(index, mode[0], what);
      job.quad = mode[1];
      job.odd_shift = random_odd_shift();
      place_odd(job);
      return job;
    endfunction

    // Registers and counters of a job that ended with DONE
    task automatic check_quad_registers(ngb_job_t job, string what);
      bit [31:0] pass3;
      bit [31:0] waits;
      bit [31:0] mode = queued_written ? 0 : (job.quad ? MODE_QUAD : 0) | (job.blend ? MODE_BLEND : 0);
      env.read(REG_CYCLES + 4 * 6, pass3);
      env.read(REG_LOAD_WAITS, waits);
      env.expect_read(REG_MODE, mode, {what, ": MODE after the job"});
      env.expect_read(REG_STATUS, STATUS_KVALID | STATUS_KVALID_ODD, {what, ": STATUS after the job"
                      },
                      STATUS_BUSY | STATUS_KLOAD_BUSY | STATUS_KVALID | STATUS_KVALID_ODD | 32'hF0);
      if (!job.blend && waits != 0)
        log.fail($sformatf("%s: LOAD_WAITS %0d after a plain job", what, waits));
      if (waits > pass3)
        log.fail($sformatf("%s: LOAD_WAITS %0d over the pass-3 count %0d", what, waits, pass3));
      log.note($sformatf("%s: MODE %0d, pass 3 %0d cycles, LOAD_WAITS %0d", what, mode, pass3, waits
               ));
    endtask

    // Count the cycles in which bursts of both images wait for the W channel
    task automatic watch_lanes();
      while (watching) begin
        int unsigned image = 0;
        int unsigned odd = 0;
        foreach (env.writer.bursts[i]) begin
          if (env.writer.in_image(env.writer.bursts[i].address)) image++;
          if (env.writer.in_odd(env.writer.bursts[i].address)) odd++;
        end
        if (image > 0 && odd > 0 && vif.wvalid && !vif.wready) both_lanes++;
        @(negedge vif.clk);
        #READ_TIME;
      end
    endtask

    // One job: a clean one under random backpressure, or one whose write channels stall
    task automatic quad_round(ngb_job_t job, bit stalled, string what);
      int unsigned end_cycle;
      int unsigned abort_cycle;
      string label = $sformatf(
          "%s, %s%s mode",
          what,
          job.blend ? "blend" : "plain",
          job.quad ? string'(" quad") : string'("")
      );
      prepare(job, label);
      map_figures(job);
      log.note(
          $sformatf(
          "%s: %s, ODD_SHIFT %0d, odd image 0x%08h", label, map_text(), job.odd_shift, job.odd_base
          ));
      env.write_job(job);
      watching = 1'b1;
      fork
        watch_lanes();
      join_none
      if (stalled) begin
        start_job(1'b1, 1'b0);
        queued_written = 1'b0;
        stall_pass3(job, label, end_cycle);
        if (job.quad) stalled_quad++;
      end else begin
        start_job(1'b1, 1'b1);
        wait_job(job, label, 0, 1'b0, end_cycle, abort_cycle);
      end
      watching = 1'b0;
      check_memory(job, label);
      check_idle(job, label, end_cycle);
      check_quad_registers(job, label);
      mode_jobs[2*job.quad+job.blend]++;
    endtask

    //-------------------------------------------------------------------------
    // random_quad and random_quad_stream
    //-------------------------------------------------------------------------
    task automatic test_random_quad(int unsigned count);
      string names[$] = '{
          "loop_256x400",
          "whorl_256x400",
          "delta_256x400",
          "mixed_256x400",
          "partial_256x400"
      };
      int unsigned modes[$];
      env.cycle_limit = 12_000_000;
      load_sources(names);
      test_kernels = env.board.kernels;
      test_odd_kernels = env.board.odd_kernels;
      bring_up();
      reload_bank("bank 0");
      reload_odd_bank("odd bank 0");

      // Every mode at least twice, the rest drawn, in a random order
      for (int i = 0; i < count; i++) modes.push_back(i < 2 * MODES ? i % MODES : log.below(MODES));
      for (int i = modes.size() - 1; i > 0; i--) begin
        int j = log.below(i + 1);
        int unsigned swap = modes[i];
        modes[i] = modes[j];
        modes[j] = swap;
      end

      foreach (modes[index]) begin
        string what = $sformatf("round %0d", index);
        ngb_job_t job = new_quad_job(index, modes[index], what);
        // A new odd bank now and then, before a quad job
        if (index > 0 && job.quad && log.chance(25)) reload_odd_bank(what);
        // Stall the first quad job, and about 40% of all jobs
        quad_round(job, log.chance(40) || (job.quad && stalled_quad == 0), what);
        log.note($sformatf("%s: finished, %0d errors so far", what, log.errors));
      end

      log.note($sformatf(
               "random quad: jobs in plain, blend, plain quad and blend quad mode: %0d, %0d, %0d, %0d; %0d quad jobs with stalled write channels; %0d odd kernel reloads; %0d cycles with bursts of both images waiting on W",
               mode_jobs[0],
               mode_jobs[1],
               mode_jobs[2],
               mode_jobs[3],
               stalled_quad,
               odd_reloads,
               both_lanes
               ));
      foreach (mode_jobs[m])
        if (mode_jobs[m] == 0) log.fail($sformatf("random quad: no job in mode %0d", m));
      if (stalled_quad == 0) log.fail("random quad: no quad job with stalled write channels");
      if (both_lanes == 0) log.fail("random quad: bursts of both images never waited on W at once");
    endtask
  endclass

endpackage
