// Ningbo-GFB top-level tests
package ngb_tb_tests_pkg;
  import ngb_pkg::*;
  import ngb_tb_pkg::*;
  import ngb_tb_random_pkg::*;
  import ngb_tb_random_blend_pkg::*;
  import ngb_tb_cover_tests_pkg::*;

  class ngb_tests;
    // Phases of a running job, in order
    localparam phase_e JOB_PHASES[7] = '{
        PHASE_FILL,
        PHASE_PASS1,
        PHASE_FIELD,
        PHASE_PASS2,
        PHASE_FILLIN,
        PHASE_PASS3,
        PHASE_DRAIN
    };

    virtual ngb_tb_if vif;
    ngb_env env;
    ngb_log log;
    string test_name;
    string dump_directory;
    int unsigned seed;

    function new(virtual ngb_tb_if vif);
      string case_directory;
      this.vif = vif;
      if (!$value$plusargs("TEST=%s", test_name)) test_name = "";
      if (!$value$plusargs("CASES=%s", case_directory)) case_directory = "dv/tests/cases";
      if (!$value$plusargs("DUMP=%s", dump_directory)) dump_directory = "";
      if (!$value$plusargs("SEED=%d", seed)) seed = 1;
      env = new(vif, seed, case_directory);
      log = env.log;
    endfunction

    // Dispatch on +TEST
    task automatic run();
      fork
        env.run_clock();
      join_none
      log.note($sformatf("test %s, seed %0d", test_name, seed));
      if (!env.board.load_kernels({env.case_directory, "/kernels.hex"})) env.finish();
      case (test_name)
        "regs_reset": test_regs_reset();
        "shadow": test_shadow();
        "config_errors": test_config_errors();
        "kernel_load": test_kernel_load();
        "kernel_load_error": test_kernel_load_error();
        "kernel_load_after_job": test_kernel_load_after_job();
        "fill_read_error": test_fill_read_error();
        "abort_phases": test_abort_phases();
        "reset_mid_job": test_reset_mid_job();
        "random_init": test_random_init();
        "start_busy": test_start_busy();
        "qchannel": test_qchannel();
        "job_64x64": test_data_job("mixed_64x64", 1, 0);
        "job_80x80": test_data_job("mixed_80x80", 1, 0);
        "job_256x400": test_data_job("mixed_256x400", 1, 0);
        "corners": begin
          test_data_job("corners_64x64", 1, 0);
          test_data_job("corners_128x112", 1, 0);
        end
        "edges": begin
          env.backpressure(0);
          test_data_job("edges_checker_64x64", 0, 0);
          test_data_job("staircase_128x128", 0, 0);
        end
        "kernel_reload": test_kernel_reload();
        "write_slverr": test_write_error(AXI_RESP_SLVERR);
        "write_decerr": test_write_error(AXI_RESP_DECERR);
        "abort_writes": test_abort_writes();
        "budget_256x400": test_budget();
        "gating_partial": test_gating("partial_256x400");
        "gating_split": test_gating("split_256x400");
        "pass3_shapes", "stream_pass3_shapes": test_pass3_shapes();
        "pass3_abort", "stream_pass3_abort": test_pass3_stops(1'b0);
        "pass3_reset", "stream_pass3_reset": test_pass3_stops(1'b1);
        "protocol_early_fill": test_read_protocol(1'b0, READ_FAULT_EARLY_LAST);
        "protocol_missing_fill": test_read_protocol(1'b0, READ_FAULT_MISSING_LAST);
        "protocol_stray_fill": test_read_protocol(1'b0, READ_FAULT_STRAY_BEAT);
        "protocol_early_kload": test_read_protocol(1'b1, READ_FAULT_EARLY_LAST);
        "protocol_missing_kload": test_read_protocol(1'b1, READ_FAULT_MISSING_LAST);
        "protocol_stray_kload": test_read_protocol(1'b1, READ_FAULT_STRAY_BEAT);
        "reset_ports", "stream_reset_ports": test_reset_ports();
        "stream_job": test_stream_job();
        "stream_before_tuser": test_stream_before_tuser();
        "stream_tlast_missing": test_stream_malformed("tlast_missing");
        "stream_tlast_early": test_stream_malformed("tlast_early");
        "stream_tuser_mid": test_stream_malformed("tuser_mid");
        "window_busy": test_window_busy();
        "window_idle": test_window_idle();
        "random_jobs", "random_jobs_stream", "random_frames_stream", "random_errors",
            "random_errors_stream", "random_seeds", "pass3_stalls", "stream_pass3_stalls":
        run_random();
        "random_blend": begin
          ngb_random_blend_tests random_blend_tests = new(vif, env);
          random_blend_tests.test_random_blend(10);
        end
        "random_blend_stream": begin
          ngb_random_blend_tests random_blend_tests = new(vif, env);
          random_blend_tests.test_random_blend(7);
        end
        default: begin
          string name;
          if (test_name.len() > 6 && test_name.substr(0, 5) == "print_") begin
            name = test_name.substr(6, test_name.len() - 1);
            test_print(name);
          end else if (test_name.len() > 6 && test_name.substr(0, 5) == "cover_") begin
            run_cover();
          end else begin
            log.fail($sformatf("unknown test '%s'", test_name));
          end
        end
      endcase
      env.wait_cycles(10);
      env.finish();
    endtask

    // Random tests, in their own class
    task automatic run_random();
      ngb_random_tests random_tests = new(vif, env);
      case (test_name)
        "random_jobs": random_tests.test_random_jobs(12);
        "random_jobs_stream": random_tests.test_random_jobs(6);
        "random_errors": random_tests.test_random_errors(14);
        "random_frames_stream": random_tests.test_random_frames_stream(6);
        "random_errors_stream": random_tests.test_random_errors(8);
        "pass3_stalls": random_tests.test_pass3_stalls(8);
        "stream_pass3_stalls": random_tests.test_pass3_stalls(5);
        default: random_tests.test_random_seeds();
      endcase
    endtask

    // Coverage tests, in their own class
    task automatic run_cover();
      ngb_cover_tests cover_tests = new(vif, env);
      cover_tests.run(test_name);
    endtask

    task automatic test_data_job(string name, int unsigned level, bit dump);
      ngb_case  frame_case = env.load_case(name);
      ngb_job_t job = env.default_job(frame_case.width, frame_case.height);
      env.backpressure(level);
      if (env.reset_edges == 0) env.bring_up(job);
      env.job_on_case(frame_case, job, name);
      if (dump && dump_directory != "") env.board.dump(job, dump_directory);
    endtask

    task automatic test_print(string name);
      test_data_job(name, 2, 1);
    endtask

    // Read a counter block into an array
    task automatic read_counters(output bit [31:0] cycles[8]);
      for (int i = 0; i < 8; i++) env.read(REG_CYCLES + 4 * i, cycles[i]);
    endtask

    //-------------------------------------------------------------------------
    // Registers
    //-------------------------------------------------------------------------
    task automatic test_regs_reset();
      typedef struct {
        bit [13:0] address;
        bit [31:0] mask;
        string name;
      } field_t;
      field_t fields[$];
      bit [13:0] unmapped[9] = '{
          14'h074,
          14'h07C,
          14'h0A8,
          14'h0BC,
          14'h0F4,
          14'h100,
          14'h1FFC,
          14'h3900,
          14'h3FFC
      };
      bit [31:0] data;
      bit error;

      env.reset(8);
      log.note("reset values");
      env.expect_read(REG_ID, ID_VALUE, "ID");
      env.expect_read(REG_ID | 14'h3, ID_VALUE, "ID with address bits 1:0 set");
      for (int a = 14'h004; a <= 14'h054; a += 4) env.expect_read(a, 0, "reset value");
      for (int a = 14'h080; a <= 14'h09C; a += 4) env.expect_read(a, 0, "cycle counter reset");
      env.expect_read(REG_LOAD_WAITS, 0, "load-wait counter reset");
      for (int a = 14'h0C0; a <= 14'h0EC; a += 4) env.expect_read(a, 0, "enable counter reset");

      log.note("read-write fields");
      fields.push_back('{REG_IRQ_ENABLE, 32'h0000_000F, "IRQ_ENABLE"});
      fields.push_back('{REG_WIDTH, 32'h0000_01FF, "WIDTH"});
      fields.push_back('{REG_HEIGHT, 32'h0000_01FF, "HEIGHT"});
      fields.push_back('{REG_VAR_THRESHOLD, 32'h0000_FFFF, "VAR_THRESHOLD"});
      fields.push_back('{REG_COH_THRESHOLD, 32'h0000_00FF, "COH_THRESHOLD"});
      fields.push_back('{REG_TARGET_DEV, 32'h0000_00FF, "TARGET_DEV"});
      fields.push_back('{REG_DEFAULT_FREQ, 32'h0000_0007, "DEFAULT_FREQ"});
      fields.push_back('{REG_OUT_SHIFT, 32'h0000_001F, "OUT_SHIFT"});
      fields.push_back('{REG_OUT_OFFSET, 32'h0000_00FF, "OUT_OFFSET"});
      fields.push_back('{REG_FILL_VALUE, 32'h0000_00FF, "FILL_VALUE"});
      fields.push_back('{REG_FRAME_BASE, 32'hFFFF_FFFF, "FRAME_BASE"});
      fields.push_back('{REG_IMAGE_BASE, 32'hFFFF_FFFF, "IMAGE_BASE"});
      fields.push_back('{REG_MAP_BASE, 32'hFFFF_FFFF, "MAP_BASE"});
      fields.push_back('{REG_KERNEL_BASE, 32'hFFFF_FFFF, "KERNEL_BASE"});
      fields.push_back('{REG_MODE, 32'h0000_0007, "MODE"});
      foreach (fields[i]) begin
        env.write(fields[i].address, 32'hFFFF_FFFF);
        env.expect_read(fields[i].address, fields[i].mask, {fields[i].name, " all ones"});
        env.write(fields[i].address, 32'h5A5A_A5A5);
        env.expect_read(fields[i].address, 32'h5A5A_A5A5 & fields[i].mask, {
                        fields[i].name, " pattern"});
        env.write(fields[i].address, 0);
        env.expect_read(fields[i].address, 0, {fields[i].name, " zero"});
      end

      log.note("KVALID is read-write and shows in STATUS");
      env.write(REG_KVALID, 32'hFFFF_FFFF);
      env.expect_read(REG_KVALID, KVALID_EVEN | KVALID_ODD, "KVALID set");
      env.expect_read(REG_STATUS, STATUS_KVALID | STATUS_KVALID_ODD, "STATUS.KVALID set");
      env.write(REG_KVALID, 0);
      env.expect_read(REG_KVALID, 0, "KVALID cleared");

      log.note("write strobes");
      env.write(REG_IMAGE_BASE, 32'h1122_3344);
      env.write(REG_IMAGE_BASE, 32'hAABB_CCDD, 4'b0101);
      env.expect_read(REG_IMAGE_BASE, 32'h11BB_33DD, "IMAGE_BASE after strobes 0101");
      env.write(REG_IMAGE_BASE, 32'hEEFF_0099, 4'b1000);
      env.expect_read(REG_IMAGE_BASE, 32'hEEBB_33DD, "IMAGE_BASE after strobes 1000");
      env.write(REG_IMAGE_BASE, 32'h0000_0000, 4'b0000);
      env.expect_read(REG_IMAGE_BASE, 32'hEEBB_33DD, "IMAGE_BASE after strobes 0000");
      env.write(REG_WIDTH, 32'h0000_01FF, 4'b0010);
      env.expect_read(REG_WIDTH, 32'h0000_0100, "WIDTH after strobes 0010");
      env.write(REG_WIDTH, 0);
      env.write(REG_IMAGE_BASE, 0);

      log.note("read-only registers ignore writes");
      env.write(REG_ID, 32'hFFFF_FFFF);
      env.expect_read(REG_ID, ID_VALUE, "ID after a write");
      env.write(REG_STATUS, 32'hFFFF_FFFF);
      env.expect_read(REG_STATUS, 0, "STATUS after a write");
      env.write(REG_ERR_ADDR, 32'hFFFF_FFFF);
      env.expect_read(REG_ERR_ADDR, 0, "ERR_ADDR after a write");
      env.write(REG_ERR_CAUSE, 32'hFFFF_FFFF);
      env.expect_read(REG_ERR_CAUSE, 0, "ERR_CAUSE after a write");
      for (int a = 14'h080; a <= 14'h0EC; a += 4) begin
        if (a > 14'h09C && a < 14'h0C0 && a != REG_LOAD_WAITS) continue;
        env.write(a, 32'hFFFF_FFFF);
        env.expect_read(a, 0, "counter after a write");
      end

      log.note("CTRL is write-only, commands need exactly one bit");
      env.write(REG_CTRL, 0);
      env.expect_read(REG_CTRL, 0, "CTRL reads 0");
      env.write_refused(REG_CTRL, CMD_START | CMD_ABORT, "two command bits");
      env.write_refused(REG_CTRL, CMD_START | CMD_KLOAD, "two command bits");
      env.write_refused(REG_CTRL, 32'h7, "three command bits");
      env.expect_read(REG_STATUS, 0, "STATUS after refused commands");
      env.expect_read(REG_IRQ_STATUS, 0, "IRQ_STATUS after refused commands");
      env.write(REG_CTRL, CMD_ABORT);
      env.expect_read(REG_IRQ_STATUS, 0, "ABORT with no job is ignored");

      log.note("IRQ_STATUS is write-one-to-clear and drives o_irq through IRQ_ENABLE");
      env.write(REG_WIDTH, 64);
      env.write(REG_HEIGHT, 64);
      env.write(REG_CTRL, CMD_START);
      env.wait_cycles(10);
      env.expect_read(REG_IRQ_STATUS, IRQ_ERROR, "IRQ_STATUS after a failed start");
      if (vif.irq) log.fail("o_irq high with IRQ_ENABLE clear");
      env.write(REG_IRQ_ENABLE, IRQ_DONE);
      env.wait_cycles(2);
      if (vif.irq) log.fail("o_irq high with only DONE enabled");
      env.write(REG_IRQ_ENABLE, IRQ_ERROR);
      env.wait_cycles(2);
      if (!vif.irq) log.fail("o_irq low with ERROR pending and enabled");
      env.write(REG_IRQ_STATUS, 32'hFFFF_FFFD);
      env.expect_read(REG_IRQ_STATUS, IRQ_ERROR, "IRQ_STATUS after writing 0 to ERROR");
      env.write(REG_IRQ_STATUS, IRQ_ERROR);
      env.expect_read(REG_IRQ_STATUS, 0, "IRQ_STATUS after writing 1 to ERROR");
      env.wait_cycles(2);
      if (vif.irq) log.fail("o_irq high after IRQ_STATUS was cleared");
      env.write(REG_ERR_CAUSE, 0);
      env.expect_read(REG_ERR_CAUSE, 0, "ERR_CAUSE cleared");
      env.write(REG_IRQ_ENABLE, 0);
      env.write(REG_WIDTH, 0);
      env.write(REG_HEIGHT, 0);

      log.note("unmapped addresses read 0 and ignore writes");
      foreach (unmapped[i]) begin
        env.apb.write(unmapped[i], 32'hFFFF_FFFF, error);
        if (error) log.fail($sformatf("write to unmapped 0x%04h got PSLVERR", unmapped[i]));
        env.apb.read(unmapped[i], data, error);
        if (error) log.fail($sformatf("read of unmapped 0x%04h got PSLVERR", unmapped[i]));
        if (data != 0) log.fail($sformatf("unmapped 0x%04h reads 0x%08h", unmapped[i], data));
      end
      for (int a = 14'h004; a <= 14'h050; a += 4) env.expect_read(a, 0, "after unmapped writes");

`ifndef NGB_STREAM
      log.note("the kernel window is refused in the memory build");
      env.apb.write(WINDOW_BASE, 32'h1234_5678, error);
      if (!error) log.fail("window write in the memory build was not refused");
      env.apb.read(WINDOW_LAST, data, error);
      if (!error) log.fail("window read in the memory build was not refused");
`endif
    endtask

    //-------------------------------------------------------------------------
    // Configuration errors
    //-------------------------------------------------------------------------
    task automatic config_case(ngb_job_t job, bit kernels_valid, bit [3:0] cause, string what);
      int unsigned ar_before = env.ar_valid_cycles;
      int unsigned aw_before = env.aw_valid_cycles + env.w_valid_cycles;
      env.write(REG_IRQ_STATUS, 32'hF);
      env.write(REG_ERR_CAUSE, 0);
      env.write_job(job);
      env.write(REG_KVALID, kernels_valid);
      env.start_with_config_error(what);
      env.expect_error(cause, 0, what);
      env.expect_read(REG_STATUS, 0, {what, ": STATUS idle"}, STATUS_BUSY | 32'hF0);
      if (env.ar_valid_cycles != ar_before || env.aw_valid_cycles + env.w_valid_cycles != aw_before)
        log.fail($sformatf("%s: bus traffic after a configuration error", what));
    endtask

    task automatic test_config_errors();
      ngb_job_t good;
      ngb_job_t job;
      bit [31:0] value;
      int unsigned bad_widths[5] = '{48, 272, 100, 0, 511};
      int unsigned bad_heights[4] = '{416, 48, 72, 0};
      env.reset(8);
      good = env.default_job(64, 64);

      log.note("SIZE");
      foreach (bad_widths[i]) begin
        job = good;
        job.width = bad_widths[i];
        config_case(job, 1'b1, CAUSE_SIZE, $sformatf("width %0d", job.width));
      end
      foreach (bad_heights[i]) begin
        job = good;
        job.height = bad_heights[i];
        config_case(job, 1'b1, CAUSE_SIZE, $sformatf("height %0d", job.height));
      end
      job = good;
      job.width = 100;
      job.image_base = 32'h0000_0004;
      config_case(job, 1'b0, CAUSE_SIZE, "SIZE before ALIGN and KERNELS");

      log.note("ALIGN");
`ifndef NGB_STREAM
      for (int bit_index = 0; bit_index < 3; bit_index++) begin
        job = good;
        job.frame_base = good.frame_base | (1 << bit_index);
        config_case(job, 1'b1, CAUSE_ALIGN, $sformatf("FRAME_BASE bit %0d", bit_index));
      end
`else
      job = good;
      job.frame_base = good.frame_base | 1;
      config_case(job, 1'b0, CAUSE_KERNELS, "FRAME_BASE is not used in the stream build");
`endif
      for (int bit_index = 0; bit_index < 3; bit_index++) begin
        job = good;
        job.image_base = good.image_base | (1 << bit_index);
        config_case(job, 1'b1, CAUSE_ALIGN, $sformatf("IMAGE_BASE bit %0d", bit_index));
        job = good;
        job.map_base = good.map_base | (1 << bit_index);
        config_case(job, 1'b1, CAUSE_ALIGN, $sformatf("MAP_BASE bit %0d", bit_index));
      end
      job = good;
      job.map_base = good.map_base | 2;
      config_case(job, 1'b0, CAUSE_ALIGN, "ALIGN before KERNELS");

      log.note("KERNELS");
      config_case(good, 1'b0, CAUSE_KERNELS, "KVALID clear");

      log.note("error log overflow");
      env.write(REG_IRQ_STATUS, 32'hF);
      env.write(REG_ERR_CAUSE, 0);
      job = good;
      job.width = 48;
      env.write_job(job);
      env.write(REG_CTRL, CMD_START);
      env.wait_cycles(10);
      env.write(REG_WIDTH, 64);
      env.write(REG_KVALID, 0);
      env.write(REG_CTRL, CMD_START);
      env.wait_cycles(10);
      env.read(REG_ERR_CAUSE, value);
      if (value != 32'h101)
        log.fail($sformatf(
                 "ERR_CAUSE 0x%0h after two errors, expected 0x101 (SIZE and OVERFLOW)", value));
      env.write(REG_ERR_CAUSE, 32'h0);
      env.expect_read(REG_ERR_CAUSE, 0, "ERR_CAUSE after clearing");
      env.expect_read(REG_ERR_ADDR, 0, "ERR_ADDR after clearing");
      env.write(REG_IRQ_STATUS, 32'hF);

`ifndef NGB_STREAM
      log.note("KLOAD with a misaligned kernel base");
      begin
        int unsigned ar_before = env.ar_valid_cycles;
        env.write(REG_KERNEL_BASE, good.kernel_base | 4);
        env.write(REG_CTRL, CMD_KLOAD);
        env.wait_irq(50, "KLOAD ALIGN");
        env.expect_irq_status(IRQ_KLOAD_DONE | IRQ_ERROR, "KLOAD ALIGN");
        env.expect_error(CAUSE_ALIGN, 0, "KLOAD ALIGN");
        env.expect_read(REG_STATUS, 0, "KVALID after a failed KLOAD", STATUS_KVALID);
        if (env.ar_valid_cycles != ar_before) log.fail("KLOAD ALIGN: read traffic");
      end
`endif
    endtask

    //-------------------------------------------------------------------------
    // Kernel load
    //-------------------------------------------------------------------------
    task automatic test_kernel_load();
      ngb_case frame_case = env.load_case("stripes_030_64x64");
      ngb_job_t job = env.default_job(64, 64);
      bit [31:0] status;
      env.reset(8);
      env.backpressure(2);
      env.write(REG_KVALID, 1);
      env.place_kernels(env.board.kernels, job.kernel_base);
      env.reader.set_kernels(job.kernel_base);
      env.write(REG_KERNEL_BASE, job.kernel_base);
      env.write(REG_IRQ_ENABLE, 32'hF);
      env.write(REG_CTRL, CMD_KLOAD);
      env.read(REG_STATUS, status);
      if (status[1] != 1'b1 || status[2] != 1'b0 || status[7:4] != PHASE_KLOAD)
        log.fail($sformatf(
                 "STATUS 0x%0h during the kernel load, expected KLOAD_BUSY, KVALID clear, phase 10",
                 status
                 ));
      env.wait_irq(40000, "kernel load");
      env.expect_irq_status(IRQ_KLOAD_DONE, "kernel load");
      env.expect_read(REG_STATUS, STATUS_KVALID, "STATUS after the kernel load");
      env.expect_read(REG_KVALID, 1, "KVALID after the kernel load");
      if (env.reader.unread_kernel_bytes() != 0)
        log.fail($sformatf("%0d kernel bytes not read", env.reader.unread_kernel_bytes()));
      env.job_on_case(frame_case, job, "job after the kernel load");
    endtask

    task automatic test_kernel_load_error();
      ngb_job_t job = env.default_job(64, 64);
      bit [31:0] value;
      bit [31:0] burst_address;
      env.bring_up(job);
      env.backpressure(1);
      env.reader.latency_min = 20;
      env.reader.latency_max = 40;
      log.note("kernel load with SLVERR in its middle");
      env.reader.error_ranges.push_back(beat_error(job.kernel_base + 3000, AXI_RESP_SLVERR));
      env.reader.set_kernels(job.kernel_base);
      env.write(REG_CTRL, CMD_KLOAD);
      env.wait_irq(40000, "failed kernel load");
      env.expect_irq_status(IRQ_KLOAD_DONE | IRQ_ERROR, "failed kernel load");
      env.read(REG_ERR_CAUSE, value);
      if (value[3:0] != CAUSE_KERNEL_READ)
        log.fail($sformatf("ERR_CAUSE 0x%0h, expected KERNEL_READ", value));
      env.read(REG_ERR_ADDR, burst_address);
      if (burst_address != env.reader.first_error_address)
        log.fail($sformatf(
                 "ERR_ADDR 0x%08h, expected the failing burst 0x%08h",
                 burst_address,
                 env.reader.first_error_address
                 ));
      if (env.reader.bursts.size() != 0)
        log.fail($sformatf(
                 "%0d read bursts outstanding after the load ended", env.reader.bursts.size()));
      env.expect_read(REG_STATUS, 0, "KVALID after a failed load", STATUS_KVALID);
      env.expect_read(REG_KVALID, 0, "KVALID register after a failed load");
      env.write(REG_ERR_CAUSE, 0);
      log.note("START must now fail with KERNELS");
      env.reader.error_ranges.delete();
      config_case(job, 1'b0, CAUSE_KERNELS, "START after the failed load");
    endtask

    // KLOAD at the default bases after a 256 x 400 job, whose frame holds the kernel set, with
    // and without a reset between them
    task automatic test_kernel_load_after_job();
      ngb_case  frame_case = env.load_case("mixed_256x400");
      ngb_job_t job = env.default_job(frame_case.width, frame_case.height);
      if (job.kernel_base < job.frame_base ||
          job.kernel_base + KERNEL_BYTES > job.frame_base + job.width * job.height)
        log.fail($sformatf(
                 "kernel set at 0x%08h is not inside the frame at 0x%08h, the test checks nothing",
                 job.kernel_base,
                 job.frame_base
                 ));
      env.bring_up(job);
      env.backpressure(0);
      env.job_on_case(frame_case, job, "job before the kernel load");

      log.note("KLOAD over the frame of the last job");
      env.load_kernels(job, env.board.kernels);
      env.job_on_case(frame_case, job, "job after the kernel load");

      log.note("reset, then KLOAD over the frame of the last job");
      env.reset(8);
      env.load_kernels(job, env.board.kernels);
    endtask

    //-------------------------------------------------------------------------
    // Read error during the fill
    //-------------------------------------------------------------------------
    task automatic test_fill_read_error();
      ngb_case frame_case = env.load_case("small_80x80");
      ngb_job_t job = env.default_job(80, 80);
      int unsigned aw_before;
      env.bring_up(job);
      env.backpressure(1);
      env.reader.latency_min = 10;
      env.reader.latency_max = 40;
      env.reader.error_ranges.push_back(beat_error(job.frame_base + 80 * 37 + 16, AXI_RESP_SLVERR));
      env.prepare_job(frame_case, job);
      aw_before = env.aw_valid_cycles + env.w_valid_cycles;
      env.run_job(job, IRQ_ERROR, "frame read error");
      env.expect_error(CAUSE_READ, env.reader.first_error_address, "frame read error");
      if (env.reader.bursts.size() != 0)
        log.fail($sformatf(
                 "%0d read bursts outstanding after the job ended", env.reader.bursts.size()));
      if (env.aw_valid_cycles + env.w_valid_cycles != aw_before)
        log.fail("writes after a frame read error");
      env.expect_read(REG_STATUS, 0, "STATUS after the error", STATUS_BUSY | 32'hF0);
      env.write(REG_ERR_CAUSE, 0);
      env.reader.error_ranges.delete();
      env.job_on_case(frame_case, job, "job after the read error");
    endtask

    //-------------------------------------------------------------------------
    // Abort
    //-------------------------------------------------------------------------
    task automatic abort_in_phase(ngb_case frame_case, ngb_job_t job, phase_e phase,
                                  bit with_writes);
      bit reached;
      string what = $sformatf("abort in phase %0d", phase);
      int unsigned start;
      env.arm_job(frame_case, job);
      env.write_job(job);
      env.write(REG_IRQ_ENABLE, 32'hF);
      env.write(REG_CTRL, CMD_START);
      env.wait_phase(phase, env.job_bound(job), reached);
      if (!reached) begin
        log.fail($sformatf("%s: phase not seen in STATUS", what));
      end else if (with_writes) begin
        start = log.cycle;
        while (env.writer.outstanding == 0 && log.cycle - start < 20000) env.wait_cycles(1);
        if (env.writer.outstanding == 0) log.fail($sformatf("%s: no write in flight", what));
      end
      env.write(REG_CTRL, CMD_ABORT);
      // Allow 4 cycles from the accepting edge for the abort to reach the masters
      env.writer.stop_cycle = log.cycle + 4;
      env.reader.stop_cycle = log.cycle + 4;
      env.wait_irq(env.job_bound(job), what);
      env.expect_irq_status(reached ? IRQ_ABORTED : IRQ_DONE, what);
      env.check_partial(job, what);
      env.expect_read(REG_STATUS, 0, {what, ": STATUS"}, STATUS_BUSY | 32'hF0);
      log.note($sformatf("%s: %0d bytes written before the abort", what, env.writer.written_bytes()
               ));
    endtask

    task automatic test_abort_phases();
      ngb_case  frame_case = env.load_case("noisy_160x240");
      ngb_job_t job = env.default_job(frame_case.width, frame_case.height);
      env.bring_up(job);
      env.backpressure(1);
      void'(env.board.predict(frame_case, job));
      foreach (JOB_PHASES[i]) abort_in_phase(frame_case, job, JOB_PHASES[i], 1'b0);
      env.job_on_case(frame_case, job, "job after the aborts");
    endtask

    task automatic test_abort_writes();
      ngb_case  frame_case = env.load_case("small_80x80");
      ngb_job_t job = env.default_job(frame_case.width, frame_case.height);
      env.bring_up(job);
      env.backpressure(2);
      env.writer.latency_min = 20;
      env.writer.latency_max = 60;
      void'(env.board.predict(frame_case, job));
      abort_in_phase(frame_case, job, PHASE_PASS3, 1'b1);
      env.job_on_case(frame_case, job, "job after the abort");
    endtask

    //-------------------------------------------------------------------------
    // Write errors
    //-------------------------------------------------------------------------
    task automatic test_write_error(bit [1:0] resp);
      ngb_case frame_case = env.load_case("stripes_030_64x64");
      ngb_job_t job = env.default_job(64, 64);
      string what = resp == AXI_RESP_SLVERR ? "SLVERR" : "DECERR";
      inject_write_error(frame_case, job, resp, what);
      env.job_on_case(frame_case, job, "job after the write error");
    endtask

    // Fail one image beat of a job and check the error, the partial image and the cleared log
    task automatic inject_write_error(ngb_case frame_case, ngb_job_t job, bit [1:0] resp,
                                      string what);
      env.bring_up(job);
      env.backpressure(1);
      env.writer.latency_min = 10;
      env.writer.latency_max = 40;
      env.writer.error_ranges.push_back(beat_error(job.image_base + 64 * 30 + 8, resp));
      env.prepare_job(frame_case, job);
      env.run_job(job, IRQ_ERROR, what);
      check_write_error(job, what);
    endtask

    // Check the error of a job with a failed write and its partial images, then clear the log
    // and the injected errors
    task automatic check_write_error(ngb_job_t job, string what);
      if (env.writer.error_responses == 0) log.fail($sformatf("%s: never injected", what));
      env.expect_error(CAUSE_WRITE, env.writer.first_error_address, what);
      env.check_partial(job, what);
      env.expect_read(REG_STATUS, 0, {what, ": STATUS"}, STATUS_BUSY);
      log.note($sformatf(
               "%s: %0d bytes written, %0d error responses",
               what,
               env.writer.written_bytes(),
               env.writer.error_responses
               ));
      env.write(REG_ERR_CAUSE, 0);
      env.writer.error_ranges.delete();
    endtask

    //-------------------------------------------------------------------------
    // Reset and random initial state
    //-------------------------------------------------------------------------
    task automatic test_reset_mid_job();
      ngb_case frame_case = env.load_case("small_80x80");
      ngb_job_t job = env.default_job(frame_case.width, frame_case.height);
      bit reached;
      bit [31:0] data;
      bit error;
      int unsigned start;
      env.bring_up(job);
      env.backpressure(1);
      env.writer.latency_min = 10;
      env.writer.latency_max = 40;
      env.prepare_job(frame_case, job);
      env.write(REG_CTRL, CMD_START);
      env.wait_phase(PHASE_PASS3, env.job_bound(job), reached);
      if (!reached) log.fail("pass 3 not seen before the reset");
      start = log.cycle;
      while (env.writer.outstanding == 0 && log.cycle - start < 20000) env.wait_cycles(1);
      if (env.writer.outstanding == 0) log.fail("no write in flight before the reset");
      log.note($sformatf("reset with %0d write bursts in flight", env.writer.outstanding));
      env.reset(4);
      // Access in the first cycle after reset
      env.apb.read(REG_ID, data, error);
      if (error || data != ID_VALUE)
        log.fail($sformatf("first access after reset: ID 0x%08h, PSLVERR %0d", data, error));
      env.expect_read(REG_STATUS, 0, "STATUS after reset");
      env.expect_read(REG_IRQ_STATUS, 0, "IRQ_STATUS after reset");
      env.expect_read(REG_WIDTH, 0, "WIDTH after reset");
      env.load_kernels(job, env.board.kernels);
      env.job_on_case(frame_case, job, "job after the reset");
    endtask

    task automatic test_random_init();
      ngb_case  frame_case = env.load_case("small_80x80");
      ngb_job_t job = env.default_job(frame_case.width, frame_case.height);
      env.reset(5);
      log.note("idle for 1,000 cycles after reset");
      env.wait_cycles(1000);
      if (env.ar_valid_cycles + env.aw_valid_cycles + env.w_valid_cycles != 0)
        log.fail("AXI traffic while idle after reset");
      if (vif.irq || vif.tready || vif.qactive || !vif.qacceptn || vif.qdeny)
        log.fail("outputs not idle after reset");
      env.expect_read(REG_STATUS, 0, "STATUS after reset");
      env.backpressure(1);
      env.load_kernels(job, env.board.kernels);
      env.job_on_case(frame_case, job, "job from random initial state");
    endtask

    //-------------------------------------------------------------------------
    // Commands while busy, shadowed registers
    //-------------------------------------------------------------------------
    task automatic test_start_busy();
      ngb_case frame_case = env.load_case("small_80x80");
      ngb_job_t job = env.default_job(frame_case.width, frame_case.height);
      bit [31:0] status_before;
      bit [31:0] status_after;
      env.bring_up(job);
      env.backpressure(1);
      env.start_job(frame_case, job);
      env.wait_cycles(200);
      env.read(REG_STATUS, status_before);
      env.write_refused(REG_CTRL, CMD_START, "START while busy");
      env.write_refused(REG_CTRL, CMD_KLOAD, "KLOAD while busy");
      env.read(REG_STATUS, status_after);
      if (status_after[3:0] != status_before[3:0])
        log.fail($sformatf(
                 "STATUS 0x%0h after refused commands, was 0x%0h", status_after, status_before));
      env.expect_read(REG_IRQ_STATUS, 0, "IRQ_STATUS after refused commands");
      env.expect_read(REG_ERR_CAUSE, 0, "ERR_CAUSE after refused commands");
      env.wait_irq(env.job_bound(job), "job with refused commands");
      env.expect_irq_status(IRQ_DONE, "job with refused commands");
      env.check_done(job, "job with refused commands");
`ifndef NGB_STREAM
      log.note("START and KLOAD during a kernel load");
      env.reader.set_kernels(job.kernel_base);
      env.write(REG_CTRL, CMD_KLOAD);
      env.write_refused(REG_CTRL, CMD_START, "START during a kernel load");
      env.write_refused(REG_CTRL, CMD_KLOAD, "KLOAD during a kernel load");
      env.wait_irq(40000, "kernel load with refused commands");
      env.expect_irq_status(IRQ_KLOAD_DONE, "kernel load with refused commands");
      env.expect_read(REG_STATUS, STATUS_KVALID, "STATUS after the kernel load");
`endif
      env.job_on_case(frame_case, job, "job after the refused commands");
    endtask

    task automatic test_shadow();
      ngb_case  frame_case = env.load_case("small_80x80");
      ngb_job_t job = env.default_job(frame_case.width, frame_case.height);
      ngb_job_t other = env.default_job(64, 64);
      env.bring_up(job);
      env.backpressure(1);
      other.variance_threshold = 7;
      other.coherence_threshold = 3;
      other.target_deviation = 90;
      other.default_frequency = 6;
      other.output_shift = 2;
      other.output_offset = 5;
      other.fill_value = 0;
      other.frame_base = 32'h0030_0000;
      other.image_base = 32'h0031_0000;
      other.map_base = 32'h0032_0000;
      env.start_job(frame_case, job);
      log.note("rewrite every job register at several points of the job");
      for (int i = 0; i < 4; i++) begin
        env.wait_cycles(i == 0 ? 1 : 1500);
        if (vif.irq) break;
        env.write_job(other);
        other.width = 64 + 16 * i;
        other.variance_threshold += 11;
      end
      env.wait_irq(env.job_bound(job), "shadow");
      env.expect_irq_status(IRQ_DONE, "shadow");
      env.check_done(job, "shadow");
      env.expect_read(REG_FILL_VALUE, 0, "FILL_VALUE keeps the written value");
      env.expect_read(REG_IMAGE_BASE, other.image_base, "IMAGE_BASE keeps the written value");
    endtask

    //-------------------------------------------------------------------------
    // Q-channel
    //-------------------------------------------------------------------------
    // Lower QREQn and wait for accept or deny
    task automatic q_request(output bit accepted, output bit denied, input string what);
      env.q_request(accepted, denied, what);
      if (accepted && denied) log.fail($sformatf("%s: both QACCEPTn low and QDENY high", what));
    endtask

    task automatic q_release(string what);
      env.q_release(what);
    endtask

    task automatic expect_q(bit accept, string what);
      bit accepted;
      bit denied;
      q_request(accepted, denied, what);
      if (accept && !accepted) log.fail($sformatf("%s: request denied, expected accept", what));
      if (!accept && !denied) log.fail($sformatf("%s: request accepted, expected deny", what));
      q_release(what);
    endtask

    task automatic test_qchannel();
      ngb_case frame_case = env.load_case("stripes_030_64x64");
      ngb_job_t job = env.default_job(64, 64);
      bit accepted;
      bit denied;
      bit error;
      bit [31:0] data;
      env.bring_up(job);
      env.backpressure(0);
      void'(env.board.predict(frame_case, job));
      if (vif.qactive) log.fail("QACTIVE high while idle");

      log.note("request when idle is accepted");
      q_request(accepted, denied, "idle");
      if (!accepted) log.fail("idle: request not accepted");
      env.expect_read(REG_STATUS, STATUS_STOPPED, "STATUS.STOPPED in the stopped state",
                      STATUS_STOPPED);
      if (!vif.qactive) log.fail("QACTIVE low after an APB access in the stopped state");
      log.note("commands refused in the stopped state");
      env.write_refused(REG_CTRL, CMD_START, "START when stopped");
      env.write_refused(REG_CTRL, CMD_KLOAD, "KLOAD when stopped");
      env.write_refused(REG_KVALID, 1, "KVALID write when stopped");
      env.write(REG_IRQ_ENABLE, 32'h3);
      env.expect_read(REG_IRQ_ENABLE, 32'h3, "IRQ_ENABLE works when stopped");
      env.write(REG_IRQ_ENABLE, 0);
      env.expect_read(REG_STATUS, STATUS_KVALID | STATUS_STOPPED, "STATUS when stopped",
                      STATUS_BUSY | STATUS_KVALID | STATUS_STOPPED);
      if (!vif.qactive) log.fail("QACTIVE low in the stopped state after APB accesses");
      q_release("idle");
      env.wait_cycles(4);
      if (vif.qactive) log.fail("QACTIVE still high after the return to run");
      env.expect_read(REG_STATUS, STATUS_KVALID, "STATUS after the return to run",
                      STATUS_BUSY | STATUS_KVALID | STATUS_STOPPED);

      log.note("request while busy is denied");
      env.arm_job(frame_case, job);
      env.write_job(job);
      env.write(REG_CTRL, CMD_START);
      env.wait_cycles(20);
      if (!vif.qactive) log.fail("QACTIVE low during a job");
      expect_q(1'b0, "busy");
      env.wait_idle(env.job_bound(job), "job with a denied request");
      env.check_done(job, "job with a denied request");

      log.note("request with IRQ_STATUS.DONE set and interrupts disabled is denied");
      env.expect_read(REG_IRQ_STATUS, IRQ_DONE, "IRQ_STATUS after the job");
      expect_q(1'b0, "DONE pending");
      env.write(REG_IRQ_STATUS, 32'hF);

      log.note("request with only the error log set is denied");
      env.write(REG_KVALID, 0);
      env.write(REG_CTRL, CMD_START);
      env.wait_cycles(10);
      env.write(REG_IRQ_STATUS, 32'hF);
      env.expect_read(REG_ERR_CAUSE, CAUSE_KERNELS, "ERR_CAUSE", 32'hF);
      expect_q(1'b0, "error log set");
      env.write(REG_ERR_CAUSE, 0);
      log.note("request after clearing is accepted");
      expect_q(1'b1, "cleared");
      env.write(REG_KVALID, 1);

      log.note("request in the cycle a job starts, over a range of offsets");
      for (int offset = 0; offset < 9; offset++) begin
        bit start_refused;
        bit q_accepted;
        bit q_denied;
        int unsigned answer_edge;
        string answer;
        env.arm_job(frame_case, job);
        env.write_job(job);
        // START setup phase 5 cycles after the fork, request lowered offset cycles after it
        fork
          begin
            repeat (4) @(negedge vif.clk);
            env.apb.write(REG_CTRL, CMD_START, start_refused);
          end
          begin
            repeat (offset) @(negedge vif.clk);
            vif.qreqn = 1'b0;
          end
        join
        env.q_answer(40, q_accepted, q_denied, answer_edge);
        answer = "unanswered";
        if (q_accepted) answer = "accepted";
        if (q_denied) answer = "denied";
        log.note($sformatf(
                 "request lowered %0d cycles after the fork: START %s, request %s",
                 offset,
                 start_refused ? string'("refused") : string'("accepted"),
                 answer
                 ));
        if (!start_refused && q_accepted)
          log.fail($sformatf("offset %0d: both the START and the request were accepted", offset));
        if (start_refused && !q_accepted)
          log.fail($sformatf("offset %0d: START refused while the request was not accepted", offset
                   ));
        if (!q_accepted && !q_denied) log.fail($sformatf("offset %0d: request unanswered", offset));
        q_release($sformatf("offset %0d", offset));
        if (!start_refused) begin
          env.wait_idle(env.job_bound(job), "job started against a request");
          env.expect_read(REG_IRQ_STATUS, IRQ_DONE, "job started against a request");
          env.check_done(job, $sformatf("job started against a request, offset %0d", offset));
        end
        env.write(REG_IRQ_STATUS, 32'hF);
      end
    endtask

    //-------------------------------------------------------------------------
    // Kernel reload
    //-------------------------------------------------------------------------
    task automatic test_kernel_reload();
      ngb_case frame_case = env.load_case("mixed_64x64");
      ngb_job_t job = env.default_job(64, 64);
      byte unsigned second[KERNEL_BYTES];
      env.bring_up(job);
      env.backpressure(1);
      env.job_on_case(frame_case, job, "job with the first kernel set");
      // Negate every coefficient for the second set
      for (int word = 0; word < KERNEL_BYTES / 16; word++) begin
        bit [127:0] bits;
        for (int i = 0; i < 16; i++) bits[8*i+:8] = env.board.kernels[16*word+i];
        for (int c = 0; c < 12; c++) begin
          logic signed [9:0] value = bits[10*c+:10];
          bits[10*c+:10] = value == -512 ? 10'sd511 : -value;
        end
        for (int i = 0; i < 16; i++) second[16*word+i] = bits[8*i+:8];
      end
      env.board.kernels = second;
      log.note("reload with every coefficient negated");
      env.load_kernels(job, second);
      env.job_on_case(frame_case, job, "job with the second kernel set");
    endtask

    //-------------------------------------------------------------------------
    // Budget and gating
    //-------------------------------------------------------------------------
    task automatic test_budget();
      ngb_case frame_case = env.load_case("allfg_256x400");
      ngb_job_t job = env.default_job(256, 400);
      bit [31:0] cycles[8];
      // Pass 3 may take 2% more than the requirements' figure of about 108,000 cycles
      int unsigned pass3_limit = 110160;
      int unsigned job_target = 210000;
      int unsigned budgets[8] = '{0, 0, 25700, 2000, 53000, 2000, 110160, 500};
      string names[8] = '{"job", "fill", "pass 1", "field", "pass 2", "fill-in", "pass 3", "drain"};
      int unsigned total;
      env.bring_up(job);
      env.backpressure(0);
      env.job_on_case(frame_case, job, "budget");
      if (env.board.foreground_blocks() != 400)
        log.fail($sformatf(
                 "budget frame has %0d foreground blocks, needs 400", env.board.foreground_blocks()
                 ));
      read_counters(cycles);
      for (int i = 1; i < 8; i++) begin
        if (budgets[i] == 0) log.note($sformatf("%-8s %7d cycles", names[i], cycles[i]));
        else if (cycles[i] <= budgets[i])
          log.note($sformatf("%-8s %7d cycles, budget %7d", names[i], cycles[i], budgets[i]));
        else
          log.note($sformatf("%-8s %7d cycles, budget %7d, over", names[i], cycles[i], budgets[i]));
      end
      total = cycles[0] - cycles[1];
      log.note($sformatf("job minus fill %0d cycles, target %0d", total, job_target));
      log.note($sformatf("pass 3 %0d cycles, limit %0d", cycles[6], pass3_limit));
      if (total > job_target)
        log.fail($sformatf("job minus fill is %0d cycles, over %0d", total, job_target));
      if (cycles[6] > pass3_limit)
        log.fail($sformatf("pass 3 is %0d cycles, over %0d", cycles[6], pass3_limit));
      if (cycles[0] == 0) log.fail("job cycle counter is zero");
      if (cycles[6] == 0) log.fail("pass 3 cycle counter is zero");
    endtask

    task automatic test_gating(string name);
      ngb_case frame_case = env.load_case(name);
      ngb_job_t job = env.default_job(frame_case.width, frame_case.height);
      bit [31:0] pass3;
      bit [31:0] tree;
      bit [31:0] norm;
      real tree_ratio;
      real norm_ratio;
      int unsigned blocks = (job.width / 16) * (job.height / 16);
      env.bring_up(job);
      env.backpressure(0);
      env.job_on_case(frame_case, job, name);
      env.read(REG_CYCLES + 4 * 6, pass3);
      env.read(REG_TREE_ENABLES, tree);
      env.read(REG_NORM_ENABLES, norm);
      tree_ratio = pass3 == 0 ? 1.0 : real'(tree) / real'(pass3);
      norm_ratio = pass3 == 0 ? 1.0 : real'(norm) / real'(pass3);
      log.note($sformatf(
               "%s: %0d of %0d blocks background (%0.1f%%)",
               name,
               blocks - env.board.foreground_blocks(),
               blocks,
               100.0 * (blocks - env.board.foreground_blocks()) / blocks
               ));
      log.note($sformatf(
               "pass 3 %0d cycles, tree enabled %0d (%0.1f%%), normalization enabled %0d (%0.1f%%), target 65%%",
               pass3,
               tree,
               100.0 * tree_ratio,
               norm,
               100.0 * norm_ratio
               ));
      if (pass3 == 0) log.fail("pass 3 cycle counter is zero");
      if (tree_ratio > 0.65)
        log.fail($sformatf("tree enabled in %0.1f%% of pass 3, over 65%%", 100.0 * tree_ratio));
      if (norm_ratio > 0.65)
        log.fail($sformatf(
                 "normalization enabled in %0.1f%% of pass 3, over 65%%", 100.0 * norm_ratio));
    endtask

    //-------------------------------------------------------------------------
    // Pass 3 schedule
    //-------------------------------------------------------------------------
    task automatic note_pass3(string what);
      bit [31:0] pass3;
      env.read(REG_CYCLES + 4 * 6, pass3);
      log.note($sformatf("%s: pass 3 took %0d cycles", what, pass3));
    endtask

    // Small and narrow frames, foreground rows after background rows and the reverse
    task automatic test_pass3_shapes();
      string names[7] = '{
          "mixed_64x64",
          "flat_64x64",
          "stripes_030_64x64",
          "mixed_80x80",
          "bands_64x400",
          "rowsfb_256x64",
          "rowsbf_256x64"
      };
      int unsigned levels[2] = '{0, 2};
      foreach (names[i]) begin
        ngb_case  frame_case = env.load_case(names[i]);
        ngb_job_t job = env.default_job(frame_case.width, frame_case.height);
        if (env.reset_edges == 0) env.bring_up(job);
        foreach (levels[l]) begin
          string what = $sformatf("%s, backpressure %0d", names[i], levels[l]);
          env.backpressure(levels[l]);
          env.job_on_case(frame_case, job, what);
          note_pass3(what);
        end
      end
    endtask

    // Start a job and stop it in pass 3 with ABORT or a reset, then run it clean
    task automatic stop_in_pass3(ngb_case frame_case, ngb_job_t job, int unsigned delay,
                                 bit after_write, bit use_reset, bit allow_done, string what);
      bit reached;
      int unsigned start;
      int unsigned writes_before;
      bit [31:0] status;
      env.arm_job(frame_case, job);
      env.write_job(job);
      env.write(REG_IRQ_ENABLE, 32'hF);
      env.write(REG_CTRL, CMD_START);
      env.wait_phase(PHASE_PASS3, env.job_bound(job), reached);
      if (!reached) log.fail($sformatf("%s: pass 3 not seen in STATUS", what));
      start = log.cycle;
      // Count from the first write burst of pass 3 if asked
      if (after_write) begin
        writes_before = env.writer.aw_count;
        while (env.writer.aw_count == writes_before && log.cycle - start < 50000 &&
               vif.irq !== 1'b1)
        env.wait_cycles(1);
        if (env.writer.aw_count == writes_before)
          log.fail($sformatf("%s: no write burst in pass 3", what));
        start = log.cycle;
      end
      while (log.cycle - start < delay && vif.irq !== 1'b1) env.wait_cycles(1);
      log.note($sformatf(
               "%s: stop now, %0d write bursts in flight, %0d bytes written",
               what,
               env.writer.outstanding,
               env.writer.written_bytes()
               ));
      if (use_reset) begin
        bit [31:0] data;
        bit error;
        int unsigned transfer_edge;
        int unsigned waits;
        reset_scrambled(log.between(4, 12));
        env.apb.access_now(1'b0, REG_ID, 0, 4'h0, 1'b0, data, error, transfer_edge, waits);
        if (error || data != ID_VALUE || waits != 0)
          log.fail($sformatf(
                   "%s: first access after reset: ID 0x%08h, PSLVERR %0d, %0d wait states",
                   what,
                   data,
                   error,
                   waits
                   ));
        env.expect_read(REG_STATUS, 0, {what, ": STATUS after reset"});
        env.expect_read(REG_IRQ_STATUS, 0, {what, ": IRQ_STATUS after reset"});
        env.expect_read(REG_ERR_CAUSE, 0, {what, ": ERR_CAUSE after reset"});
        env.expect_read(REG_CYCLES, 0, {what, ": job counter after reset"});
        void'(env.board.compare(job, 1'b1, env.writer, what));
        env.load_kernels(job, env.board.kernels);
      end else begin
        env.write(REG_CTRL, CMD_ABORT);
        // Allow 4 cycles from the accepting edge for the abort to reach the masters
        env.writer.stop_cycle = log.cycle + 4;
        env.reader.stop_cycle = log.cycle + 4;
        env.wait_irq(env.job_bound(job), what);
        env.read(REG_IRQ_STATUS, status);
        env.write(REG_IRQ_STATUS, status);
        if (status == IRQ_DONE && allow_done) begin
          log.note($sformatf("%s: the job ended before the abort", what));
          env.check_done(job, what);
        end else if (status != IRQ_ABORTED) begin
          log.fail($sformatf("%s: IRQ_STATUS 0x%0h, expected ABORTED", what, status));
        end else begin
          env.check_partial(job, what);
        end
        env.expect_read(REG_ERR_CAUSE, 0, {what, ": ERR_CAUSE"});
        env.expect_read(REG_STATUS, 0, {what, ": STATUS"}, STATUS_BUSY | 32'hF0);
      end
      log.note($sformatf("%s: %0d bytes written before the stop", what, env.writer.written_bytes()
               ));
      env.job_on_case(frame_case, job, {"clean job after ", what});
    endtask

    // Stop points in the first block rows, at the first write and late in pass 3
    task automatic test_pass3_stops(bit use_reset);
      ngb_case frame_case = env.load_case("bandsfb_256x128");
      ngb_job_t job = env.default_job(frame_case.width, frame_case.height);
      string action = use_reset ? "reset" : "abort";
      int unsigned delays[$];
      int unsigned write_delays[$];
      int unsigned percents[$];
      bit [31:0] pass3;
      if (use_reset) begin
        delays = '{0, 3, 17, 150, 700, 2200, 4500, 7000};
        write_delays = '{0, 2, 40};
        percents = '{50, 90};
      end else begin
        delays = '{0, 1, 3, 8, 17, 34, 70, 150, 300, 700, 1500, 2200, 3000, 4500, 6000, 9000};
        write_delays = '{0, 2, 9, 40, 400};
        percents = '{25, 50, 75, 95};
      end
      env.cycle_limit = 5_000_000;
      env.bring_up(job);
      env.backpressure(1);
      env.job_on_case(frame_case, job, "job to measure pass 3");
      env.read(REG_CYCLES + 4 * 6, pass3);
      log.note($sformatf("pass 3 takes %0d cycles on %s", pass3, frame_case.name));
      foreach (delays[i])
        stop_in_pass3(frame_case, job, delays[i], 1'b0, use_reset, 1'b0, $sformatf(
                      "%s %0d cycles into pass 3", action, delays[i]));
      foreach (write_delays[i])
        stop_in_pass3(frame_case, job, write_delays[i], 1'b1, use_reset, 1'b0, $sformatf(
                      "%s %0d cycles after the first write of pass 3", action, write_delays[i]));
      foreach (percents[i])
        stop_in_pass3(frame_case, job, pass3 * percents[i] / 100, 1'b0, use_reset, 1'b1, $sformatf(
                      "%s at %0d%% of pass 3", action, percents[i]));
    endtask

    //-------------------------------------------------------------------------
    // Read burst protocol errors
    //-------------------------------------------------------------------------
    function string fault_name(read_fault_e mode, bit with_slverr);
      string name;
      case (mode)
        READ_FAULT_EARLY_LAST: name = "early RLAST";
        READ_FAULT_MISSING_LAST: name = "RLAST missing on the last beat";
        READ_FAULT_STRAY_BEAT: name = "R beat with no burst outstanding";
        default: name = "no fault";
      endcase
      if (with_slverr) name = {name, " and SLVERR"};
      return name;
    endfunction

    // Check the log and the drain after a read protocol error. Reset if the drain hung, and
    // load the kernels again after that if asked.
    task automatic check_protocol_error(ngb_job_t job, bit reload, string what);
      bit [31:0] status;
      if (env.reader.fault_cycle < 0) log.fail($sformatf("%s: the fault was never given", what));
      env.expect_read(REG_ERR_CAUSE, ERROR_CAUSE_PROTOCOL, {what, ": ERR_CAUSE"});
      env.expect_read(REG_ERR_ADDR, env.reader.fault_burst_address, {what, ": ERR_ADDR"});
      if (env.reader.bursts.size() != 0)
        log.fail($sformatf(
                 "%s: %0d read bursts outstanding after the end", what, env.reader.bursts.size()));
      env.read(REG_STATUS, status);
      if ((status & (STATUS_BUSY | STATUS_KLOAD_BUSY)) != 0) begin
        log.fail($sformatf("%s: still busy (STATUS 0x%0h), reset to go on", what, status));
        env.reader.clear_fault();
        env.reset(8);
        if (reload) env.load_kernels(job, env.board.kernels);
      end
      env.write(REG_ERR_CAUSE, 0);
      env.write(REG_IRQ_STATUS, 32'hF);
      env.reader.clear_fault();
    endtask

    // Frame fill with one protocol fault in its second half, then a clean job
    task automatic protocol_fill_case(ngb_case frame_case, ngb_job_t job, read_fault_e mode,
                                      bit with_slverr);
      string what = {"frame fill, ", fault_name(mode, with_slverr)};
      int unsigned writes_before;
      int unsigned row = job.height / 2 + log.below(job.height / 4);
      bit [31:0] address = job.frame_base + job.width * row + 8 * log.below(job.width / 8);
      int unsigned offset = log.below(15);
      log.note($sformatf("%s, burst reaching 0x%08h (row %0d), beat %0d", what, address, row, offset
               ));
      env.arm_job(frame_case, job);
      env.reader.arm_fault(mode, address, offset, with_slverr);
      env.write_job(job);
      writes_before = env.aw_valid_cycles + env.w_valid_cycles;
      env.run_job(job, IRQ_ERROR, what);
      log.note($sformatf(
               "%s: fault on the burst at 0x%08h, job ended %0d cycles later",
               what,
               env.reader.fault_burst_address,
               log.cycle - env.reader.fault_cycle
               ));
      if (env.aw_valid_cycles + env.w_valid_cycles != writes_before)
        log.fail($sformatf("%s: writes after a frame read error", what));
      check_protocol_error(job, 1'b1, what);
      env.job_on_case(frame_case, job, {"clean job after ", what});
    endtask

    // Kernel load with one protocol fault, a START refused, a clean load and a clean job
    task automatic protocol_kload_case(ngb_case frame_case, ngb_job_t job, read_fault_e mode,
                                       bit with_slverr);
      string what = {"kernel load, ", fault_name(mode, with_slverr)};
      bit [31:0] address = job.kernel_base + 8 * log.between(100, 700);
      int unsigned offset = log.below(15);
      int unsigned reads_before;
      log.note($sformatf("%s, burst reaching 0x%08h, beat %0d", what, address, offset));
      env.place_kernels(env.board.kernels, job.kernel_base);
      env.reader.set_kernels(job.kernel_base);
      env.reader.arm_fault(mode, address, offset, with_slverr);
      env.write(REG_KERNEL_BASE, job.kernel_base);
      env.write(REG_IRQ_ENABLE, 32'hF);
      env.write(REG_CTRL, CMD_KLOAD);
      env.wait_irq(40000, what);
      env.expect_irq_status(IRQ_KLOAD_DONE | IRQ_ERROR, what);
      env.expect_read(REG_STATUS, 0, {what, ": STATUS.KVALID"}, STATUS_KVALID);
      env.expect_read(REG_KVALID, 0, {what, ": KVALID"});
      check_protocol_error(job, 1'b0, what);
      log.note($sformatf("%s: START must fail with KERNELS", what));
      // Arm the frame, so that a START wrongly accepted runs its job to the end
      env.arm_job(frame_case, job);
      env.write_job(job);
      env.write(REG_IRQ_ENABLE, 32'hF);
      reads_before = env.ar_valid_cycles;
      env.write(REG_CTRL, CMD_START);
      env.wait_irq(20, {what, ": START without kernels"});
      if (env.ar_valid_cycles != reads_before)
        log.fail($sformatf("%s: read traffic after a START without kernels", what));
      env.wait_idle(env.job_bound(job), {what, ": START without kernels"});
      env.expect_irq_status(IRQ_ERROR, {what, ": START without kernels"});
      env.expect_error(CAUSE_KERNELS, 0, {what, ": START without kernels"});
      env.write(REG_ERR_CAUSE, 0);
      env.write(REG_IRQ_STATUS, 32'hF);
      log.note($sformatf("%s: clean kernel load", what));
      env.load_kernels(job, env.board.kernels);
      env.job_on_case(frame_case, job, {"clean job after ", what});
    endtask

    // One fault in a frame fill or a kernel load, alone and with SLVERR on the same beat
    task automatic test_read_protocol(bit kernel_load, read_fault_e mode);
      ngb_case  frame_case = env.load_case(kernel_load ? "mixed_64x64" : "corners_128x112");
      ngb_job_t job = env.default_job(frame_case.width, frame_case.height);
      env.bring_up(job);
      env.backpressure(1);
      for (int with_slverr = 0; with_slverr < 2; with_slverr++) begin
        if (kernel_load) protocol_kload_case(frame_case, job, mode, with_slverr[0]);
        else protocol_fill_case(frame_case, job, mode, with_slverr[0]);
      end
    endtask

    //-------------------------------------------------------------------------
    // Reset with random inputs and the first cycle after it
    //-------------------------------------------------------------------------
    // Hold reset with every input random, checking the handshake outputs in each cycle after
    // the first reset edge, before and after new inputs. Return at the falling edge that
    // releases reset, with the bus models idle, so the caller can start an access in the first
    // cycle.
    task automatic reset_scrambled(int unsigned cycles);
      int unsigned checks = 0;
      int unsigned errors_before = log.errors;
      @(negedge vif.clk);
      env.hold_pins = 1'b1;
      vif.rst_n = 1'b0;
      env.reader.reset();
      env.writer.reset();
      env.stream.reset();
      env.scramble_inputs(1'b1);
      for (int unsigned c = 1; c <= cycles; c++) begin
        @(negedge vif.clk);
        env.check_reset_outputs();
        checks++;
        // Keep QREQn high in the last 3 cycles of reset
        if (c < cycles) begin
          env.scramble_inputs(c + 3 < cycles);
          #READ_TIME;
          env.check_reset_outputs();
          checks++;
        end
      end
      vif.rst_n = 1'b1;
      env.mode_written = 1'b0;
      env.odd_valid = 1'b0;
      env.reader.reset();
      env.writer.reset();
      env.stream.reset();
      env.apb.idle();
      vif.qreqn = 1'b1;
      env.stopped = 1'b0;
      env.hold_pins = 1'b0;
      log.note($sformatf(
               "reset held %0d cycles with random inputs, outputs checked %0d times, %0d failed",
               cycles,
               checks,
               log.errors - errors_before
               ));
    endtask

    // Power-up and resets with random inputs, an access on every slave port just after each
    task automatic test_reset_ports();
      ngb_case frame_case = env.load_case("mixed_64x64");
      ngb_job_t job = env.default_job(frame_case.width, frame_case.height);
      bit [13:0] write_addresses[4] = '{REG_WIDTH, REG_IRQ_ENABLE, REG_FILL_VALUE, REG_OUT_SHIFT};
      bit [31:0] write_masks[4] = '{32'h1FF, 32'hF, 32'hFF, 32'h1F};
      bit [13:0] read_addresses[4] = '{REG_ID, REG_WIDTH, REG_IRQ_ENABLE, REG_CYCLES};
      for (int unsigned round = 0; round < 10; round++) begin
        int unsigned cycles = round == 1 ? 4 : log.between(4, 24);
        bit write = round % 2 == 1;
        bit [13:0] address;
        bit [31:0] value;
        bit [31:0] expected;
        bit [31:0] rdata;
        bit [31:0] status;
        bit error;
        int unsigned transfer_edge;
        int unsigned waits;
        bit accepted = 1'b0;
        bit denied = 1'b0;
        int unsigned tready_cycles = 0;
        string what = $sformatf("round %0d", round);
        // Leave register state for the reset to clear, and in the last rounds a running job
        if (round > 0) begin
          env.write(REG_WIDTH, 16 * log.between(1, 31));
          env.write(REG_IRQ_ENABLE, log.between(1, 15));
          env.write(REG_FILL_VALUE, log.between(1, 255));
          env.write(REG_OUT_SHIFT, log.between(1, 31));
        end
        if (round >= 7) begin
          env.backpressure(1);
          env.load_kernels(job, env.board.kernels);
          env.arm_job(frame_case, job);
          env.write_job(job);
          env.write(REG_IRQ_ENABLE, 32'hF);
          env.write(REG_CTRL, CMD_START);
          env.wait_cycles(log.between(10, 5000));
          env.read(REG_STATUS, status);
          log.note($sformatf("%s: job running, STATUS 0x%0h", what, status));
        end
        if (round == 0) log.note($sformatf("%s: power-up from random state", what));
        reset_scrambled(cycles);
        // Offer an access on every slave port in the first cycle after reset
        if (write) begin
          address = write_addresses[round/2%4];
          value = log.next();
          expected = value & write_masks[round/2%4];
        end else begin
          address = read_addresses[round/2%4];
          value = 0;
          expected = address == REG_ID ? ID_VALUE : 0;
        end
        env.stream.clear();
`ifdef NGB_STREAM
        // Offer a start-of-frame beat at once, whatever the gap setting
        env.stream.push_beat(16'(log.next()), 1'b1, log.chance(50));
        env.stream.t_valid = 1'b1;
        vif.tvalid = 1'b1;
        vif.tdata = env.stream.beats[0].data;
        vif.tuser = env.stream.beats[0].user;
        vif.tlast = env.stream.beats[0].last;
`endif
        env.stream.taken = 0;
        vif.qreqn = 1'b0;
        fork
          env.apb.access_now(write, address, value, 4'hF, 1'b0, rdata, error, transfer_edge, waits);
          for (int c = 0; c < 40; c++) begin
            @(negedge vif.clk);
            #READ_TIME;
            if (vif.tready) tready_cycles++;
            if (!vif.qacceptn) accepted = 1'b1;
            if (vif.qdeny) denied = 1'b1;
          end
        join
        log.note($sformatf(
                 "%s: APB %s of 0x%04h in the first cycle: %0d wait states, PSLVERR %0d%s",
                 what,
                 write ? string'("write") : string'("read"),
                 address,
                 waits,
                 error,
                 write ? "" : $sformatf(
                     ", read 0x%08h", rdata
                 )
                 ));
        if (waits != 0 || error)
          log.fail($sformatf(
                   "%s: first APB access: %0d wait states, PSLVERR %0d", what, waits, error));
        if (!write && rdata != expected)
          log.fail($sformatf(
                   "%s: first APB read of 0x%04h gave 0x%08h, expected 0x%08h",
                   what,
                   address,
                   rdata,
                   expected
                   ));
        if (!accepted || denied)
          log.fail($sformatf(
                   "%s: Q-channel request from the first cycle: accepted %0d, denied %0d, expected accept",
                   what,
                   accepted,
                   denied
                   ));
        if (tready_cycles != 0 || env.stream.taken != 0)
          log.fail($sformatf(
                   "%s: TREADY high %0d cycles with no job, %0d beats taken",
                   what,
                   tready_cycles,
                   env.stream.taken
                   ));
        if (accepted)
          env.expect_read(REG_STATUS, STATUS_STOPPED, {what, ": STATUS in the stopped state"});
        q_release(what);
        // Check the registers after the reset
        if (write)
          env.expect_read(address, expected, $sformatf(
                          "%s: register written in the first cycle", what));
        env.expect_read(REG_STATUS, 0, {what, ": STATUS"});
        env.expect_read(REG_IRQ_STATUS, 0, {what, ": IRQ_STATUS"});
        env.expect_read(REG_KVALID, 0, {what, ": KVALID"});
        env.expect_read(REG_ERR_CAUSE, 0, {what, ": ERR_CAUSE"});
        env.expect_read(REG_CYCLES, 0, {what, ": job counter"});
        foreach (write_addresses[i])
        if (!write || write_addresses[i] != address)
          env.expect_read(write_addresses[i], 0, $sformatf(
                          "%s: register 0x%04h after reset", what, write_addresses[i]));
        if (env.stream.taken != 0)
          log.fail($sformatf("%s: the offered stream beat was taken", what));
        env.stream.clear();
        env.write(REG_IRQ_ENABLE, 0);
      end
      log.note("clean job after the resets");
      env.backpressure(1);
      env.load_kernels(job, env.board.kernels);
      env.job_on_case(frame_case, job, "job after the resets");
    endtask

    //-------------------------------------------------------------------------
    // Stream build
    //-------------------------------------------------------------------------
    task automatic test_stream_job();
      ngb_case  frame_case = env.load_case("mixed_80x80");
      ngb_job_t job = env.default_job(frame_case.width, frame_case.height);
      env.bring_up(job);
      env.backpressure(2);
      log.note("beats offered before START are not taken");
      env.arm_job(frame_case, job);
      env.wait_cycles(100);
      if (env.stream.taken != 0) log.fail("stream beats taken before START");
      log.note("frame followed by 10 beats that must not be taken");
      void'(env.board.predict(frame_case, job));
      env.arm_job(frame_case, job);
      for (int i = 0; i < 10; i++) env.stream.push_beat($urandom, 1'b0, i == 9);
      env.write_job(job);
      env.run_job(job, IRQ_DONE, "stream job");
      env.check_done(job, "stream job");
      if (env.stream.beats.size() != 10)
        log.fail(
            $sformatf(
            "%0d beats left in the source, expected the 10 after the frame", env.stream.beats.size()
            ));
    endtask

    task automatic test_stream_before_tuser();
      ngb_case  frame_case = env.load_case("mixed_64x64");
      ngb_job_t job = env.default_job(frame_case.width, frame_case.height);
      env.bring_up(job);
      env.backpressure(1);
      void'(env.board.predict(frame_case, job));
      env.arm_job(frame_case, job);
      env.stream.clear();
      for (int i = 0; i < 45; i++) env.stream.push_beat($urandom, 1'b0, i % 32 == 31);
      env.stream.push_frame(frame_case.frame, frame_case.width, frame_case.height);
      env.write_job(job);
      env.run_job(job, IRQ_DONE, "beats before TUSER");
      env.check_done(job, "beats before TUSER");
    endtask

    task automatic test_stream_malformed(string fault);
      ngb_case frame_case = env.load_case("mixed_64x64");
      ngb_job_t job = env.default_job(frame_case.width, frame_case.height);
      int unsigned aw_before;
      int unsigned index;
      env.bring_up(job);
      env.backpressure(1);
      void'(env.board.predict(frame_case, job));
      env.arm_job(frame_case, job);
      // Break the frame in line 5
      index = 5 * 32;
      case (fault)
        "tlast_missing": env.stream.beats[index+31].last = 1'b0;
        "tlast_early": env.stream.beats[index+17].last = 1'b1;
        default: env.stream.beats[index+9].user = 1'b1;
      endcase
      env.write_job(job);
      aw_before = env.aw_valid_cycles + env.w_valid_cycles;
      env.run_job(job, IRQ_ERROR, fault);
      env.expect_error(CAUSE_FRAME, 0, fault);
      if (env.aw_valid_cycles + env.w_valid_cycles != aw_before)
        log.fail($sformatf("%s: writes after a malformed frame", fault));
      if (vif.tready) log.fail($sformatf("%s: TREADY high after the job ended", fault));
      log.note($sformatf(
               "%s: %0d beats taken of %0d", fault, env.stream.taken, 32 * frame_case.height));
      env.write(REG_ERR_CAUSE, 0);
      env.stream.clear();
      env.stream.taken = 0;
      env.job_on_case(frame_case, job, "job after the malformed frame");
    endtask

    task automatic test_window_busy();
      ngb_case frame_case = env.load_case("noisy_160x240");
      ngb_job_t job = env.default_job(frame_case.width, frame_case.height);
      bit reached;
      bit error;
      bit [31:0] data;
      env.bring_up(job);
      env.backpressure(1);
      env.start_job(frame_case, job);
      foreach (JOB_PHASES[i]) begin
        env.wait_phase(JOB_PHASES[i], env.job_bound(job), reached);
        if (!reached) begin
          log.fail($sformatf("phase %0d not seen in STATUS", JOB_PHASES[i]));
          continue;
        end
        env.apb.write(WINDOW_BASE + 16 * (i * 37 % 400), 32'hDEAD_BEEF, error);
        if (!error) log.fail($sformatf("window write in phase %0d not refused", JOB_PHASES[i]));
        env.apb.read(WINDOW_BASE + 4 * i, data, error);
        if (!error) log.fail($sformatf("window read in phase %0d not refused", JOB_PHASES[i]));
        env.apb.write(REG_KVALID, 0, error);
        if (!error) log.fail($sformatf("KVALID write in phase %0d not refused", JOB_PHASES[i]));
      end
      env.wait_irq(env.job_bound(job), "window busy");
      env.expect_irq_status(IRQ_DONE, "window busy");
      env.check_done(job, "window busy");
      env.expect_read(REG_KVALID, 1, "KVALID after refused writes");
      env.job_on_case(frame_case, job, "job after the refused window writes");
    endtask

    task automatic test_window_idle();
      ngb_case frame_case = env.load_case("mixed_64x64");
      ngb_job_t job = env.default_job(frame_case.width, frame_case.height);
      bit [31:0] expected[int];
      bit [31:0] data;
      bit error;
      env.reset(8);
      log.note("KLOAD is refused in the stream build");
      env.write_refused(REG_CTRL, CMD_KLOAD, "KLOAD in the stream build");
      log.note("write the window from idle and read it back");
      env.write_window(env.board.kernels);
      env.expect_read(REG_KVALID, 0, "KVALID after window writes");
      for (int i = 0; i < KERNEL_BYTES / 4; i += 7) begin
        bit [31:0] word;
        for (int b = 0; b < 4; b++) word[8*b+:8] = env.board.kernels[4*i+b];
        env.expect_read(WINDOW_BASE + 4 * i, word, $sformatf("window word %0d", i));
      end
      log.note("partial strobes");
      env.write(WINDOW_BASE + 4 * 5, 32'hA1B2_C3D4, 4'b0110);
      begin
        bit [31:0] word;
        for (int b = 0; b < 4; b++) word[8*b+:8] = env.board.kernels[4*5+b];
        word[23:8] = 16'hB2C3;
        env.expect_read(WINDOW_BASE + 4 * 5, word, "window word after strobes 0110");
      end
      log.note("window accesses with a Q-channel request during the access");
      for (int i = 0; i < 6; i++) begin
        bit accepted = 1'b0;
        bit denied = 1'b0;
        bit [13:0] address = WINDOW_BASE + 4 * (100 + 13 * i);
        bit [31:0] value = 32'h1357_9BDF ^ (i * 32'h0101_0101);
        int transfer_sample = -1;
        int accept_sample = -1;
        fork
          env.apb.write(address, value, error, 4'hF);
          begin
            repeat (i % 3) @(negedge vif.clk);
            @(negedge vif.clk);
            vif.qreqn = 1'b0;
          end
          // Sample the transfer edge and the answer in one place
          for (int c = 0; c < 60 && !(accepted || denied) || c < 8; c++) begin
            @(negedge vif.clk);
            #READ_TIME;
            if (vif.psel && vif.penable && vif.pready) transfer_sample = c;
            if (!vif.qacceptn && accept_sample < 0) accept_sample = c;
            accepted = accepted || !vif.qacceptn;
            denied   = denied || vif.qdeny;
          end
        join
        if (error) log.fail($sformatf("window write %0d with a request got PSLVERR", i));
        if (accepted) log.note($sformatf("window write %0d: request accepted", i));
        else if (denied) log.note($sformatf("window write %0d: request denied", i));
        else log.fail("request during a window access unanswered");
        // Accepted at the edge of the PREADY cycle or earlier means decided during the access
        if (accepted && transfer_sample >= 0 && accept_sample <= transfer_sample + 1)
          log.fail($sformatf("window write %0d: request accepted while the access ran", i));
        if (transfer_sample < 0) log.fail($sformatf("window write %0d: transfer not seen", i));
        q_release("window access");
        env.expect_read(address, value, "window word written during a request");
      end
      log.note("restore the kernels and run a job");
      env.write_window(env.board.kernels);
      env.write(REG_KVALID, 1);
      env.job_on_case(frame_case, job, "job after window accesses");
    endtask

  endclass

endpackage
