// Ningbo-GFB blend-mode tests
package ngb_tb_blend_tests_pkg;
  import ngb_pkg::*;
  import ngb_tb_pkg::*;
  import ngb_tb_tests_pkg::*;

  class ngb_blend_tests extends ngb_tests;
    // Cycles of a strip outside its column steps, and the pass-3 tolerance of the blend budget
    localparam int STRIP_OVERHEAD = 28;
    localparam real BUDGET_TOLERANCE = 0.02;

    function new(virtual ngb_tb_if vif);
      super.new(vif);
    endfunction

    // Tests of this class
    static function bit owns(string name);
      return (name.len() > 6 && name.substr(0, 5) == "blend_") ||
          (name.len() > 13 && name.substr(0, 12) == "stream_blend_");
    endfunction

    // Dispatch on +TEST
    task automatic run();
      fork
        env.run_clock();
      join_none
      log.note($sformatf("test %s, seed %0d", test_name, seed));
      if (!env.board.load_kernels({env.case_directory, "/kernels.hex"})) env.finish();
      env.cycle_limit = 8_000_000;
      case (test_name)
        "blend_job_64x64", "stream_blend_job_64x64": blend_data_job("mixed_64x64", 1, 0);
        "blend_job_80x80": blend_data_job("mixed_80x80", 1, 0);
        "blend_job_256x400", "stream_blend_job_256x400": blend_data_job("mixed_256x400", 1, 0);
        "blend_corners": begin
          blend_data_job("corners_64x64", 1, 0);
          blend_data_job("corners_128x112", 1, 0);
        end
        "blend_edges": begin
          blend_data_job("edges_checker_64x64", 0, 0);
          blend_data_job("cover_edges_64x64", 0, 0);
        end
        "blend_kernels": begin
          blend_data_job("blend_kedges_256x128", 0, 0);
          blend_data_job("blend_kedges_256x128", 2, 0);
          blend_data_job("blend_aba_256x64", 1, 0);
          blend_data_job("blend_transform_256x64", 1, 0);
        end
        "blend_abort": test_blend_stops(1'b0);
        "blend_reset": test_blend_stops(1'b1);
        "blend_slverr": test_blend_write_error();
        "blend_modes": test_blend_modes();
        "blend_reload": test_blend_reload();
        "blend_load_abort": test_blend_load_abort();
        "blend_budget_256x400": test_blend_budget("allfg_256x400");
        "blend_budget_whorl": test_blend_budget("whorl_256x400");
        default: begin
          if (test_name.len() > 12 && test_name.substr(0, 11) == "blend_print_")
            blend_data_job(test_name.substr(12, test_name.len() - 1), 2, 1);
          else log.fail($sformatf("unknown blend test '%s'", test_name));
        end
      endcase
      env.wait_cycles(10);
      env.finish();
    endtask

    //-------------------------------------------------------------------------
    // Helpers
    //-------------------------------------------------------------------------
    function ngb_job_t blend_job(ngb_case frame_case);
      ngb_job_t job = env.default_job(frame_case.width, frame_case.height);
      job.blend = 1'b1;
      return job;
    endfunction

    function string signed_percent(real fraction);
      return $sformatf("%s%0.2f", fraction < 0.0 ? "-" : "+",
                       100.0 * (fraction < 0.0 ? -fraction : fraction));
    endfunction

    function string mode_name(ngb_job_t job);
      return job.blend ? "blend" : "plain";
    endfunction

    // Print the pass-3 figures of the last job
    task automatic note_blend(string what);
      bit [31:0] pass3;
      bit [31:0] waits;
      env.read(REG_CYCLES + 4 * 6, pass3);
      env.read(REG_LOAD_WAITS, waits);
      log.note($sformatf("%s: pass 3 took %0d cycles, LOAD_WAITS %0d", what, pass3, waits));
    endtask

    // Run a job in either mode on a case, bit exact, and check MODE reads back
    task automatic mode_job(ngb_case frame_case, ngb_job_t job, string what);
      env.job_on_case(frame_case, job, $sformatf("%s, %s mode", what, mode_name(job)));
      env.expect_read(REG_MODE, 32'(job.blend), {what, ": MODE after the job"});
      note_blend($sformatf("%s, %s mode", what, mode_name(job)));
    endtask

    // One blend job on a case, its dumps kept for the accuracy check if asked
    task automatic blend_data_job(string name, int unsigned level, bit dump);
      ngb_case  frame_case = env.load_case(name);
      ngb_job_t job = blend_job(frame_case);
      env.backpressure(level);
      if (env.reset_edges == 0) env.bring_up(job);
      mode_job(frame_case, job, $sformatf("%s, backpressure %0d", name, level));
      if (dump && dump_directory != "") env.board.dump(job, dump_directory);
    endtask

    // Kernel of a block record as (canonical kernel, transform), background as -1
    function int kernel_key(bit [31:0] record);
      int orientation = record[3:0];
      int frequency = record[6:4];
      if (!record[7]) return -1;
      if (orientation <= 4) return 8 * (8 * orientation + frequency);
      if (orientation <= 8) return 8 * (8 * (8 - orientation) + frequency) + 1;
      if (orientation <= 12) return 8 * (8 * (orientation - 8) + frequency) + 2;
      return 8 * (8 * (16 - orientation) + frequency) + 3;
    endfunction

    // Distinct kernels of the column step of pixel rows in block row br, column x
    function int unsigned step_kernels(const ref bit [31:0] map[MAX_BLOCKS], input int block_width,
                                       input int block_height, input int br, input bit bottom,
                                       input int x);
      int bc = x / BLOCK_SIZE;
      int keys[4];
      int rows[4];
      int cols[4];
      int unsigned count = 0;
      int own = kernel_key(map[br*block_width+bc]);
      if (own < 0) return 1;
      rows = '{br, br, bottom ? br + 1 : br - 1, bottom ? br + 1 : br - 1};
      cols = '{
          bc,
          (x % BLOCK_SIZE) < 8 ? bc - 1 : bc + 1,
          bc,
          (x % BLOCK_SIZE) < 8 ? bc - 1 : bc + 1
      };
      for (int j = 0; j < 4; j++) begin
        keys[j] = own;
        if (rows[j] >= 0 && rows[j] < block_height && cols[j] >= 0 && cols[j] < block_width) begin
          int key = kernel_key(map[rows[j]*block_width+cols[j]]);
          if (key >= 0) keys[j] = key;
        end
      end
      for (int j = 0; j < 4; j++) begin
        bit seen = 1'b0;
        for (int i = 0; i < j; i++) if (keys[i] == keys[j]) seen = 1'b1;
        if (!seen) count++;
      end
      return count;
    endfunction

    // Read the map a job wrote
    function void read_map(ngb_job_t job, output bit [31:0] map[MAX_BLOCKS]);
      int blocks = (job.width / BLOCK_SIZE) * (job.height / BLOCK_SIZE);
      for (int b = 0; b < blocks; b++)
      for (int i = 0; i < 4; i++) map[b][8*i+:8] = env.memory.read_byte(job.map_base + 4 * b + i);
    endfunction

    // Pass-3 cycles of the blend formula over every strip, from the map the job wrote
    function longint unsigned blend_formula(ngb_job_t job, output int unsigned histogram[5]);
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
          int unsigned count = step_kernels(
              map, block_width, block_height, row / BLOCK_SIZE, (row % BLOCK_SIZE) >= 8, x
          );
          histogram[count]++;
          total += 2 * count;
        end
      end
      return total;
    endfunction

    //-------------------------------------------------------------------------
    // Budget
    //-------------------------------------------------------------------------
    // Read the cycle counters, the enable counters and LOAD_WAITS of the last job
    task automatic read_job_figures(output bit [31:0] cycles[8], output bit [31:0] tree,
                                    output bit [31:0] norm, output bit [31:0] waits);
      read_counters(cycles);
      env.read(REG_TREE_ENABLES, tree);
      env.read(REG_NORM_ENABLES, norm);
      env.read(REG_LOAD_WAITS, waits);
    endtask

    // Plain job, then blend job, on one print with the write channel always ready
    task automatic test_blend_budget(string name);
      ngb_case frame_case = env.load_case(name);
      ngb_job_t job = env.default_job(frame_case.width, frame_case.height);
      bit [31:0] plain[8];
      bit [31:0] blend[8];
      bit [31:0] plain_tree;
      bit [31:0] plain_norm;
      bit [31:0] plain_waits;
      bit [31:0] blend_tree;
      bit [31:0] blend_norm;
      bit [31:0] blend_waits;
      int unsigned histogram[5];
      longint plain_formula;
      longint overhead;
      longint expected;
      real deviation;
      env.cycle_limit = 12_000_000;
      env.bring_up(job);
      env.backpressure(0);

      // Measure plain mode
      mode_job(frame_case, job, name);
      read_job_figures(plain, plain_tree, plain_norm, plain_waits);
      if (plain_waits != 0) log.fail($sformatf("LOAD_WAITS is %0d in plain mode", plain_waits));

      // Measure blend mode
      job.blend = 1'b1;
      mode_job(frame_case, job, name);
      read_job_figures(blend, blend_tree, blend_norm, blend_waits);

      // Compare pass 3 with the formula, the plain pre-pass overhead added
      plain_formula = longint'(job.height / 2) * (2 * job.width + STRIP_OVERHEAD);
      overhead = longint'(plain[6]) - plain_formula;
      expected = longint'(blend_formula(job, histogram)) + overhead;
      deviation = expected == 0 ? 1.0 : (real'(blend[6]) - real'(expected)) / real'(expected);
      log.note($sformatf(
               "%s: column steps with K 1, 2, 3, 4: %0d, %0d, %0d, %0d",
               name,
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
               "blend budget %s: pass 3 %0d cycles, formula %0d (%s%%, limit 2%%), plain pass 3 %0d; job minus fill %0d blend, %0d plain; LOAD_WAITS %0d blend, %0d plain; tree enables %0d (%0.1f%%) blend, %0d (%0.1f%%) plain; normalization enables %0d (%0.1f%%) blend, %0d (%0.1f%%) plain",
               name,
               blend[6],
               expected,
               signed_percent(
                   deviation
               ),
               plain[6],
               blend[0] - blend[1],
               plain[0] - plain[1],
               blend_waits,
               plain_waits,
               blend_tree,
               blend[6] == 0 ? 0.0 : 100.0 * blend_tree / blend[6],
               plain_tree,
               plain[6] == 0 ? 0.0 : 100.0 * plain_tree / plain[6],
               blend_norm,
               blend[6] == 0 ? 0.0 : 100.0 * blend_norm / blend[6],
               plain_norm,
               plain[6] == 0 ? 0.0 : 100.0 * plain_norm / plain[6]
               ));
      if (plain[6] == 0 || blend[6] == 0) log.fail("pass 3 cycle counter is zero");
      if (deviation > BUDGET_TOLERANCE || deviation < -BUDGET_TOLERANCE)
        log.fail($sformatf(
                 "%s: blend pass 3 is %0d cycles, %s%% off the formula's %0d",
                 name,
                 blend[6],
                 signed_percent(
                     deviation
                 ),
                 expected
                 ));
    endtask

    //-------------------------------------------------------------------------
    // Errors
    //-------------------------------------------------------------------------
    // ABORT or reset in a blended pass 3, each followed by a clean blend job
    task automatic test_blend_stops(bit use_reset);
      ngb_case frame_case = env.load_case("blend_kedges_256x128");
      ngb_job_t job = blend_job(frame_case);
      string action = use_reset ? "reset" : "abort";
      int unsigned delays[$];
      bit [31:0] pass3;
      if (use_reset) delays = '{0, 700};
      else delays = '{0, 17, 300, 2500};
      env.bring_up(job);
      env.backpressure(1);

      // Check the reset value of MODE
      if (use_reset) begin
        env.write(REG_MODE, 1);
        env.reset(4);
        env.expect_read(REG_MODE, 0, "MODE after reset");
        env.load_kernels(job, env.board.kernels);
      end

      mode_job(frame_case, job, "job to measure pass 3");
      env.read(REG_CYCLES + 4 * 6, pass3);
      foreach (delays[i])
        stop_in_pass3(frame_case, job, delays[i], 1'b0, use_reset, 1'b0, $sformatf(
                      "%s %0d cycles into blended pass 3", action, delays[i]));
      stop_in_pass3(frame_case, job, 2, 1'b1, use_reset, 1'b0, $sformatf(
                    "%s 2 cycles after the first write of blended pass 3", action));
      stop_in_pass3(frame_case, job, pass3 / 2, 1'b0, use_reset, 1'b1, $sformatf(
                    "%s at 50%% of blended pass 3", action));
    endtask

    // SLVERR on an image write of a blend job, then a clean blend job
    task automatic test_blend_write_error();
      ngb_case  frame_case = env.load_case("mixed_64x64");
      ngb_job_t job = blend_job(frame_case);
      inject_write_error(frame_case, job, AXI_RESP_SLVERR, "SLVERR in blended pass 3");
      mode_job(frame_case, job, "job after the write error");
    endtask

    // ABORT early in blended pass 3, while the first coefficient files load, then a blend job
    task automatic test_blend_load_abort();
      ngb_case frame_case = env.load_case("mixed_64x64");
      ngb_job_t job = blend_job(frame_case);
      int unsigned delays[6] = '{0, 3, 8, 16, 40, 150};
      env.bring_up(job);
      env.backpressure(0);
      mode_job(frame_case, job, "job to predict");
      foreach (delays[i])
        stop_in_pass3(frame_case, job, delays[i], 1'b0, 1'b0, 1'b0, $sformatf(
                      "abort %0d cycles into blended pass 3", delays[i]));
    endtask

    //-------------------------------------------------------------------------
    // Mode changes and kernel reload
    //-------------------------------------------------------------------------
    // Plain and blend jobs back to back with the same kernels, MODE written during a job
    task automatic test_blend_modes();
      ngb_case frame_case = env.load_case("blend_aba_256x64");
      ngb_job_t job = env.default_job(frame_case.width, frame_case.height);
      bit modes[4] = '{1'b0, 1'b1, 1'b0, 1'b1};
      env.bring_up(job);
      env.backpressure(1);

      // Check the MODE field
      env.write(REG_MODE, 32'hFFFF_FFFF);
      env.expect_read(REG_MODE, MODE_BLEND | MODE_QUAD | MODE_THIN, "MODE after writing all ones");
      env.write(REG_MODE, 0);
      env.expect_read(REG_MODE, 0, "MODE after writing zero");

      foreach (modes[i]) begin
        job.blend = modes[i];
        mode_job(frame_case, job, $sformatf("job %0d of plain, blend, plain, blend", i + 1));
      end

      // Flip MODE after START in each mode, the job keeps its shadow copy
      for (int i = 0; i < 2; i++) begin
        string what;
        job.blend = i == 0;
        what = $sformatf("%s job with MODE flipped after START", mode_name(job));
        log.note(what);
        env.start_job(frame_case, job);
        env.write(REG_MODE, 32'(!job.blend));
        env.wait_irq(env.job_bound(job), what);
        env.expect_irq_status(IRQ_DONE, what);
        env.check_done(job, what);
        env.expect_read(REG_MODE, 32'(!job.blend), {what, ": MODE"});
        env.mode_written = 1'b1;
      end
    endtask

    // Blend, kernel reload, blend with the same first kernel, then back
    task automatic test_blend_reload();
      ngb_case frame_case = env.load_case("blend_aba_256x64");
      ngb_job_t job = blend_job(frame_case);
      byte unsigned first[KERNEL_BYTES];
      byte unsigned second[KERNEL_BYTES];
      env.bring_up(job);
      env.backpressure(1);
      first = env.board.kernels;
      mode_job(frame_case, job, "blend job with the first kernel set");

      // Negate every coefficient for the second set
      for (int word = 0; word < KERNEL_BYTES / 16; word++) begin
        bit [127:0] bits;
        for (int i = 0; i < 16; i++) bits[8*i+:8] = first[16*word+i];
        for (int c = 0; c < 12; c++) begin
          logic signed [9:0] value = bits[10*c+:10];
          bits[10*c+:10] = value == -512 ? 10'sd511 : -value;
        end
        for (int i = 0; i < 16; i++) second[16*word+i] = bits[8*i+:8];
      end
      env.board.kernels = second;
      log.note("reload with every coefficient negated");
      env.load_kernels(job, second);
      mode_job(frame_case, job, "blend job with the second kernel set");
      env.board.kernels = first;
      log.note("reload the first kernel set");
      env.load_kernels(job, first);
      mode_job(frame_case, job, "blend job with the first kernel set again");
    endtask

  endclass

endpackage
