// Ningbo-GFB thin-mode tests
package ngb_tb_thin_tests_pkg;
  import ngb_pkg::*;
  import ngb_tb_pkg::*;
  import ngb_tb_tests_pkg::*;

  class ngb_thin_tests extends ngb_tests;
    // OUT_SHIFT that brings every enhanced byte to OUT_OFFSET or one below it, so that the
    // binary image of a threshold above OUT_OFFSET is the foreground block mask
    localparam int MASK_SHIFT = 31;
    localparam int MASK_THRESHOLD = 200;

    // Tests of this class
    static function bit owns(string name);
      string names[$] = '{
          "thin_job_64x64",
          "thin_job_80x80",
          "thin_job_144x64",
          "thin_job_256x400",
          "thin_settings",
          "thin_edges",
          "thin_blob",
          "thin_pass4_80x80",
          "thin_budget_256x400",
          "thin_budget_whorl",
          "stream_thin_job_64x64",
          "stream_thin_job_80x80",
          "stream_thin_job_144x64",
          "stream_thin_job_256x400",
          "stream_thin_settings",
          "stream_thin_edges",
          "stream_thin_blob",
          "stream_thin_pass4_80x80"
      };
      foreach (names[i]) if (name == names[i]) return 1'b1;
      return 1'b0;
    endfunction

    function new(virtual ngb_tb_if vif);
      super.new(vif);
    endfunction

    // Dispatch on +TEST
    task automatic run();
      fork
        env.run_clock();
      join_none
      log.note($sformatf("test %s, seed %0d", test_name, seed));
      if (!env.board.load_kernels({env.case_directory, "/kernels.hex"})) env.finish();
      if (!env.board.load_odd_kernels({env.case_directory, "/kernels_odd.hex"})) env.finish();
      env.cycle_limit = 12_000_000;
      case (test_name)
        "thin_job_64x64", "stream_thin_job_64x64": every_mode("mixed_64x64", 4);
        "thin_job_80x80", "stream_thin_job_80x80": every_mode("mixed_80x80", 4);
        "thin_job_144x64", "stream_thin_job_144x64": every_mode("mixed_144x64", 4);
        "thin_job_256x400": every_mode("mixed_256x400", 3);
        "stream_thin_job_256x400": every_mode("mixed_256x400", 1);
        "thin_settings", "stream_thin_settings": test_settings();
        "thin_edges", "stream_thin_edges": test_edges();
        "thin_blob", "stream_thin_blob": test_blob();
        "thin_pass4_80x80", "stream_thin_pass4_80x80": test_pass4("mixed_80x80");
        "thin_budget_256x400": test_pass4("allfg_256x400");
        "thin_budget_whorl": test_budget("whorl_256x400");
        default: log.fail($sformatf("unknown thin test '%s'", test_name));
      endcase
      env.wait_cycles(10);
      env.finish();
    endtask

    //-------------------------------------------------------------------------
    // Helpers
    //-------------------------------------------------------------------------
    function ngb_job_t thin_job(ngb_case frame_case, bit blend, bit quad,
                                int unsigned max_iterations);
      ngb_job_t job = env.default_job(frame_case.width, frame_case.height);
      job.blend = blend;
      job.quad = quad;
      job.thin = 1'b1;
      job.thin_max_iterations = max_iterations;
      return job;
    endfunction

    // A job whose binary image is its foreground block mask
    function ngb_job_t mask_job(ngb_case frame_case, bit quad, int unsigned max_iterations);
      ngb_job_t job = thin_job(frame_case, 1'b0, quad, max_iterations);
      job.output_shift   = MASK_SHIFT;
      job.thin_threshold = MASK_THRESHOLD;
      return job;
    endfunction

    function string mode_name(ngb_job_t job);
      return $sformatf("%s%s", job.blend ? "blend" : "plain",
                       job.quad ? string'(" quad") : string'(""));
    endfunction

    function string settings_name(ngb_job_t job);
      return $sformatf(
          "%s, THRESHOLD %0d POLARITY %0d MAX_ITER %0d%s",
          mode_name(
              job
          ),
          job.thin_threshold,
          job.thin_polarity,
          job.thin_max_iterations,
          job.output_shift == MASK_SHIFT ? string'(", OUT_SHIFT 31") : string'("")
      );
    endfunction

    // Bring the block up with both kernel sets once
    task automatic bring_up(ngb_job_t job);
      if (env.reset_edges == 0) env.bring_up_quad(job);
    endtask

    // Note what the model's thinning did on the last prediction
    function void note_thinning(string what);
      int unsigned binary_pixels;
      int unsigned skeleton_pixels;
      env.board.bit_counts(binary_pixels, skeleton_pixels);
      log.note($sformatf(
               "%s: %0d ridge pixels in the binary image, %0d in the skeleton, ITERATIONS %0d, CONVERGED %0d, %0d passes",
               what,
               binary_pixels,
               skeleton_pixels,
               env.board.thin_status.iterations,
               env.board.thin_status.converged,
               env.board.thin_status.passes
               ));
    endfunction

    // One thin job, bit exact, with THIN_STATUS and, when ready, pass 4 within its bound
    task automatic thin_only(ngb_case frame_case, ngb_job_t job, bit ready, string what,
                             output ngb_thin_figures_t figures);
      env.job_on_case(frame_case, job, what);
      note_thinning(what);
      env.expect_read(REG_MODE, env.mode_value(job), {what, ": MODE after the job"});
      env.check_thin_status(what);
      env.check_pass4(job, ready, what, figures);
    endtask

    // Removed pixels of the last prediction at bit 0 and bit 63 of a word, and at the frame edges
    function void removals(output int unsigned first_bit, output int unsigned last_bit,
                           output int unsigned left, output int unsigned right,
                           output int unsigned top, output int unsigned bottom);
      int unsigned width = env.board.width;
      int unsigned height = env.board.height;
      int unsigned row = bit_row_bytes(width);
      first_bit = 0;
      last_bit = 0;
      left = 0;
      right = 0;
      top = 0;
      bottom = 0;
      for (int unsigned y = 0; y < height; y++) begin
        for (int unsigned x = 0; x < width; x++) begin
          int unsigned index = y * row + x / 8;
          bit removed = env.board.binary[index][x%8] && !env.board.skeleton[index][x%8];
          if (!removed) continue;
          if (x % 64 == 0) first_bit++;
          if (x % 64 == 63) last_bit++;
          if (x == 0) left++;
          if (x == width - 1) right++;
          if (y == 0) top++;
          if (y == height - 1) bottom++;
        end
      end
    endfunction

    //-------------------------------------------------------------------------
    // Jobs in every mode
    //-------------------------------------------------------------------------
    // THIN set in plain, blend, quad and blend quad mode (the first count of these), each after
    // the same job with THIN clear, write channel always ready
    task automatic every_mode(string name, int unsigned count);
      ngb_case frame_case = env.load_case(name);
      bit blends[4] = '{1'b0, 1'b1, 1'b0, 1'b1};
      bit quads[4] = '{1'b0, 1'b0, 1'b1, 1'b1};
      env.cycle_limit = 40_000_000;
      for (int i = 0; i < count; i++) begin
        ngb_job_t job = thin_job(frame_case, blends[i], quads[i], 15);
        ngb_thin_figures_t figures;
        string what = $sformatf("%s, %s", name, mode_name(job));
        bring_up(job);
        env.backpressure(0);
        env.thin_job_on_case(frame_case, job, 1'b1, 1'b1, what, figures);
        note_thinning(what);
        log.note($sformatf(
                 "%s: pass 3 %0d cycles with THIN set, %0d with THIN clear",
                 what,
                 figures.pass3,
                 figures.clear_pass3
                 ));
        if (dump_directory != "") env.board.dump(job, dump_directory);
      end
    endtask

    //-------------------------------------------------------------------------
    // Settings
    //-------------------------------------------------------------------------
    // POLARITY 0 and 1, THRESHOLD 0 and 255, MAX_ITER 0, 1 and 15, then an all-background frame,
    // under random backpressure
    task automatic test_settings();
      ngb_case frame_case = env.load_case("mixed_64x64");
      ngb_case flat_case = env.load_case("flat_64x64");
      int unsigned thresholds[6] = '{128, 128, 0, 0, 255, 255};
      bit polarities[6] = '{1'b0, 1'b1, 1'b0, 1'b1, 1'b0, 1'b1};
      int unsigned iterations[3] = '{0, 1, 15};
      ngb_job_t job = thin_job(frame_case, 1'b0, 1'b0, 15);
      ngb_thin_figures_t figures;
      bring_up(job);
      env.backpressure(1);

      // Check the fields
      env.write(REG_THIN_CTRL, 32'hFFFF_FFFF);
      env.expect_read(REG_THIN_CTRL, 32'h000F_01FF, "THIN_CTRL after writing all ones");
      env.write(REG_THIN_CTRL, 0);
      env.expect_read(REG_THIN_CTRL, 0, "THIN_CTRL after writing zero");

      foreach (thresholds[i]) begin
        job.thin_threshold = thresholds[i];
        job.thin_polarity = polarities[i];
        job.blend = i % 2;
        thin_only(frame_case, job, 1'b0, settings_name(job), figures);
      end
      job.thin_threshold = 128;
      job.thin_polarity  = 1'b0;
      foreach (iterations[i]) begin
        job.thin_max_iterations = iterations[i];
        job.quad = i % 2;
        thin_only(frame_case, job, 1'b0, settings_name(job), figures);
        if (iterations[i] == 0 && (env.board.thin_status.passes != 2 ||
                                   env.board.thin_status.converged))
          log.fail($sformatf(
                   "MAX_ITER 0: the model gives %0d passes and CONVERGED %0d, the specification 2 and 0",
                   env.board.thin_status.passes,
                   env.board.thin_status.converged
                   ));
      end

      // Thin an all-background frame
      job = thin_job(flat_case, 1'b0, 1'b0, 15);
      thin_only(flat_case, job, 1'b0, {"all-background frame, ", settings_name(job)}, figures);
    endtask

    //-------------------------------------------------------------------------
    // Word and frame edges
    //-------------------------------------------------------------------------
    // Removals at bits 0 and 63 of a word and at the four frame edges, on block-mask rectangles
    // whose edges fall on word boundaries, then on ridges at a width of two full words and a
    // partial one
    task automatic test_edges();
      ngb_case words_case = env.load_case("thin_words_144x128");
      ngb_case mixed_case = env.load_case("mixed_144x64");
      ngb_job_t jobs[3];
      ngb_case cases[3];
      jobs[0] = mask_job(words_case, 1'b0, 1);
      jobs[1] = mask_job(words_case, 1'b1, 2);
      jobs[2] = thin_job(mixed_case, 1'b1, 1'b0, 15);
      cases   = '{words_case, words_case, mixed_case};
      bring_up(jobs[0]);
      foreach (jobs[i]) begin
        ngb_thin_figures_t figures;
        int unsigned first_bit;
        int unsigned last_bit;
        int unsigned left;
        int unsigned right;
        int unsigned top;
        int unsigned bottom;
        string what = $sformatf("%s, %s", cases[i].name, settings_name(jobs[i]));
        env.backpressure(i == 2 ? 2 : 0);
        thin_only(cases[i], jobs[i], i != 2, what, figures);
        removals(first_bit, last_bit, left, right, top, bottom);
        log.note($sformatf(
                 "%s: removed pixels at bit 0 of a word %0d, at bit 63 %0d, on the left edge %0d, right %0d, top %0d, bottom %0d",
                 what,
                 first_bit,
                 last_bit,
                 left,
                 right,
                 top,
                 bottom
                 ));
        if (i < 2 && (first_bit == left || last_bit == 0 || left == 0 || right == 0 || top == 0 ||
                      bottom == 0))
          log.fail($sformatf(
                   "%s: the model removes no pixel at one of bit 0 inside the row, bit 63 and the frame edges, the frame misses its purpose",
                   what
                   ));
      end
    endtask

    //-------------------------------------------------------------------------
    // Wide blob
    //-------------------------------------------------------------------------
    // Solid foreground that 15 iterations cannot thin: CONVERGED clear and ITERATIONS 15
    task automatic test_blob();
      ngb_case square_case = env.load_case("stripes_000_64x64");
      ngb_case words_case = env.load_case("thin_words_144x128");
      ngb_job_t jobs[2];
      ngb_case cases[2];
      jobs[0] = mask_job(square_case, 1'b0, 15);
      jobs[1] = mask_job(words_case, 1'b1, 15);
      cases   = '{square_case, words_case};
      bring_up(jobs[0]);
      env.backpressure(0);
      foreach (jobs[i]) begin
        ngb_thin_figures_t figures;
        string what = $sformatf("wide blob of %s, %s", cases[i].name, settings_name(jobs[i]));
        thin_only(cases[i], jobs[i], 1'b1, what, figures);
        if (env.board.thin_status.converged || env.board.thin_status.iterations != 15)
          log.fail($sformatf(
                   "%s: the model gives ITERATIONS %0d CONVERGED %0d, the test needs 15 and 0",
                   what,
                   env.board.thin_status.iterations,
                   env.board.thin_status.converged
                   ));
      end
    endtask

    //-------------------------------------------------------------------------
    // Pass 4 cycles
    //-------------------------------------------------------------------------
    // Every pass within its bound at MAX_ITER 0, 1 and 15, and 15 iterations on the block mask,
    // with QUAD clear and set and the write channel always ready
    task automatic test_pass4(string name);
      ngb_case frame_case = env.load_case(name);
      int unsigned iterations[4] = '{0, 1, 15, 15};
      env.cycle_limit = 40_000_000;
      for (int quad = 0; quad < 2; quad++) begin
        foreach (iterations[i]) begin
          ngb_thin_figures_t figures;
          ngb_job_t job;
          string what;
          if (i == 3) job = mask_job(frame_case, quad, 15);
          else job = thin_job(frame_case, 1'b0, quad, iterations[i]);
          what = $sformatf("pass 4 %s, %s", name, settings_name(job));
          bring_up(job);
          env.backpressure(0);
          thin_only(frame_case, job, 1'b1, what, figures);
        end
      end
    endtask

    // The whorl print at MAX_ITER 15 with the write channel always ready
    task automatic test_budget(string name);
      ngb_case frame_case = env.load_case(name);
      ngb_job_t job = thin_job(frame_case, 1'b0, 1'b0, 15);
      ngb_thin_figures_t figures;
      bit [31:0] fill;
      env.cycle_limit = 40_000_000;
      bring_up(job);
      env.backpressure(0);
      thin_only(frame_case, job, 1'b1, {"budget ", name}, figures);
      env.read(REG_CYCLES + 4, fill);
      log.note($sformatf(
               "thin budget %s: %0d iterations, %0d passes, pass 4 %0d cycles against the bound %0d, job %0d cycles, job minus fill %0d",
               name,
               env.board.thin_status.iterations,
               figures.passes,
               figures.pass4,
               figures.bound,
               figures.job,
               figures.job - fill
               ));
    endtask

  endclass

endpackage
