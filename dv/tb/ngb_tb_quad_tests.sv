// Ningbo-GFB quad-mode tests
package ngb_tb_quad_tests_pkg;
  import ngb_pkg::*;
  import ngb_tb_pkg::*;
  import ngb_tb_tests_pkg::*;
  import ngb_tb_blend_tests_pkg::*;
  import ngb_tb_random_quad_pkg::*;

  class ngb_quad_tests extends ngb_blend_tests;
    // Cycles of a column step of a background block, and of a foreground one per kernel
    localparam int BACKGROUND_STEP = 2;
    localparam int QUAD_STEP = 4;
    // Write beats ahead of the error response: a burst of each image must be in flight
    localparam int FLIGHT_WAIT = 50_000;

    // Tests of this class, the print twins by their prefixes
    static function bit owns(string name);
      string names[$] = '{
          "quad_job_64x64",
          "quad_job_80x80",
          "quad_job_256x400",
          "quad_corners",
          "quad_edges",
          "quad_signs",
          "quad_saturation",
          "quad_abort",
          "quad_reset",
          "quad_slverr",
          "quad_decerr",
          "quad_modes",
          "quad_budget_256x400",
          "quad_budget_whorl",
          "quad_lead",
          "stream_quad_job_64x64",
          "stream_quad_job_80x80",
          "stream_quad_job_256x400",
          "stream_quad_corners",
          "stream_quad_signs",
          "stream_quad_gaps",
          "stream_quad_edges",
          "stream_quad_saturation",
          "random_quad",
          "random_quad_stream"
      };
      foreach (names[i]) if (name == names[i]) return 1'b1;
      return (name.len() > 11 && name.substr(
          0, 10
      ) == "quad_print_") || (name.len() > 17 && name.substr(
          0, 16
      ) == "quad_blend_print_");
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
        "quad_job_64x64", "stream_quad_job_64x64": both_modes("mixed_64x64", 1);
        "quad_job_80x80", "stream_quad_job_80x80": both_modes("mixed_80x80", 1);
        "quad_job_256x400", "stream_quad_job_256x400": both_modes("mixed_256x400", 1);
        "quad_corners", "stream_quad_corners": begin
          both_modes("corners_64x64", 1);
          both_modes("corners_128x112", 2);
        end
        "quad_edges", "stream_quad_edges": begin
          quad_data_job("blend_kedges_256x128", 1'b1, 0, 0);
          quad_data_job("blend_kedges_256x128", 1'b1, 2, 0);
          quad_data_job("blend_kedges_256x128", 1'b0, 1, 0);
          quad_data_job("edges_checker_64x64", 1'b1, 0, 0);
        end
        "quad_signs", "stream_quad_signs": begin
          both_modes("quad_pairs_256x128", 1);
          both_modes("quad_sign_256x128", 1);
          both_modes("quad_bgbins_256x128", 1);
        end
        "stream_quad_gaps": both_modes("partial_256x400", 1);
        "quad_saturation", "stream_quad_saturation": test_saturation();
        "quad_abort": test_quad_stops(1'b0);
        "quad_reset": test_quad_stops(1'b1);
        "quad_slverr": test_quad_write_error(AXI_RESP_SLVERR);
        "quad_decerr": test_quad_write_error(AXI_RESP_DECERR);
        "quad_modes": test_quad_modes();
        "quad_budget_256x400": test_quad_budget("allfg_256x400", 1'b0);
        "quad_budget_whorl": test_quad_budget("whorl_256x400", 1'b1);
        "quad_lead": test_quad_lead();
        "random_quad": begin
          ngb_random_quad_tests random_tests = new(vif, env);
          random_tests.test_random_quad(10);
        end
        "random_quad_stream": begin
          ngb_random_quad_tests random_tests = new(vif, env);
          random_tests.test_random_quad(6);
        end
        default: begin
          if (test_name.substr(0, 16) == "quad_blend_print_")
            quad_data_job(test_name.substr(17, test_name.len() - 1), 1'b1, 2, 1);
          else if (test_name.substr(0, 10) == "quad_print_")
            quad_data_job(test_name.substr(11, test_name.len() - 1), 1'b0, 2, 1);
          else log.fail($sformatf("unknown quad test '%s'", test_name));
        end
      endcase
      env.wait_cycles(10);
      env.finish();
    endtask

    //-------------------------------------------------------------------------
    // Helpers
    //-------------------------------------------------------------------------
    function ngb_job_t quad_job(ngb_case frame_case, bit blend);
      ngb_job_t job = env.default_job(frame_case.width, frame_case.height);
      job.blend = blend;
      job.quad  = 1'b1;
      return job;
    endfunction

    function string quad_name(ngb_job_t job);
      return $sformatf("%s%s", job.blend ? "blend" : "plain",
                       job.quad ? string'(" quad") : string'(""));
    endfunction

    function bit [31:0] mode_value(ngb_job_t job);
      return (job.quad ? MODE_QUAD : 0) | (job.blend ? MODE_BLEND : 0);
    endfunction

    // Run a job in any mode on a case, bit exact, and check MODE reads back
    task automatic quad_mode_job(ngb_case frame_case, ngb_job_t job, string what);
      string label = $sformatf("%s, %s mode", what, quad_name(job));
      int unsigned low;
      int unsigned high;
      env.job_on_case(frame_case, job, label);
      env.expect_read(REG_MODE, mode_value(job), {label, ": MODE after the job"});
      note_blend(label);
      if (!job.quad) return;
      env.board.odd_extremes(job, low, high);
      log.note($sformatf(
               "%s: ODD_SHIFT %0d, the model saturates %0d odd bytes at -128 and %0d at 127",
               label,
               job.odd_shift,
               low,
               high
               ));
    endtask

    // One quad job on a case, its dumps kept for the accuracy check if asked
    task automatic quad_data_job(string name, bit blend, int unsigned level, bit dump);
      ngb_case  frame_case = env.load_case(name);
      ngb_job_t job = quad_job(frame_case, blend);
      env.backpressure(level);
      if (env.reset_edges == 0) env.bring_up_quad(job);
      quad_mode_job(frame_case, job, $sformatf("%s, backpressure %0d", name, level));
      if (dump && dump_directory != "") env.board.dump(job, dump_directory);
    endtask

    // A plain quad job and a blend quad job on one case
    task automatic both_modes(string name, int unsigned level);
      quad_data_job(name, 1'b0, level, 0);
      quad_data_job(name, 1'b1, level, 0);
    endtask

    // Write bursts of each image issued and not yet answered
    function void flight(ngb_job_t job, output int unsigned image, output int unsigned odd);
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

    // Wait until bursts of both images are in flight, false if the job ends first
    task automatic wait_both_in_flight(ngb_job_t job, string what, output bit found);
      int unsigned start = log.cycle;
      int unsigned image;
      int unsigned odd;
      found = 1'b0;
      while (log.cycle - start < FLIGHT_WAIT && vif.irq !== 1'b1) begin
        flight(job, image, odd);
        if (image > 0 && odd > 0) begin
          found = 1'b1;
          log.note($sformatf("%s: %0d image and %0d odd image bursts in flight", what, image, odd));
          return;
        end
        env.wait_cycles(1);
      end
      log.fail($sformatf("%s: no moment with bursts of both images in flight", what));
    endtask

    //-------------------------------------------------------------------------
    // Odd saturation and shifts
    //-------------------------------------------------------------------------
    // Small shifts saturate the odd bytes at both ends, shift 0 skips the rounding
    task automatic test_saturation();
      ngb_case frame_case = env.load_case("mixed_64x64");
      ngb_job_t job = quad_job(frame_case, 1'b0);
      int unsigned shifts[3] = '{9, 0, 31};
      env.bring_up_quad(job);
      env.backpressure(1);
      foreach (shifts[i]) begin
        for (int blend = 0; blend < 2; blend++) begin
          int unsigned low;
          int unsigned high;
          job.blend = blend;
          job.odd_shift = shifts[i];
          quad_mode_job(frame_case, job, $sformatf("ODD_SHIFT %0d", shifts[i]));
          env.board.odd_extremes(job, low, high);
          if (shifts[i] != 31 && (low == 0 || high == 0))
            log.fail($sformatf(
                     "ODD_SHIFT %0d, %s mode: the model saturates %0d bytes at -128 and %0d at 127, the test needs both",
                     shifts[i],
                     quad_name(
                         job
                     ),
                     low,
                     high
                     ));
        end
      end
    endtask

    //-------------------------------------------------------------------------
    // Errors in a quad pass 3
    //-------------------------------------------------------------------------
    // Stop a quad job in pass 3 by ABORT or reset, at a delay or with both images in flight,
    // then run it clean
    task automatic stop_quad(ngb_case frame_case, ngb_job_t job, int unsigned delay, bit in_flight,
                             bit use_reset, string what);
      bit reached;
      bit found;
      int unsigned start;
      bit [31:0] status;
      env.arm_job(frame_case, job);
      env.write_job(job);
      env.write(REG_IRQ_ENABLE, 32'hF);
      env.write(REG_CTRL, CMD_START);
      env.wait_phase(PHASE_PASS3, env.job_bound(job), reached);
      if (!reached) log.fail($sformatf("%s: pass 3 not seen in STATUS", what));
      start = log.cycle;
      while (log.cycle - start < delay && vif.irq !== 1'b1) env.wait_cycles(1);
      if (in_flight) wait_both_in_flight(job, what, found);
      log.note($sformatf(
               "%s: stop now, %0d write bursts in flight, %0d bytes written",
               what,
               env.writer.outstanding,
               env.writer.written_bytes()
               ));
      if (use_reset) begin
        reset_scrambled(log.between(4, 12));
        env.expect_read(REG_STATUS, 0, {what, ": STATUS after reset"});
        env.expect_read(REG_MODE, 0, {what, ": MODE after reset"});
        env.expect_read(REG_KVALID, 0, {what, ": KVALID after reset"});
        void'(env.board.compare(job, 1'b1, env.writer, what));
        env.load_kernels(job, env.board.kernels);
        env.load_odd_kernels(job, env.board.odd_kernels);
      end else begin
        env.write(REG_CTRL, CMD_ABORT);
        // Allow 4 cycles from the accepting edge for the abort to reach the masters
        env.writer.stop_cycle = log.cycle + 4;
        env.reader.stop_cycle = log.cycle + 4;
        env.wait_irq(env.job_bound(job), what);
        env.read(REG_IRQ_STATUS, status);
        env.write(REG_IRQ_STATUS, status);
        if (status != IRQ_ABORTED)
          log.fail($sformatf("%s: IRQ_STATUS 0x%0h, expected ABORTED", what, status));
        env.check_partial(job, what);
        env.expect_read(REG_ERR_CAUSE, 0, {what, ": ERR_CAUSE"});
        env.expect_read(REG_STATUS, 0, {what, ": STATUS"}, STATUS_BUSY | 32'hF0);
      end
      log.note($sformatf("%s: %0d bytes written before the stop", what, env.writer.written_bytes()
               ));
      quad_mode_job(frame_case, job, {"clean job after ", what});
    endtask

    // ABORT or reset in a quad pass 3 of both filter modes
    task automatic test_quad_stops(bit use_reset);
      ngb_case frame_case = env.load_case("bandsfb_256x128");
      string action = use_reset ? "reset" : "abort";
      int unsigned delays[$];
      if (use_reset) delays = '{0, 700};
      else delays = '{0, 17, 300, 2500};
      env.cycle_limit = 20_000_000;
      for (int blend = 0; blend < 2; blend++) begin
        ngb_job_t job = quad_job(frame_case, blend);
        bit [31:0] pass3;
        if (blend == 0) env.bring_up_quad(job);
        env.backpressure(1);
        env.writer.latency_min = 10;
        env.writer.latency_max = 40;
        quad_mode_job(frame_case, job, "job to measure pass 3");
        env.read(REG_CYCLES + 4 * 6, pass3);
        foreach (delays[i])
        stop_quad(frame_case, job, delays[i], 1'b0, use_reset, $sformatf(
                  "%s %0d cycles into %s pass 3", action, delays[i], quad_name(job)));
        stop_quad(frame_case, job, 0, 1'b1, use_reset, $sformatf(
                  "%s with both images in flight early in %s pass 3", action, quad_name(job)));
        stop_quad(frame_case, job, pass3 / 2, 1'b1, use_reset, $sformatf(
                  "%s with both images in flight at half of %s pass 3", action, quad_name(job)));
      end
    endtask

    // Fail one beat of the odd image, then one of the image, with both images in flight
    task automatic test_quad_write_error(bit [1:0] resp);
      ngb_case frame_case = env.load_case("mixed_256x400");
      string   name = resp == AXI_RESP_SLVERR ? "SLVERR" : "DECERR";
      env.cycle_limit = 20_000_000;
      for (int i = 0; i < 4; i++) begin
        ngb_job_t job = quad_job(frame_case, i >= 2);
        bit odd_beat = i % 2 == 0;
        bit [31:0] base = odd_beat ? job.odd_base : job.image_base;
        bit [31:0] address = base + job.width * (96 + 40 * i) + 8 * (3 + 7 * i);
        string what = $sformatf(
            "%s on a beat of the %s of a %s job",
            name,
            odd_beat ? string'("odd image") : string'("image"),
            quad_name(
                job
            )
        );
        int unsigned image;
        int unsigned odd;
        bit seen = 1'b0;
        if (i == 0) env.bring_up_quad(job);
        env.backpressure(1);
        env.writer.latency_min = 10;
        env.writer.latency_max = 40;
        env.writer.error_ranges.push_back(beat_error(address, resp));
        // Hold the failing response until a burst of the other image is in flight. Blend quad
        // bursts are too sparse for the two images to overlap by themselves.
        env.writer.error_hold_limit = FLIGHT_WAIT;
        env.writer.error_hold_edges = 0;
        log.note($sformatf("%s at 0x%08h", what, address));
        env.prepare_job(frame_case, job);
        env.write(REG_IRQ_ENABLE, 32'hF);
        env.write(REG_CTRL, CMD_START);
        // Note the bursts of each image in flight when the failing response is taken
        while (vif.irq !== 1'b1 && log.cycle < env.cycle_limit) begin
          if (!seen && env.writer.error_responses > 0) begin
            flight(job, image, odd);
            seen = 1'b1;
            log.note($sformatf(
                     "%s: response held %0d edges, taken with %0d image and %0d odd image bursts still in flight",
                     what,
                     env.writer.error_hold_edges,
                     image,
                     odd
                     ));
            if ((odd_beat ? image : odd) == 0)
              log.fail($sformatf("%s: no burst of the other image was in flight at the error", what
                       ));
          end
          env.wait_cycles(1);
        end
        env.expect_irq_status(IRQ_ERROR, what);
        check_write_error(job, what);
        env.writer.error_hold_limit = 0;
        quad_mode_job(frame_case, job, {"job after ", what});
      end
    endtask

    //-------------------------------------------------------------------------
    // Mode sequences
    //-------------------------------------------------------------------------
    // QUAD, plain, QUAD, then QUAD, blend, blend QUAD, back to back with the same kernels
    task automatic test_quad_modes();
      ngb_case frame_case = env.load_case("blend_aba_256x64");
      ngb_job_t job = env.default_job(frame_case.width, frame_case.height);
      bit blends[6] = '{1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b1};
      bit quads[6] = '{1'b1, 1'b0, 1'b1, 1'b1, 1'b0, 1'b1};
      env.bring_up_quad(job);
      env.backpressure(1);

      // Check the MODE field
      env.write(REG_MODE, 32'hFFFF_FFFF);
      env.expect_read(REG_MODE, MODE_BLEND | MODE_QUAD | MODE_THIN, "MODE after writing all ones");
      env.write(REG_MODE, 0);
      env.expect_read(REG_MODE, 0, "MODE after writing zero");

      foreach (blends[i]) begin
        job.blend = blends[i];
        job.quad = quads[i];
        // Move the odd image between quad jobs, so a stale base would show
        job.odd_base = 32'h000C_0F58 + 32'h0004_0000 * i;
        quad_mode_job(frame_case, job, $sformatf(
                      "job %0d of QUAD, plain, QUAD, QUAD, blend, blend QUAD", i + 1));
      end
    endtask

    //-------------------------------------------------------------------------
    // Budgets
    //-------------------------------------------------------------------------
    // Pass-3 cycles of the quad formula over every strip, from the map the job wrote
    function longint unsigned quad_formula(ngb_job_t job, output int unsigned histogram[5]);
      bit [31:0] map[MAX_BLOCKS];
      int block_width = job.width / BLOCK_SIZE;
      int block_height = job.height / BLOCK_SIZE;
      longint unsigned total = 0;
      histogram = '{default: 0};
      read_map(job, map);
      for (int strip = 0; strip < job.height / 2; strip++) begin
        int row = 2 * strip;
        total += STRIP_OVERHEAD;
        for (int x = 0; x < job.width; x++) begin
          int unsigned count = 1;
          bit foreground = map[(row/BLOCK_SIZE)*block_width+x/BLOCK_SIZE][7];
          if (job.blend)
            count = step_kernels(
                map, block_width, block_height, row / BLOCK_SIZE, (row % BLOCK_SIZE) >= 8, x
            );
          if (!foreground) begin
            histogram[0]++;
            total += BACKGROUND_STEP;
          end else begin
            histogram[count]++;
            total += QUAD_STEP * count;
          end
        end
      end
      return total;
    endfunction

    // A QUAD-clear plain job for the pre-pass overhead, then the quad job, write channel ready
    task automatic test_quad_budget(string name, bit blend);
      ngb_case frame_case = env.load_case(name);
      ngb_job_t job = env.default_job(frame_case.width, frame_case.height);
      bit [31:0] plain[8];
      bit [31:0] quad[8];
      bit [31:0] quad_tree;
      bit [31:0] quad_norm;
      bit [31:0] quad_waits;
      int unsigned histogram[5];
      longint plain_formula;
      longint overhead;
      longint bare;
      longint expected;
      real deviation;
      real bare_deviation;
      env.cycle_limit = 12_000_000;
      env.bring_up_quad(job);
      env.backpressure(0);

      // Measure the pre-pass overhead in plain mode
      quad_mode_job(frame_case, job, name);
      read_counters(plain);
      plain_formula = longint'(job.height / 2) * (2 * job.width + STRIP_OVERHEAD);
      overhead = longint'(plain[6]) - plain_formula;

      // Measure the quad job
      job.blend = blend;
      job.quad = 1'b1;
      quad_mode_job(frame_case, job, name);
      read_job_figures(quad, quad_tree, quad_norm, quad_waits);
      if (!blend && quad_waits != 0)
        log.fail($sformatf("LOAD_WAITS is %0d in plain quad mode", quad_waits));

      // Compare pass 3 with the formula, the plain pre-pass overhead added
      bare = longint'(quad_formula(job, histogram));
      expected = bare + overhead;
      deviation = expected == 0 ? 1.0 : (real'(quad[6]) - real'(expected)) / real'(expected);
      bare_deviation = bare == 0 ? 1.0 : (real'(quad[6]) - real'(bare)) / real'(bare);
      log.note($sformatf(
               "%s: background column steps %0d, foreground column steps with K 1, 2, 3, 4: %0d, %0d, %0d, %0d",
               name,
               histogram[0],
               histogram[1],
               histogram[2],
               histogram[3],
               histogram[4]
               ));
      log.note($sformatf(
               "%s: plain pass 3 %0d cycles, its formula %0d, pre-pass overhead %0d",
               name,
               plain[6],
               plain_formula,
               overhead
               ));
      log.note($sformatf(
               "quad budget %s: %s pass 3 %0d cycles, formula %0d plus overhead %0d is %0d (%s%%, limit 2%%), bare formula %s%%; job %0d, job minus fill %0d; LOAD_WAITS %0d; tree enables %0d (%0.1f%%); normalization enables %0d (%0.1f%%)",
               name,
               quad_name(
                   job
               ),
               quad[6],
               bare,
               overhead,
               expected,
               signed_percent(
                   deviation
               ),
               signed_percent(
                   bare_deviation
               ),
               quad[0],
               quad[0] - quad[1],
               quad_waits,
               quad_tree,
               quad[6] == 0 ? 0.0 : 100.0 * quad_tree / quad[6],
               quad_norm,
               quad[6] == 0 ? 0.0 : 100.0 * quad_norm / quad[6]
               ));
      if (plain[6] == 0 || quad[6] == 0) log.fail("pass 3 cycle counter is zero");
      if (deviation > BUDGET_TOLERANCE || deviation < -BUDGET_TOLERANCE)
        log.fail($sformatf(
                 "%s: %s pass 3 is %0d cycles, %s%% off the formula's %0d",
                 name,
                 quad_name(
                     job
                 ),
                 quad[6],
                 signed_percent(
                     deviation
                 ),
                 expected
                 ));
    endtask

    // Blend jobs on rows that start with six background blocks, QUAD clear then set
    task automatic test_quad_lead();
      ngb_case  frame_case = env.load_case("quad_lead_256x128");
      ngb_job_t job = quad_job(frame_case, 1'b1);
      env.bring_up_quad(job);
      env.backpressure(0);
      for (int quad = 0; quad < 2; quad++) begin
        bit [31:0] waits;
        bit [31:0] pass3;
        job.quad = quad;
        quad_mode_job(frame_case, job, "six background blocks after a foreground row");
        env.read(REG_LOAD_WAITS, waits);
        env.read(REG_CYCLES + 4 * 6, pass3);
        log.note($sformatf(
                 "lead %s: pass 3 %0d cycles, LOAD_WAITS %0d, limit 0", quad_name(job), pass3, waits
                 ));
        if (waits != 0)
          log.fail($sformatf("%s mode: LOAD_WAITS %0d, expected 0", quad_name(job), waits));
      end
    endtask

  endclass

endpackage
