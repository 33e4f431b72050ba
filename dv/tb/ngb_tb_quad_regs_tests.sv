// Ningbo-GFB quad-mode register tests
package ngb_tb_quad_regs_tests_pkg;
  import ngb_pkg::*;
  import ngb_tb_pkg::*;
  import ngb_tb_collide_tests_pkg::*;

  // Quad-mode registers, commands and bits
  localparam bit [13:0] REG_ODD_BASE = 14'h058;
  localparam bit [13:0] REG_ODD_SHIFT = 14'h05C;
  localparam bit [13:0] REG_ODD_KERNEL_BASE = 14'h060;
  localparam bit [31:0] CMD_KLOAD_ODD = 32'h8;
  localparam bit [31:0] MODE_BLEND = 32'h1;
  localparam bit [31:0] MODE_QUAD = 32'h2;
  localparam bit [31:0] KVALID_EVEN = 32'h1;
  localparam bit [31:0] KVALID_ODD = 32'h2;
  localparam bit [31:0] KVALID_BOTH = 32'h3;
  localparam bit [31:0] STATUS_KVALID_ODD = 32'h100;
  localparam bit [31:0] STATUS_PHASE = 32'hF0;

  // Windows of the 15-bit APB map
  localparam bit [14:0] EVEN_WINDOW = 15'h2000;
  localparam bit [14:0] EVEN_WINDOW_LAST = 15'h38FC;
  localparam bit [14:0] ODD_WINDOW = 15'h4000;
  localparam bit [14:0] ODD_WINDOW_LAST = 15'h58FC;
  localparam bit [14:0] REFUSED_FIRST = 15'h5900;
  localparam bit [14:0] REFUSED_LAST = 15'h7FFC;
  localparam int WINDOW_WORDS = KERNEL_BYTES / 4;

  // Odd output shift at which every odd byte is 0, because acc_o stays below 2^25
  localparam int unsigned ZERO_ODD_SHIFT = 26;

  // Quad-mode settings of a job
  typedef struct {
    bit quad;
    bit [31:0] odd_base;
    int unsigned odd_shift;
    bit [31:0] odd_kernel_base;
  } ngb_quad_t;

  class ngb_quad_regs_tests extends ngb_collide_tests;
`ifndef NGB_STREAM
    localparam bit [31:0] ODD_KERNEL_BASE_MASK = 32'hFFFF_FFFF;
`else
    // ODD_KERNEL_BASE reads 0 in the stream build
    localparam bit [31:0] ODD_KERNEL_BASE_MASK = 32'h0;
`endif
    byte unsigned odd_kernels[KERNEL_BYTES];

    function new(virtual ngb_tb_if vif);
      super.new(vif);
    endfunction

    // Tests of this class
    static function bit owns(string name);
      case (name)
        "quad_registers", "stream_quad_registers", "quad_shadow", "stream_quad_shadow",
            "quad_config_errors", "stream_quad_config_errors", "quad_kload", "quad_kload_errors",
            "quad_kload_commands", "quad_qchannel_kload", "quad_qchannel_start",
            "stream_quad_qchannel_start", "stream_quad_window", "stream_quad_window_busy":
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
      if (!env.board.load_kernels({env.case_directory, "/kernels.hex"})) env.finish();
      load_odd_set();
      env.cycle_limit = 4_000_000;
      case (test_name)
        "quad_registers", "stream_quad_registers": test_registers();
        "quad_shadow", "stream_quad_shadow": test_shadow();
        "quad_config_errors", "stream_quad_config_errors": test_config_errors();
        "quad_qchannel_start", "stream_quad_qchannel_start": test_qchannel_start();
`ifndef NGB_STREAM
        // Run the tests of this build and fail those of the other
        "quad_kload": test_kload();
        "quad_kload_errors": test_kload_errors();
        "quad_kload_commands": test_kload_commands();
        "quad_qchannel_kload": test_qchannel_kload_odd();
        "stream_quad_window", "stream_quad_window_busy": build_only("stream");
`else
        "stream_quad_window": test_window();
        "stream_quad_window_busy": test_window_busy();
        "quad_kload", "quad_kload_errors", "quad_kload_commands", "quad_qchannel_kload":
        build_only("memory");
`endif
        default: log.fail($sformatf("unknown quad register test '%s'", test_name));
      endcase
      env.wait_cycles(10);
      env.finish();
    endtask

    //-------------------------------------------------------------------------
    // Helpers
    //-------------------------------------------------------------------------
    // Read the odd kernel set
    task automatic load_odd_set();
      string path = {env.case_directory, "/kernels_odd.hex"};
      bit [63:0] words[$];
      int file = $fopen(path, "r");
      if (file == 0) begin
        log.fail($sformatf("%s not found, the odd kernel set is needed", path));
        env.finish();
      end
      $fclose(file);
      if (!read_hex_words(log, path, words)) env.finish();
      if (words.size() != KERNEL_BYTES / 8) begin
        log.fail($sformatf("%s holds %0d words, expected %0d", path, words.size(), KERNEL_BYTES / 8
                 ));
        env.finish();
      end
      foreach (words[w]) for (int i = 0; i < 8; i++) odd_kernels[8*w+i] = words[w][8*i+:8];
      log.note($sformatf("odd kernels from %s", path));
    endtask

    // Quad settings with the odd image right after the enhanced image
    function ngb_quad_t default_quad(ngb_job_t job);
      ngb_quad_t quad;
      quad.quad = 1'b1;
      quad.odd_base = job.image_base + job.width * job.height;
      quad.odd_shift = ZERO_ODD_SHIFT;
      // Cross a 4 KB boundary after the first beat
      quad.odd_kernel_base = 32'h0005_0FF8;
      return quad;
    endfunction

    task automatic wide_write(bit [14:0] address, bit [31:0] data, string what,
                              bit [3:0] strobe = 4'hF);
      bit [31:0] unused;
      bit error;
      env.apb.access(1'b1, address, data, strobe, unused, error);
      if (error) log.fail($sformatf("%s: write 0x%08h to 0x%04h got PSLVERR", what, data, address));
    endtask

    task automatic wide_expect_read(bit [14:0] address, bit [31:0] expected, string what);
      bit [31:0] data;
      bit error;
      env.apb.access(1'b0, address, 0, 4'h0, data, error);
      if (error) log.fail($sformatf("%s: read of 0x%04h got PSLVERR", what, address));
      else if (data != expected)
        log.fail($sformatf(
                 "%s: read 0x%08h from 0x%04h, expected 0x%08h", what, data, address, expected));
    endtask

    // Expect a write and a read of an address refused with PSLVERR
    task automatic wide_refused(bit [14:0] address, bit [31:0] data, string what);
      bit [31:0] rdata;
      bit error;
      env.apb.access(1'b1, address, data, 4'hF, rdata, error);
      if (!error) log.fail($sformatf("%s: write to 0x%04h was not refused", what, address));
      env.apb.access(1'b0, address, 0, 4'h0, rdata, error);
      if (!error) log.fail($sformatf("%s: read of 0x%04h was not refused", what, address));
    endtask

    // Expect a write and a read of an unmapped address to pass, the read giving 0
    task automatic wide_unmapped(bit [14:0] address);
      bit [31:0] data;
      bit error;
      env.apb.access(1'b1, address, 32'hFFFF_FFFF, 4'hF, data, error);
      if (error) log.fail($sformatf("write to unmapped 0x%04h got PSLVERR", address));
      env.apb.access(1'b0, address, 0, 4'h0, data, error);
      if (error || data != 0)
        log.fail($sformatf("read of unmapped 0x%04h: 0x%08h PSLVERR %0d", address, data, error));
    endtask

    // Read every register word below the kernel window
    task automatic read_registers(output bit [31:0] values[64]);
      for (int i = 0; i < 64; i++) env.read(14'(4 * i), values[i]);
    endtask

    task automatic expect_registers(bit [31:0] saved[64], string what);
      bit [31:0] after[64];
      read_registers(after);
      for (int i = 0; i < 64; i++)
        if (after[i] != saved[i])
          log.fail($sformatf(
                   "%s: register 0x%03h reads 0x%08h, was 0x%08h", what, 4 * i, after[i], saved[i]
                   ));
    endtask

    // Write the quad registers of a job after its other registers
    task automatic write_quad(ngb_job_t job, ngb_quad_t quad);
      env.write(REG_MODE, (quad.quad ? MODE_QUAD : 0) | (job.blend ? MODE_BLEND : 0));
      // Let the next write_job rewrite MODE
      env.mode_written = 1'b1;
      env.write(REG_ODD_BASE, quad.odd_base);
      env.write(REG_ODD_SHIFT, quad.odd_shift);
`ifndef NGB_STREAM
      env.write(REG_ODD_KERNEL_BASE, quad.odd_kernel_base);
`endif
    endtask

    // Arm the bus models for a job. With QUAD set the write model takes the odd image as rows
    // H to 2H - 1 of the image, so every odd byte must be written once too.
    function void arm_quad_job(ngb_case frame_case, ngb_job_t job, ngb_quad_t quad);
      env.arm_job(frame_case, job);
      if (!quad.quad) return;
      if (quad.odd_base != job.image_base + job.width * job.height)
        log.fail("the odd image must follow the enhanced image for the write model");
      env.writer.set_regions(job.image_base, job.width, 2 * job.height, job.map_base,
                             (job.width / 16) * (job.height / 16));
    endfunction

    task automatic prepare_quad_job(ngb_case frame_case, ngb_job_t job, ngb_quad_t quad);
      void'(env.board.predict(frame_case, job));
      arm_quad_job(frame_case, job, quad);
      env.write_job(job);
      write_quad(job, quad);
    endtask

    // Check the odd image: 0 in background blocks, and everywhere at ZERO_ODD_SHIFT. Return
    // the number of foreground pixels with a nonzero odd byte.
    function int unsigned check_odd(ngb_job_t job, ngb_quad_t quad, string what);
      int unsigned nonzero = 0;
      int unsigned wrong = 0;
      for (int unsigned i = 0; i < job.width * job.height; i++) begin
        int unsigned block = (i / job.width / 16) * (job.width / 16) + (i % job.width) / 16;
        byte unsigned seen = env.memory.read_byte(quad.odd_base + i);
        bit foreground = env.board.records[block][7];
        if (seen == 0) continue;
        if (foreground) nonzero++;
        if (!foreground || quad.odd_shift >= ZERO_ODD_SHIFT) begin
          wrong++;
          if (wrong <= 5)
            log.fail($sformatf(
                     "%s: odd byte (row %0d, col %0d) is %0d, expected 0 (%s block, ODD_SHIFT %0d)",
                     what,
                     i / job.width,
                     i % job.width,
                     seen,
                     foreground ? "foreground" : "background",
                     quad.odd_shift
                     ));
        end
      end
      if (wrong != 0) log.fail($sformatf("%s: %0d odd bytes not 0", what, wrong));
      return nonzero;
    endfunction

    // Check a job that ended with DONE, the odd image too when the shadow had QUAD set
    function void check_quad_done(ngb_job_t job, ngb_quad_t quad, string what);
      env.check_done(job, what);
      if (quad.quad) void'(check_odd(job, quad, what));
    endfunction

    // Run a job to its end and check it
    task automatic quad_job(ngb_case frame_case, ngb_job_t job, ngb_quad_t quad, string what);
      log.note($sformatf(
               "%s: %0d x %0d job on %s, QUAD %0d BLEND %0d",
               what,
               job.width,
               job.height,
               frame_case.name,
               quad.quad,
               job.blend
               ));
      prepare_quad_job(frame_case, job, quad);
      env.run_job(job, IRQ_DONE, what);
      check_quad_done(job, quad, what);
      env.expect_read(REG_STATUS, 0, {what, ": STATUS after the job"},
                      STATUS_BUSY | STATUS_KLOAD_BUSY);
    endtask

    // Word of a kernel set as the window holds it
    function bit [31:0] set_word(const ref byte unsigned kernels[KERNEL_BYTES], input int index);
      bit [31:0] word;
      for (int b = 0; b < 4; b++) word[8*b+:8] = kernels[4*index+b];
      return word;
    endfunction

    // Load the odd kernels: KLOAD_ODD in the memory build, the odd window in the stream build
    task automatic load_odd_kernels(ngb_quad_t quad);
`ifdef NGB_STREAM
      bit [31:0] kvalid;
      for (int i = 0; i < WINDOW_WORDS; i++)
      wide_write(ODD_WINDOW + 15'(4 * i), set_word(odd_kernels, i), "odd window");
      env.read(REG_KVALID, kvalid);
      env.write(REG_KVALID, kvalid | KVALID_ODD);
`else
      env.place_kernels(odd_kernels, quad.odd_kernel_base);
      env.reader.set_kernels(quad.odd_kernel_base);
      env.write(REG_ODD_KERNEL_BASE, quad.odd_kernel_base);
      env.write(REG_IRQ_ENABLE, 32'hF);
      env.write(REG_CTRL, CMD_KLOAD_ODD);
      env.wait_irq(40000, "odd kernel load");
      env.expect_irq_status(IRQ_KLOAD_DONE, "odd kernel load");
      if (env.reader.unread_kernel_bytes() != 0)
        log.fail($sformatf("odd kernel load left %0d bytes unread", env.reader.unread_kernel_bytes()
                 ));
`endif
      env.expect_read(REG_STATUS, STATUS_KVALID_ODD, "STATUS.KVALID_ODD after the odd load",
                      STATUS_KVALID_ODD);
    endtask

    // Reset, load both kernel sets
    task automatic bring_up_quad(ngb_job_t job, ngb_quad_t quad);
      env.bring_up(job);
      load_odd_kernels(quad);
      env.expect_read(REG_KVALID, KVALID_BOTH, "KVALID after both loads");
    endtask

    // Load the stripes and bring the design up with both kernel sets for a 64x64 quad job
    task automatic bring_up_quad_stripes(output ngb_case frame_case, output ngb_job_t job,
                                         output ngb_quad_t quad);
      frame_case = env.load_case("stripes_030_64x64");
      job = env.default_job(64, 64);
      quad = default_quad(job);
      bring_up_quad(job, quad);
      env.backpressure(0);
    endtask

    //-------------------------------------------------------------------------
    // Reset values, read-back, strobes and the refused range
    //-------------------------------------------------------------------------
    // Check one read-write register with all ones, a pattern, zero and partial strobes
    task automatic field_case(bit [13:0] address, bit [31:0] mask, string name);
      bit [31:0] expected;
      env.write(address, 32'hFFFF_FFFF);
      env.expect_read(address, mask, {name, " all ones"});
      env.write(address, 32'h5A5A_A5A5);
      env.expect_read(address, 32'h5A5A_A5A5 & mask, {name, " pattern"});
      env.write(address, 0);
      env.expect_read(address, 0, {name, " zero"});
      env.write(address, 32'h1122_3344);
      env.write(address, 32'hAABB_CCDD, 4'b0101);
      expected = 32'h11BB_33DD;
      env.expect_read(address, expected & mask, {name, " after strobes 0101"});
      env.write(address, 32'hEEFF_0099, 4'b1010);
      expected = 32'hEEBB_00DD;
      env.expect_read(address, expected & mask, {name, " after strobes 1010"});
      env.write(address, 32'h0000_0000, 4'b0000);
      env.expect_read(address, expected & mask, {name, " after strobes 0000"});
      env.expect_read(address | 14'h3, expected & mask, {name, " with address bits 1:0 set"});
      env.write(address, 0);
    endtask

    task automatic test_registers();
      bit [31:0] saved[64];
      bit error;
      bit [14:0] refused[$];
      bit [14:0] unmapped[3] = '{15'h3900, 15'h3904, 15'h3FFC};
      env.reset(8);

      log.note("reset values of the quad-mode registers and bits");
      env.expect_read(REG_MODE, 0, "MODE reset");
      env.expect_read(REG_ODD_BASE, 0, "ODD_BASE reset");
      env.expect_read(REG_ODD_SHIFT, 0, "ODD_SHIFT reset");
      env.expect_read(REG_ODD_KERNEL_BASE, 0, "ODD_KERNEL_BASE reset");
      env.expect_read(REG_KVALID, 0, "KVALID reset");
      env.expect_read(REG_STATUS, 0, "STATUS reset");

      log.note("read-back with strobes");
      field_case(REG_MODE, MODE_BLEND | MODE_QUAD | MODE_THIN, "MODE");
      field_case(REG_ODD_BASE, 32'hFFFF_FFFF, "ODD_BASE");
      field_case(REG_ODD_SHIFT, 32'h0000_001F, "ODD_SHIFT");
      field_case(REG_ODD_KERNEL_BASE, ODD_KERNEL_BASE_MASK, "ODD_KERNEL_BASE");
      field_case(REG_KVALID, KVALID_BOTH, "KVALID");

      log.note("STATUS.KVALID and STATUS.KVALID_ODD follow the two KVALID bits");
      for (int value = 0; value < 4; value++) begin
        bit [31:0] status_bits = (value[0] ? STATUS_KVALID : 0) | (value[1] ? STATUS_KVALID_ODD : 0);
        env.write(REG_KVALID, value);
        env.expect_read(REG_KVALID, value, $sformatf("KVALID after writing %0d", value));
        env.expect_read(REG_STATUS, status_bits, $sformatf("STATUS with KVALID %0d", value));
      end
      env.write(REG_KVALID, 0);

      log.note("the quad registers and their neighbours are independent");
      env.write(REG_KERNEL_BASE, 32'h1357_9BDF);
      env.write(REG_MODE, 32'hFFFF_FFFF);
      env.write(REG_ODD_BASE, 32'h2468_ACE0);
      env.write(REG_ODD_SHIFT, 32'h15);
      env.write(REG_ODD_KERNEL_BASE, 32'h0F0F_0F08);
`ifndef NGB_STREAM
      env.expect_read(REG_KERNEL_BASE, 32'h1357_9BDF, "KERNEL_BASE beside the quad registers");
      env.expect_read(REG_ODD_KERNEL_BASE, 32'h0F0F_0F08, "ODD_KERNEL_BASE");
`else
      env.expect_read(REG_KERNEL_BASE, 0, "KERNEL_BASE in the stream build");
      env.expect_read(REG_ODD_KERNEL_BASE, 0, "ODD_KERNEL_BASE in the stream build");
`endif
      env.expect_read(REG_MODE, MODE_BLEND | MODE_QUAD | MODE_THIN,
                      "MODE beside the quad registers");
      env.expect_read(REG_ODD_BASE, 32'h2468_ACE0, "ODD_BASE beside the other registers");
      env.expect_read(REG_ODD_SHIFT, 32'h15, "ODD_SHIFT beside the other registers");
      for (bit [13:0] a = 14'h074; a <= 14'h07C; a += 4) begin
        env.write(a, 32'hFFFF_FFFF);
        env.expect_read(a, 0, "unmapped word after the thinning registers");
      end
      env.expect_read(REG_ODD_KERNEL_BASE, 32'h0F0F_0F08 & ODD_KERNEL_BASE_MASK,
                      "ODD_KERNEL_BASE after unmapped writes");
      env.expect_read(REG_STATUS, 0, "STATUS after the quad registers are written");

      log.note("commands with KLOAD_ODD and another bit are refused");
      env.write_refused(REG_CTRL, CMD_KLOAD_ODD | CMD_START, "KLOAD_ODD and START");
      env.write_refused(REG_CTRL, CMD_KLOAD_ODD | CMD_KLOAD, "KLOAD_ODD and KLOAD");
      env.write_refused(REG_CTRL, CMD_KLOAD_ODD | CMD_ABORT, "KLOAD_ODD and ABORT");
      env.write_refused(REG_CTRL, 32'hF, "all four command bits");
      env.expect_read(REG_STATUS, 0, "STATUS after refused commands",
                      STATUS_BUSY | STATUS_KLOAD_BUSY | STATUS_PHASE);
      env.expect_read(REG_IRQ_STATUS, 0, "IRQ_STATUS after refused commands");
      env.apb.write(REG_CTRL, CMD_KLOAD_ODD, error, 4'b1110);
      if (error) log.fail("CTRL write of KLOAD_ODD without strobe 0 got PSLVERR");
      env.expect_read(REG_STATUS, 0, "STATUS after KLOAD_ODD without strobe 0",
                      STATUS_BUSY | STATUS_KLOAD_BUSY | STATUS_PHASE);
`ifdef NGB_STREAM
      log.note("KLOAD_ODD is refused in the stream build");
      env.write(REG_KVALID, KVALID_BOTH);
      env.write(REG_IRQ_ENABLE, 32'hF);
      env.write_refused(REG_CTRL, CMD_KLOAD_ODD, "KLOAD_ODD in the stream build");
      env.expect_read(REG_STATUS, STATUS_KVALID | STATUS_KVALID_ODD,
                      "STATUS after a refused KLOAD_ODD");
      env.expect_read(REG_KVALID, KVALID_BOTH, "KVALID after a refused KLOAD_ODD");
      env.wait_cycles(20);
      env.expect_read(REG_IRQ_STATUS, 0, "IRQ_STATUS after a refused KLOAD_ODD");
      env.write(REG_KVALID, 0);
      env.write(REG_IRQ_ENABLE, 0);
`endif

      // Give START something to fail on, so an alias that started a job would show ERROR
      env.write(REG_WIDTH, 48);
      env.write(REG_HEIGHT, 64);
      env.write(REG_IRQ_ENABLE, 32'h5);
      env.write(REG_FILL_VALUE, 32'h77);
      read_registers(saved);

      log.note("the refused range 0x5900 to 0x7FFF answers PSLVERR in both builds");
      refused.push_back(REFUSED_FIRST);
      refused.push_back(REFUSED_FIRST + 15'h4);
      refused.push_back(15'h6000);
      refused.push_back(15'h6004);
      refused.push_back(15'h6014);
      refused.push_back(15'h78FC);
      refused.push_back(15'h7FF8);
      refused.push_back(REFUSED_LAST);
      for (int a = int'(REFUSED_FIRST) + 'h100; a < int'(REFUSED_LAST); a += 'h3F4)
        refused.push_back(15'(a));
      foreach (refused[i]) wide_refused(refused[i], 32'hFFFF_FFFF, "refused range");
      expect_registers(saved, "after accesses to the refused range");

      log.note("an unmapped address below 0x4000 still reads 0 without PSLVERR");
      foreach (unmapped[i]) wide_unmapped(unmapped[i]);
      expect_registers(saved, "after accesses just past the even window");

`ifndef NGB_STREAM
      log.note("both kernel windows are refused in the memory build");
      wide_refused(EVEN_WINDOW, 32'h1234_5678, "even window start");
      wide_refused(EVEN_WINDOW_LAST, 32'h1234_5678, "even window end");
      wide_refused(ODD_WINDOW, 32'h1234_5678, "odd window start");
      wide_refused(ODD_WINDOW + 15'h1230, 32'h1234_5678, "odd window middle");
      wide_refused(ODD_WINDOW_LAST, 32'h1234_5678, "odd window end");

      log.note("the old 14-bit aliases of the registers are refused and change nothing");
      wide_refused(ODD_WINDOW + REG_CTRL, CMD_START, "alias of CTRL");
      wide_refused(ODD_WINDOW + REG_KVALID, KVALID_BOTH, "alias of KVALID");
      wide_refused(ODD_WINDOW + REG_MODE, 32'h3, "alias of MODE");
      wide_refused(ODD_WINDOW + REG_IRQ_STATUS, 32'hF, "alias of IRQ_STATUS");
      wide_refused(ODD_WINDOW + REG_ERR_CAUSE, 0, "alias of ERR_CAUSE");
      wide_refused(ODD_WINDOW + REG_WIDTH, 64, "alias of WIDTH");
      wide_refused(ODD_WINDOW + REG_ODD_BASE, 32'hFFFF_FFF8, "alias of ODD_BASE");
      env.wait_cycles(10);
      expect_registers(saved, "after accesses to the kernel windows");
`endif
      env.write(REG_WIDTH, 0);
      env.write(REG_HEIGHT, 0);
      env.write(REG_IRQ_ENABLE, 0);
    endtask

    //-------------------------------------------------------------------------
    // MODE.QUAD, ODD_BASE and ODD_SHIFT shadowed at START
    //-------------------------------------------------------------------------
    // Write MODE, ODD_BASE and ODD_SHIFT on the edges just before START and just after it,
    // with no wait state between the accesses
    task automatic shadow_case(ngb_case frame_case, ngb_job_t job, ngb_quad_t shadow,
                               ngb_quad_t after, bit rewrite_late, string what);
      bit error;
      bit [31:0] rdata;
      int unsigned edge_at;
      int unsigned start_edge;
      ngb_quad_t earlier = after;
      log.note($sformatf(
               "%s: shadow QUAD %0d ODD_SHIFT %0d, rewritten to QUAD %0d ODD_SHIFT %0d",
               what,
               shadow.quad,
               shadow.odd_shift,
               after.quad,
               after.odd_shift
               ));
      void'(env.board.predict(frame_case, job));
      arm_quad_job(frame_case, job, shadow);
      env.write_job(job);
      // Leave the other values in the registers until the last edges before START
      write_quad(job, earlier);
      env.write(REG_IRQ_ENABLE, 32'hF);
      env.apb.access_at(1'b1, REG_ODD_BASE, shadow.odd_base, 4'hF, log.cycle + 4, 1'b1, rdata,
                        error, edge_at);
      env.apb.access_at(1'b1, REG_ODD_SHIFT, shadow.odd_shift, 4'hF, edge_at + 2, 1'b1, rdata,
                        error, edge_at);
      env.apb.access_at(1'b1, REG_MODE, shadow.quad ? MODE_QUAD : 0, 4'hF, edge_at + 2, 1'b1, rdata,
                        error, edge_at);
      env.apb.access_at(1'b1, REG_CTRL, CMD_START, 4'hF, edge_at + 2, 1'b1, rdata, error,
                        start_edge);
      if (error) log.fail($sformatf("%s: START refused", what));
      env.apb.access_at(1'b1, REG_MODE, after.quad ? MODE_QUAD : 0, 4'hF, start_edge + 2, 1'b1,
                        rdata, error, edge_at);
      env.apb.access_at(1'b1, REG_ODD_BASE, after.odd_base, 4'hF, edge_at + 2, 1'b1, rdata, error,
                        edge_at);
      env.apb.access_at(1'b1, REG_ODD_SHIFT, after.odd_shift, 4'hF, edge_at + 2, 1'b0, rdata, error,
                        edge_at);
      if (rewrite_late) begin
        env.wait_cycles(1500);
        write_quad(job, after);
      end
      env.wait_irq(env.job_bound(job), what);
      env.expect_irq_status(IRQ_DONE, what);
      check_quad_done(job, shadow, what);
      env.expect_read(REG_MODE, after.quad ? MODE_QUAD : 0, {what, ": MODE read back"});
      env.expect_read(REG_ODD_BASE, after.odd_base, {what, ": ODD_BASE read back"});
      env.expect_read(REG_ODD_SHIFT, after.odd_shift, {what, ": ODD_SHIFT read back"});
    endtask

    task automatic test_shadow();
      ngb_case frame_case;
      ngb_job_t job;
      ngb_quad_t zero;
      ngb_quad_t other;
      ngb_quad_t plain;
      ngb_quad_t full;
      int unsigned nonzero;
      bring_up_quad_stripes(frame_case, job, zero);
      env.backpressure(1);
      // An odd image written at other.odd_base would fall outside the regions of the write model
      other = zero;
      other.odd_base = 32'h000C_0000;
      other.odd_shift = 0;
      plain = other;
      plain.quad = 1'b0;
      full = zero;
      full.odd_shift = 0;

      shadow_case(frame_case, job, zero, plain, 1'b1, "QUAD cleared after START");
      shadow_case(frame_case, job, zero, other, 1'b0, "ODD_BASE and ODD_SHIFT changed after START");
      // With QUAD clear in the shadow the write model takes no odd byte
      plain = zero;
      plain.quad = 1'b0;
      shadow_case(frame_case, job, plain, zero, 1'b1, "QUAD set after START");

      log.note("ODD_SHIFT 0 in the shadow, 26 written after START");
      shadow_case(frame_case, job, full, zero, 1'b1, "ODD_SHIFT raised after START");
      nonzero = check_odd(job, full, "ODD_SHIFT 0");
      log.note($sformatf(
               "ODD_SHIFT 0: %0d foreground pixels of %0d have a nonzero odd byte",
               nonzero,
               256 * env.board.foreground_blocks()
               ));
      if (2 * nonzero < 256 * env.board.foreground_blocks())
        log.fail("ODD_SHIFT 0 in the shadow: fewer than half the foreground odd bytes are nonzero");

      log.note("MODE.BLEND and MODE.QUAD together");
      job.blend = 1'b1;
      quad_job(frame_case, job, zero, "blend and quad job");
      job.blend = 1'b0;
      quad_job(frame_case, job, zero, "plain quad job after it");
    endtask

    //-------------------------------------------------------------------------
    // KERNELS and ALIGN at START with QUAD set
    //-------------------------------------------------------------------------
    task automatic config_case(ngb_job_t job, ngb_quad_t quad, bit [31:0] kvalid, bit [3:0] cause,
                               string what);
      int unsigned ar_before = env.ar_valid_cycles;
      int unsigned aw_before = env.aw_valid_cycles + env.w_valid_cycles;
      env.write(REG_IRQ_STATUS, 32'hF);
      env.write(REG_ERR_CAUSE, 0);
      env.write_job(job);
      write_quad(job, quad);
      env.write(REG_KVALID, kvalid);
      env.start_with_config_error(what);
      env.expect_error(cause, 0, what);
      env.expect_read(REG_STATUS, 0, {what, ": STATUS idle"}, STATUS_BUSY | STATUS_PHASE);
      env.expect_read(REG_KVALID, kvalid, {what, ": KVALID"});
      if (env.ar_valid_cycles != ar_before || env.aw_valid_cycles + env.w_valid_cycles != aw_before)
        log.fail($sformatf("%s: bus traffic after a configuration error", what));
    endtask

    task automatic test_config_errors();
      ngb_case   frame_case;
      ngb_job_t  job;
      ngb_job_t  bad;
      ngb_quad_t quad;
      ngb_quad_t odd;
      bring_up_quad_stripes(frame_case, job, quad);

      log.note("KERNELS with QUAD set and KVALID.ODD clear");
      for (int blend = 0; blend < 2; blend++) begin
        bad = job;
        bad.blend = blend[0];
        config_case(bad, quad, KVALID_EVEN, CAUSE_KERNELS, $sformatf("BLEND %0d, KVALID 1", blend));
        config_case(bad, quad, KVALID_ODD, CAUSE_KERNELS, $sformatf("BLEND %0d, KVALID 2", blend));
        config_case(bad, quad, 0, CAUSE_KERNELS, $sformatf("BLEND %0d, KVALID 0", blend));
      end

      log.note("ALIGN on ODD_BASE with QUAD set");
      for (int bit_index = 0; bit_index < 3; bit_index++) begin
        odd = quad;
        odd.odd_base = quad.odd_base | (1 << bit_index);
        config_case(job, odd, KVALID_BOTH, CAUSE_ALIGN, $sformatf("ODD_BASE bit %0d", bit_index));
      end
      bad = job;
      bad.blend = 1'b1;
      config_case(bad, odd, KVALID_BOTH, CAUSE_ALIGN, "ODD_BASE bit 2 in blend mode");
      bad = job;
      bad.image_base = job.image_base | 4;
      config_case(bad, quad, KVALID_BOTH, CAUSE_ALIGN, "IMAGE_BASE bit 2 with QUAD set");

      log.note("check order SIZE, ALIGN, KERNELS with QUAD set");
      odd = quad;
      odd.odd_base = quad.odd_base | 1;
      bad = job;
      bad.width = 48;
      config_case(bad, odd, KVALID_EVEN, CAUSE_SIZE, "SIZE before ALIGN on ODD_BASE and KERNELS");
      bad = job;
      bad.height = 72;
      config_case(bad, odd, KVALID_BOTH, CAUSE_SIZE, "SIZE before ALIGN on ODD_BASE");
      config_case(job, odd, KVALID_EVEN, CAUSE_ALIGN, "ALIGN on ODD_BASE before KERNELS");
      config_case(job, odd, 0, CAUSE_ALIGN, "ALIGN on ODD_BASE before KERNELS, KVALID 0");
      config_case(job, quad, KVALID_EVEN, CAUSE_KERNELS, "KERNELS after the other checks");
      env.write(REG_ERR_CAUSE, 0);
      env.write(REG_IRQ_STATUS, 32'hF);

      log.note("with QUAD clear neither KVALID.ODD nor ODD_BASE is checked");
      odd.quad = 1'b0;
      odd.odd_base = quad.odd_base | 5;
      env.write(REG_KVALID, KVALID_EVEN);
      quad_job(frame_case, job, odd, "QUAD clear, KVALID.ODD clear, ODD_BASE misaligned");
      bad = job;
      bad.blend = 1'b1;
      quad_job(frame_case, bad, odd, "blend job, QUAD clear, KVALID.ODD clear");
      env.expect_read(REG_KVALID, KVALID_EVEN, "KVALID after the jobs");
      env.expect_read(REG_ERR_CAUSE, 0, "ERR_CAUSE after the jobs");

      log.note("with KVALID.ODD set again the quad job runs");
      env.write(REG_KVALID, KVALID_BOTH);
      quad_job(frame_case, job, quad, "quad job after the checks");
    endtask

    //-------------------------------------------------------------------------
    // Q-channel request on the cycle a quad job starts
    //-------------------------------------------------------------------------
    task automatic test_qchannel_start();
      ngb_case frame_case;
      ngb_job_t job;
      ngb_quad_t quad;
      bit same_seen = 1'b0;
      bring_up_quad_stripes(frame_case, job, quad);
      log.note("START of a quad job while a request is decided, over a range of offsets");
      for (int offset = 0; offset < 9; offset++) begin
        bit refused;
        bit same_edge;
        prepare_quad_job(frame_case, job, quad);
        env.write(REG_IRQ_ENABLE, 32'hF);
        race_request(CMD_START, "START", "the START", $sformatf("offset %0d: request", offset),
                     offset, refused, same_edge);
        if (same_edge) same_seen = 1'b1;
        if (!refused) begin
          env.wait_idle(env.job_bound(job), "quad job started against a request");
          env.expect_read(REG_IRQ_STATUS, IRQ_DONE, "quad job started against a request");
          check_quad_done(job, quad, $sformatf(
                          "quad job started against a request, offset %0d", offset));
        end
        env.write(REG_IRQ_STATUS, 32'hF);
      end
      if (!same_seen)
        log.fail("no request was decided at the edge of the START transfer, the check did not run");
      quad_job(frame_case, job, quad, "quad job after the requests");
    endtask

`ifndef NGB_STREAM
    //-------------------------------------------------------------------------
    // KLOAD_ODD
    //-------------------------------------------------------------------------
    // Run KLOAD_ODD from a given KVALID and check the bits, the status and the bursts
    task automatic kload_odd_case(ngb_quad_t quad, bit [31:0] kvalid, string what);
      bit [31:0] status;
      int unsigned bursts_before = env.reader.ar_count;
      log.note($sformatf(
               "%s: KLOAD_ODD from 0x%08h with KVALID %0d", what, quad.odd_kernel_base, kvalid));
      env.place_kernels(odd_kernels, quad.odd_kernel_base);
      env.reader.set_kernels(quad.odd_kernel_base);
      env.write(REG_KVALID, kvalid);
      env.write(REG_ODD_KERNEL_BASE, quad.odd_kernel_base);
      env.write(REG_IRQ_ENABLE, 32'hF);
      env.write(REG_CTRL, CMD_KLOAD_ODD);
      env.read(REG_STATUS, status);
      if (status[0] || !status[1] || status[2] != kvalid[0] || status[8] || status[7:4] != PHASE_KLOAD)
        log.fail($sformatf(
                 "%s: STATUS 0x%0h during KLOAD_ODD, expected KLOAD_BUSY, phase 10, KVALID %0d, KVALID_ODD 0",
                 what,
                 status,
                 kvalid[0]
                 ));
      env.expect_read(REG_KVALID, kvalid & KVALID_EVEN, {what, ": KVALID during the load"});
      env.wait_irq(40000, what);
      env.expect_irq_status(IRQ_KLOAD_DONE, what);
      env.expect_read(REG_ERR_CAUSE, 0, {what, ": ERR_CAUSE"});
      env.expect_read(REG_KVALID, (kvalid & KVALID_EVEN) | KVALID_ODD, {what, ": KVALID after"});
      env.expect_read(REG_STATUS, (kvalid[0] ? STATUS_KVALID : 0) | STATUS_KVALID_ODD, {
                      what, ": STATUS after"});
      if (env.reader.unread_kernel_bytes() != 0)
        log.fail($sformatf(
                 "%s: %0d odd kernel bytes not read", what, env.reader.unread_kernel_bytes()));
      if (env.reader.bursts.size() != 0)
        log.fail($sformatf(
                 "%s: %0d read bursts outstanding after the load", what, env.reader.bursts.size()));
      log.note($sformatf("%s: %0d read bursts", what, env.reader.ar_count - bursts_before));
    endtask

    // KLOAD or KLOAD_ODD with a misaligned base
    task automatic kload_align_case(bit [31:0] command, bit [31:0] kvalid, bit [31:0] base,
                                    string what);
      int unsigned ar_before = env.ar_valid_cycles;
      bit [31:0] own = command == CMD_KLOAD_ODD ? KVALID_ODD : KVALID_EVEN;
      env.write(REG_IRQ_STATUS, 32'hF);
      env.write(REG_ERR_CAUSE, 0);
      env.write(REG_KVALID, kvalid);
      env.write(command == CMD_KLOAD_ODD ? REG_ODD_KERNEL_BASE : REG_KERNEL_BASE, base);
      env.write(REG_CTRL, command);
      env.wait_irq(50, what);
      env.expect_irq_status(IRQ_KLOAD_DONE | IRQ_ERROR, what);
      env.expect_error(CAUSE_ALIGN, 0, what);
      env.expect_read(REG_KVALID, kvalid & ~own, {what, ": KVALID"});
      if (env.ar_valid_cycles != ar_before) log.fail($sformatf("%s: read traffic", what));
      env.write(REG_ERR_CAUSE, 0);
    endtask

    // ABORT at a number of edges after KLOAD_ODD, which must be ignored
    task automatic kload_abort_case(ngb_quad_t quad, int unsigned lead);
      string what = $sformatf("ABORT %0d edges after KLOAD_ODD", lead);
      bit error;
      bit [31:0] rdata;
      int unsigned kload_edge;
      int unsigned abort_edge;
      env.reader.set_kernels(quad.odd_kernel_base);
      env.write(REG_KVALID, KVALID_EVEN);
      env.apb.access_at(1'b1, REG_CTRL, CMD_KLOAD_ODD, 4'hF, log.cycle + 4, lead == 2, rdata, error,
                        kload_edge);
      if (error) log.fail($sformatf("%s: KLOAD_ODD refused", what));
      env.apb.access_at(1'b1, REG_CTRL, CMD_ABORT, 4'hF, kload_edge + lead, 1'b0, rdata, error,
                        abort_edge);
      if (error) log.fail($sformatf("%s: ABORT got PSLVERR", what));
      env.expect_read(REG_STATUS, STATUS_KLOAD_BUSY, {what, ": still loading"}, STATUS_KLOAD_BUSY);
      env.wait_irq(40000, what);
      env.expect_irq_status(IRQ_KLOAD_DONE, what);
      env.expect_read(REG_KVALID, KVALID_BOTH, {what, ": KVALID"});
      env.expect_read(REG_ERR_CAUSE, 0, {what, ": ERR_CAUSE"});
      if (env.reader.unread_kernel_bytes() != 0)
        log.fail($sformatf(
                 "%s: %0d odd kernel bytes not read", what, env.reader.unread_kernel_bytes()));
    endtask

    task automatic test_kload();
      ngb_case frame_case = env.load_case("stripes_030_64x64");
      ngb_job_t job = env.default_job(64, 64);
      ngb_quad_t quad = default_quad(job);
      bit [31:0] other_base = quad.odd_kernel_base + 32'h0001_0000;
      ngb_error_range_t range;
      int unsigned kload_edge;
      int unsigned base_edge;
      int unsigned kvalid_edge;
      bit error;
      bit [31:0] rdata;
      env.reset(8);
      env.backpressure(2);

      kload_odd_case(quad, KVALID_EVEN, "KVALID.EVEN set");
      kload_odd_case(quad, 0, "KVALID.EVEN clear");
      kload_odd_case(quad, KVALID_BOTH, "both bits set");
      env.backpressure(0);

      log.note("ALIGN checks the base of the load only");
      for (int bit_index = 0; bit_index < 3; bit_index++) begin
        kload_align_case(CMD_KLOAD_ODD, KVALID_BOTH, quad.odd_kernel_base | (1 << bit_index),
                         $sformatf("KLOAD_ODD, ODD_KERNEL_BASE bit %0d", bit_index));
      end
      kload_align_case(CMD_KLOAD_ODD, KVALID_ODD, quad.odd_kernel_base | 4,
                       "KLOAD_ODD with KVALID.EVEN clear");
      env.write(REG_KERNEL_BASE, job.kernel_base | 4);
      kload_odd_case(quad, KVALID_EVEN, "KERNEL_BASE misaligned");
      env.write(REG_ODD_KERNEL_BASE, quad.odd_kernel_base | 2);
      kload_align_case(CMD_KLOAD, KVALID_BOTH, job.kernel_base | 4, "KLOAD, KERNEL_BASE bit 2");
      env.expect_read(REG_ODD_KERNEL_BASE, quad.odd_kernel_base | 2, "ODD_KERNEL_BASE kept");
      log.note("KLOAD succeeds with ODD_KERNEL_BASE misaligned");
      env.write(REG_KVALID, KVALID_ODD);
      env.load_kernels(job, env.board.kernels);
      env.expect_read(REG_KVALID, KVALID_BOTH, "KVALID after KLOAD");

      log.note("ABORT during KLOAD_ODD is ignored");
      env.write(REG_ODD_KERNEL_BASE, quad.odd_kernel_base);
      env.reader.latency_min = 20;
      env.reader.latency_max = 20;
      kload_abort_case(quad, 2);
      kload_abort_case(quad, 40);
      kload_abort_case(quad, 300);

      log.note("ODD_KERNEL_BASE and KVALID written on the first edges after KLOAD_ODD");
      // Fail every read of the other base, so a load that followed it would end with ERROR
      range.low  = other_base;
      range.high = other_base + KERNEL_BYTES - 1;
      range.resp = AXI_RESP_SLVERR;
      env.reader.error_ranges.push_back(range);
      env.reader.set_kernels(quad.odd_kernel_base);
      env.write(REG_KVALID, KVALID_BOTH);
      env.apb.access_at(1'b1, REG_CTRL, CMD_KLOAD_ODD, 4'hF, log.cycle + 4, 1'b1, rdata, error,
                        kload_edge);
      if (error) log.fail("KLOAD_ODD got PSLVERR");
      env.apb.access_at(1'b1, REG_ODD_KERNEL_BASE, other_base, 4'hF, kload_edge + 2, 1'b1, rdata,
                        error, base_edge);
      if (error) log.fail("ODD_KERNEL_BASE write during the load got PSLVERR");
      env.apb.access_at(1'b1, REG_KVALID, KVALID_BOTH, 4'hF, base_edge + 2, 1'b0, rdata, error,
                        kvalid_edge);
      if (!error) log.fail("KVALID write of 3 during KLOAD_ODD was not refused");
      env.expect_read(REG_KVALID, KVALID_EVEN, "KVALID after a refused write during KLOAD_ODD");
      env.write_refused(REG_KVALID, 0, "KVALID write of 0 during KLOAD_ODD");
      env.expect_read(REG_ODD_KERNEL_BASE, other_base, "ODD_KERNEL_BASE read back during the load");
      env.wait_irq(40000, "KLOAD_ODD after the writes");
      env.expect_irq_status(IRQ_KLOAD_DONE, "KLOAD_ODD after the writes");
      env.expect_read(REG_ERR_CAUSE, 0, "ERR_CAUSE after KLOAD_ODD");
      env.expect_read(REG_KVALID, KVALID_BOTH, "KVALID after KLOAD_ODD");
      if (env.reader.unread_kernel_bytes() != 0)
        log.fail($sformatf(
                 "%0d odd kernel bytes not read from the base written before KLOAD_ODD",
                 env.reader.unread_kernel_bytes()
                 ));
      env.reader.error_ranges.delete();
      env.reader.latency_min = 1;
      env.reader.latency_max = 1;
      env.write(REG_ODD_KERNEL_BASE, quad.odd_kernel_base);

      log.note("jobs on the loaded kernel sets");
      quad_job(frame_case, job, quad, "quad job after KLOAD_ODD");
      quad.quad = 1'b0;
      quad_job(frame_case, job, quad, "plain job after KLOAD_ODD");
    endtask

    //-------------------------------------------------------------------------
    // KLOAD_ODD errors
    //-------------------------------------------------------------------------
    typedef enum int {
      ODD_ERROR_SLVERR,
      ODD_ERROR_DECERR,
      ODD_ERROR_EARLY_LAST,
      ODD_ERROR_MISSING_LAST
    } odd_error_e;

    function string odd_error_name(odd_error_e fault);
      case (fault)
        ODD_ERROR_SLVERR: return "SLVERR";
        ODD_ERROR_DECERR: return "DECERR";
        ODD_ERROR_EARLY_LAST: return "early RLAST";
        default: return "RLAST missing on the last beat";
      endcase
    endfunction

    task automatic kload_error_case(ngb_case frame_case, ngb_job_t job, ngb_quad_t quad,
                                    odd_error_e fault, bit even_valid);
      string what = $sformatf(
          "KLOAD_ODD with %s, KVALID.EVEN %0d", odd_error_name(fault), even_valid
      );
      bit [31:0] address = quad.odd_kernel_base + 8 * log.between(100, 700);
      bit [31:0] expected_address;
      bit [3:0] expected_cause;
      int unsigned reads_before;
      log.note($sformatf("%s, burst reaching 0x%08h", what, address));
      env.place_kernels(odd_kernels, quad.odd_kernel_base);
      env.reader.set_kernels(quad.odd_kernel_base);
      case (fault)
        ODD_ERROR_SLVERR: env.reader.error_ranges.push_back(beat_error(address, AXI_RESP_SLVERR));
        ODD_ERROR_DECERR: env.reader.error_ranges.push_back(beat_error(address, AXI_RESP_DECERR));
        ODD_ERROR_EARLY_LAST:
        env.reader.arm_fault(READ_FAULT_EARLY_LAST, address, log.below(15), 1'b0);
        default: env.reader.arm_fault(READ_FAULT_MISSING_LAST, address, 0, 1'b0);
      endcase
      env.write(REG_KVALID, even_valid ? KVALID_BOTH : KVALID_ODD);
      env.write(REG_IRQ_ENABLE, 32'hF);
      env.write(REG_CTRL, CMD_KLOAD_ODD);
      env.wait_irq(40000, what);
      env.expect_irq_status(IRQ_KLOAD_DONE | IRQ_ERROR, what);
      if (fault == ODD_ERROR_SLVERR || fault == ODD_ERROR_DECERR) begin
        expected_cause   = CAUSE_KERNEL_READ;
        expected_address = env.reader.first_error_address;
      end else begin
        expected_cause   = ERROR_CAUSE_PROTOCOL;
        expected_address = env.reader.fault_burst_address;
        if (env.reader.fault_cycle < 0) log.fail($sformatf("%s: the fault was never given", what));
      end
      env.expect_error(expected_cause, expected_address, what);
      if (expected_address > address || expected_address + 8 * 16 <= address)
        log.fail($sformatf(
                 "%s: failing burst 0x%08h does not hold 0x%08h", what, expected_address, address));
      env.expect_read(REG_KVALID, even_valid ? KVALID_EVEN : 0, {what, ": KVALID"});
      env.expect_read(REG_STATUS, even_valid ? STATUS_KVALID : 0, {what, ": STATUS"},
                      STATUS_BUSY | STATUS_KLOAD_BUSY | STATUS_KVALID | STATUS_KVALID_ODD);
      if (env.reader.bursts.size() != 0)
        log.fail($sformatf(
                 "%s: %0d read bursts outstanding after the end", what, env.reader.bursts.size()));
      env.reader.error_ranges.delete();
      env.reader.clear_fault();
      env.write(REG_ERR_CAUSE, 0);
      env.write(REG_IRQ_STATUS, 32'hF);

      log.note($sformatf("%s: a quad START must fail with KERNELS", what));
      arm_quad_job(frame_case, job, quad);
      env.write_job(job);
      write_quad(job, quad);
      reads_before = env.ar_valid_cycles;
      env.start_with_config_error({what, ": quad START"});
      env.expect_error(CAUSE_KERNELS, 0, {what, ": quad START"});
      if (env.ar_valid_cycles != reads_before)
        log.fail($sformatf("%s: read traffic after a quad START without odd kernels", what));
      env.write(REG_ERR_CAUSE, 0);
    endtask

    task automatic test_kload_errors();
      ngb_case   frame_case;
      ngb_job_t  job;
      ngb_quad_t quad;
      ngb_quad_t plain;
      bring_up_quad_stripes(frame_case, job, quad);
      env.backpressure(1);
      env.reader.latency_min = 10;
      env.reader.latency_max = 40;
      for (int fault = 0; fault < 4; fault++) begin
        kload_error_case(frame_case, job, quad, odd_error_e'(fault), 1'b1);
        kload_error_case(frame_case, job, quad, odd_error_e'(fault), 1'b0);
      end
      log.note("reload both sets and run a plain and a quad job");
      env.backpressure(0);
      env.load_kernels(job, env.board.kernels);
      plain = quad;
      plain.quad = 1'b0;
      quad_job(frame_case, job, plain, "plain job with only the even set valid");
      load_odd_kernels(quad);
      quad_job(frame_case, job, quad, "quad job after the failed loads");
    endtask

    //-------------------------------------------------------------------------
    // KLOAD and KLOAD_ODD against each other, jobs and the stopped state
    //-------------------------------------------------------------------------
    // Let the read model take both sets at once: the even set as a frame of one row
    function void arm_both_sets(ngb_job_t job, ngb_quad_t quad);
      env.place_kernels(env.board.kernels, job.kernel_base);
      env.place_kernels(odd_kernels, quad.odd_kernel_base);
      env.reader.set_frame(job.kernel_base, KERNEL_BYTES, 1);
      env.reader.set_kernels(quad.odd_kernel_base);
    endfunction

    // Let the read model take one set again from its base
    function void arm_set(ngb_job_t job, ngb_quad_t quad, bit [31:0] command);
      if (command == CMD_KLOAD) env.reader.set_frame(job.kernel_base, KERNEL_BYTES, 1);
      else env.reader.set_kernels(quad.odd_kernel_base);
    endfunction

    function int unsigned unread_set_bytes(bit [31:0] command);
      return command == CMD_KLOAD ? env.reader.unread_frame_bytes() :
          env.reader.unread_kernel_bytes();
    endfunction

    function bit [31:0] load_name_bit(bit [31:0] command);
      return command == CMD_KLOAD_ODD ? KVALID_ODD : KVALID_EVEN;
    endfunction

    function string command_name(bit [31:0] command);
      case (command)
        CMD_KLOAD: return "KLOAD";
        CMD_KLOAD_ODD: return "KLOAD_ODD";
        CMD_START: return "START";
        default: return "KVALID write";
      endcase
    endfunction

    // Edges from a load command to the edge that sets KLOAD_DONE
    task automatic measure_load(ngb_job_t job, ngb_quad_t quad, bit [31:0] command,
                                output int unsigned length);
      bit error;
      bit [31:0] rdata;
      int unsigned command_edge;
      arm_both_sets(job, quad);
      env.write(REG_IRQ_ENABLE, IRQ_KLOAD_DONE);
      clear_events();
      env.apb.access_at(1'b1, REG_CTRL, command, 4'hF, log.cycle + 4, 1'b0, rdata, error,
                        command_edge);
      if (error) log.fail($sformatf("%s refused when idle", command_name(command)));
      env.wait_irq(40000, command_name(command));
      // Read the stamp a cycle later, once the watcher has sampled the edge that saw o_irq rise
      env.expect_irq_status(IRQ_KLOAD_DONE, command_name(command));
      length = status_edge() - command_edge;
      log.note($sformatf(
               "%s sets KLOAD_DONE %0d edges after its command", command_name(command), length));
    endtask

    // A load, then an access placed offset edges from its KLOAD_DONE edge. Before that edge the
    // access must be refused, on it and later it must be accepted.
    task automatic load_then_access(ngb_case frame_case, ngb_job_t job, ngb_quad_t quad,
                                    bit [31:0] first, bit [31:0] second, int unsigned length,
                                    int offset);
      string what = $sformatf(
          "%s %0d edges from the KLOAD_DONE edge of %s",
          command_name(
              second
          ),
          offset,
          command_name(
              first
          )
      );
      bit expect_accept = offset >= 0;
      bit error;
      bit [31:0] rdata;
      bit [31:0] kvalid;
      int unsigned first_edge;
      int unsigned second_edge;
      arm_both_sets(job, quad);
      if (second == CMD_START) begin
        arm_quad_job(frame_case, job, quad);
        env.write_job(job);
        write_quad(job, quad);
      end
      env.write(REG_KVALID, KVALID_BOTH);
      env.write(REG_IRQ_ENABLE, 32'hF);
      clear_events();
      env.apb.access_at(1'b1, REG_CTRL, first, 4'hF, log.cycle + 4, 1'b0, rdata, error, first_edge);
      if (error) log.fail($sformatf("%s: %s refused", what, command_name(first)));
      if (second == 0)
        env.apb.access_at(1'b1, REG_KVALID, 0, 4'hF, first_edge + length + offset, 1'b0, rdata,
                          error, second_edge);
      else
        env.apb.access_at(1'b1, REG_CTRL, second, 4'hF, first_edge + length + offset, 1'b0, rdata,
                          error, second_edge);
      // Restart the read model for a second load of the same set. Each load reads its set in
      // ascending order from the base, and the first load has read all of it by KLOAD_DONE.
      // access_at returns before the edge after the command, the first that can take an AR.
      if (second == first && !error) begin
        if (unread_set_bytes(first) != 0)
          log.fail($sformatf(
                   "%s: %0d bytes of the first load not read", what, unread_set_bytes(first)));
        arm_set(job, quad, second);
      end
      if (error == expect_accept)
        log.fail($sformatf(
                 "%s: %s, expected %s",
                 what,
                 error ? "refused" : "accepted",
                 expect_accept ? "accepted" : "refused"
                 ));
      env.wait_idle(env.job_bound(job), what);
      if (status_edge() != first_edge + length)
        log.fail($sformatf(
                 "%s: KLOAD_DONE set %0d edges after the command, measured %0d",
                 what,
                 status_edge() - first_edge,
                 length
                 ));
      env.read(REG_KVALID, kvalid);
      if (second == CMD_START && !error) begin
        env.wait_irq(env.job_bound(job), what);
        env.expect_irq_status(IRQ_KLOAD_DONE | IRQ_DONE, what);
        check_quad_done(job, quad, what);
      end else begin
        env.expect_irq_status(IRQ_KLOAD_DONE, what);
      end
      // The load sets its own bit whatever was written on its last edge
      if (second == 0 && !error) begin
        if (kvalid != load_name_bit(first))
          log.fail($sformatf("%s: KVALID %0d, expected only the bit of the load set", what, kvalid
                   ));
      end else if (kvalid != KVALID_BOTH) begin
        log.fail($sformatf("%s: KVALID %0d, expected 3", what, kvalid));
      end
      if ((first == CMD_KLOAD || second == CMD_KLOAD && !error) &&
          env.reader.unread_frame_bytes() != 0)
        log.fail($sformatf(
                 "%s: %0d even kernel bytes not read", what, env.reader.unread_frame_bytes()));
      if ((first == CMD_KLOAD_ODD || second == CMD_KLOAD_ODD && !error) &&
          env.reader.unread_kernel_bytes() != 0)
        log.fail($sformatf(
                 "%s: %0d odd kernel bytes not read", what, env.reader.unread_kernel_bytes()));
      env.write(REG_KVALID, KVALID_BOTH);
    endtask

    // Commands during a load of one set, then check that the load ends cleanly
    task automatic refused_during_load(ngb_case frame_case, ngb_job_t job, ngb_quad_t quad,
                                       bit [31:0] command);
      string what = $sformatf("commands during %s", command_name(command));
      bit [31:0] status;
      arm_both_sets(job, quad);
      env.write(REG_KVALID, KVALID_BOTH);
      env.write(REG_CTRL, command);
      env.wait_cycles(30);
      env.write_refused(REG_CTRL, CMD_KLOAD_ODD, {what, ": KLOAD_ODD"});
      env.write_refused(REG_CTRL, CMD_KLOAD, {what, ": KLOAD"});
      env.read(REG_STATUS, status);
      if (!status[1] || status[7:4] != PHASE_KLOAD)
        log.fail($sformatf("%s: STATUS 0x%0h, expected KLOAD_BUSY and phase 10", what, status));
      env.write_refused(REG_CTRL, CMD_START, {what, ": START"});
      env.write_refused(REG_KVALID, KVALID_BOTH, {what, ": KVALID write"});
      env.wait_irq(40000, what);
      env.expect_irq_status(IRQ_KLOAD_DONE, what);
      env.expect_read(REG_KVALID, KVALID_BOTH, {what, ": KVALID"});
      env.expect_read(REG_ERR_CAUSE, 0, {what, ": ERR_CAUSE"});
      env.expect_read(REG_STATUS, STATUS_KVALID | STATUS_KVALID_ODD, {what, ": STATUS"});
      if (command == CMD_KLOAD_ODD && env.reader.unread_kernel_bytes() != 0)
        log.fail($sformatf(
                 "%s: %0d odd kernel bytes not read", what, env.reader.unread_kernel_bytes()));
      if (command == CMD_KLOAD && env.reader.unread_frame_bytes() != 0)
        log.fail($sformatf(
                 "%s: %0d even kernel bytes not read", what, env.reader.unread_frame_bytes()));
    endtask

    task automatic test_kload_commands();
      ngb_case frame_case;
      ngb_job_t job;
      ngb_quad_t quad;
      int unsigned even_length;
      int unsigned odd_length;
      bit accepted;
      bit denied;
      bit reached;
      phase_e phases[4] = '{PHASE_FILL, PHASE_PASS1, PHASE_PASS3, PHASE_DRAIN};
      bring_up_quad_stripes(frame_case, job, quad);
      env.reader.latency_min = 12;
      env.reader.latency_max = 12;

      log.note("each load refuses the other load, START and KVALID writes");
      refused_during_load(frame_case, job, quad, CMD_KLOAD_ODD);
      refused_during_load(frame_case, job, quad, CMD_KLOAD);

      log.note("a command on the edge that sets KLOAD_DONE meets no running load");
      measure_load(job, quad, CMD_KLOAD, even_length);
      measure_load(job, quad, CMD_KLOAD_ODD, odd_length);
      for (int offset = -1; offset <= 1; offset++) begin
        load_then_access(frame_case, job, quad, CMD_KLOAD, CMD_KLOAD_ODD, even_length, offset);
        load_then_access(frame_case, job, quad, CMD_KLOAD_ODD, CMD_KLOAD, odd_length, offset);
        load_then_access(frame_case, job, quad, CMD_KLOAD_ODD, CMD_KLOAD_ODD, odd_length, offset);
      end
      for (int offset = -1; offset <= 0; offset++) begin
        load_then_access(frame_case, job, quad, CMD_KLOAD_ODD, 0, odd_length, offset);
        load_then_access(frame_case, job, quad, CMD_KLOAD, 0, even_length, offset);
        load_then_access(frame_case, job, quad, CMD_KLOAD_ODD, CMD_START, odd_length, offset);
      end

      log.note("KLOAD and KLOAD_ODD are refused in every phase of a quad job");
      env.reader.latency_min = 1;
      env.reader.latency_max = 1;
      prepare_quad_job(frame_case, job, quad);
      env.write(REG_IRQ_ENABLE, 32'hF);
      env.write(REG_CTRL, CMD_START);
      foreach (phases[i]) begin
        env.wait_phase(phases[i], env.job_bound(job), reached);
        if (!reached) begin
          log.note($sformatf("phase %0d not seen in STATUS", phases[i]));
          continue;
        end
        env.write_refused(REG_CTRL, CMD_KLOAD_ODD, $sformatf("KLOAD_ODD in phase %0d", phases[i]));
        env.write_refused(REG_CTRL, CMD_KLOAD, $sformatf("KLOAD in phase %0d", phases[i]));
      end
      env.wait_irq(env.job_bound(job), "quad job with refused loads");
      env.expect_irq_status(IRQ_DONE, "quad job with refused loads");
      check_quad_done(job, quad, "quad job with refused loads");
      env.expect_read(REG_KVALID, KVALID_BOTH, "KVALID after the job");

      log.note("KLOAD_ODD and KLOAD are refused in the stopped state");
      q_request(accepted, denied, "idle");
      if (!accepted) log.fail("idle: request not accepted");
      env.write_refused(REG_CTRL, CMD_KLOAD_ODD, "KLOAD_ODD when stopped");
      env.write_refused(REG_CTRL, CMD_KLOAD, "KLOAD when stopped");
      env.write_refused(REG_CTRL, CMD_START, "START when stopped");
      env.write_refused(REG_KVALID, 0, "KVALID write when stopped");
      env.expect_read(REG_STATUS, STATUS_KVALID | STATUS_KVALID_ODD | STATUS_STOPPED,
                      "STATUS when stopped");
      q_release("stopped");
      env.expect_read(REG_IRQ_STATUS, 0, "IRQ_STATUS after the stopped state");
      env.expect_read(REG_KVALID, KVALID_BOTH, "KVALID after the stopped state");
      quad_job(frame_case, job, quad, "quad job after the refused commands");
    endtask

    //-------------------------------------------------------------------------
    // Q-channel against KLOAD_ODD
    //-------------------------------------------------------------------------
    task automatic test_qchannel_kload_odd();
      ngb_case frame_case;
      ngb_job_t job;
      ngb_quad_t quad;
      int unsigned start;
      int unsigned length;
      bit accepted;
      bit denied;
      bit same_seen = 1'b0;
      bring_up_quad_stripes(frame_case, job, quad);

      log.note("KLOAD_ODD written while a request is decided, over a range of offsets");
      for (int offset = 0; offset < 9; offset++) begin
        bit refused;
        bit same_edge;
        env.reader.set_kernels(quad.odd_kernel_base);
        race_request(CMD_KLOAD_ODD, "KLOAD_ODD", "KLOAD_ODD", $sformatf(
                     "offset %0d: request", offset), offset, refused, same_edge);
        if (same_edge) same_seen = 1'b1;
        if (!refused) begin
          env.wait_idle(40000, "KLOAD_ODD started against a request");
          env.expect_read(REG_IRQ_STATUS, IRQ_KLOAD_DONE, "KLOAD_ODD started against a request");
          env.expect_read(REG_KVALID, KVALID_BOTH, "KVALID after KLOAD_ODD");
          if (env.reader.unread_kernel_bytes() != 0)
            log.fail($sformatf(
                     "offset %0d: %0d odd kernel bytes not read",
                     offset,
                     env.reader.unread_kernel_bytes()
                     ));
        end
        env.write(REG_IRQ_STATUS, 32'hF);
      end
      if (!same_seen)
        log.fail(
            "no request was decided at the edge of the KLOAD_ODD transfer, the check did not run");

      log.note("a request in the middle of KLOAD_ODD is denied, and QACTIVE is high");
      env.reader.latency_min = 12;
      env.reader.latency_max = 12;
      env.reader.set_kernels(quad.odd_kernel_base);
      env.write(REG_IRQ_ENABLE, IRQ_KLOAD_DONE);
      env.write(REG_CTRL, CMD_KLOAD_ODD);
      start = log.cycle;
      env.wait_cycles(100);
      if (!vif.qactive) log.fail("QACTIVE low in the middle of KLOAD_ODD");
      q_request(accepted, denied, "middle of KLOAD_ODD");
      if (!denied) log.fail("request in the middle of KLOAD_ODD not denied");
      q_release("middle of KLOAD_ODD");
      env.wait_irq(40000, "KLOAD_ODD with a request in its middle");
      length = log.cycle - start;
      env.expect_irq_status(IRQ_KLOAD_DONE, "KLOAD_ODD with a request in its middle");
      env.expect_read(REG_KVALID, KVALID_BOTH, "KVALID after KLOAD_ODD");
      if (env.reader.unread_kernel_bytes() != 0)
        log.fail($sformatf("%0d odd kernel bytes not read", env.reader.unread_kernel_bytes()));
      log.note($sformatf("the interrupt rises %0d cycles after the KLOAD_ODD write", length));

      log.note("requests around the end of KLOAD_ODD are denied");
      requests_at_load_end(CMD_KLOAD_ODD, quad.odd_kernel_base, length, KVALID_BOTH, "KLOAD_ODD");
      env.reader.latency_min = 1;
      env.reader.latency_max = 1;
      env.write(REG_IRQ_ENABLE, 32'hF);
      quad_job(frame_case, job, quad, "quad job after the loads");
    endtask
`endif

`ifdef NGB_STREAM
    //-------------------------------------------------------------------------
    // Odd kernel window
    //-------------------------------------------------------------------------
    function bit [31:0] even_pattern(int index);
      return 32'hE000_0000 ^ (32'(index) * 32'h0001_0003);
    endfunction

    function bit [31:0] odd_pattern(int index);
      return 32'h0DD0_0000 ^ (32'(index) * 32'h0003_0101);
    endfunction

    // Read both windows back against the expected words
    task automatic check_windows(bit [31:0] even[WINDOW_WORDS], bit [31:0] odd[WINDOW_WORDS],
                                 string what);
      int unsigned errors_before = log.errors;
      for (int i = 0; i < WINDOW_WORDS; i++) begin
        wide_expect_read(EVEN_WINDOW + 15'(4 * i), even[i], $sformatf("%s, even word %0d", what, i
                         ));
        wide_expect_read(ODD_WINDOW + 15'(4 * i), odd[i], $sformatf("%s, odd word %0d", what, i));
        if (log.errors - errors_before > 20) begin
          log.fail($sformatf("%s: more than 20 window words wrong, the rest not read", what));
          return;
        end
      end
    endtask

    task automatic test_window();
      ngb_case frame_case = env.load_case("stripes_030_64x64");
      ngb_job_t job = env.default_job(64, 64);
      ngb_quad_t quad = default_quad(job);
      bit [31:0] even[WINDOW_WORDS];
      bit [31:0] odd[WINDOW_WORDS];
      bit [31:0] saved[64];
      bit [14:0] unmapped[3] = '{15'h3900, 15'h3904, 15'h3FFC};
      env.reset(8);

      log.note("write every word of both windows, then read them back");
      for (int i = 0; i < WINDOW_WORDS; i++) begin
        even[i] = even_pattern(i);
        odd[i]  = odd_pattern(i);
        wide_write(EVEN_WINDOW + 15'(4 * i), even[i], "even window");
      end
      for (int i = 0; i < WINDOW_WORDS; i++)
        wide_write(ODD_WINDOW + 15'(4 * i), odd[i], "odd window");
      env.expect_read(REG_KVALID, 0, "KVALID after window writes");
      check_windows(even, odd, "after the writes");

      log.note("strobes at each window end");
      wide_write(ODD_WINDOW, 32'hA1B2_C3D4, "odd window start", 4'b0110);
      odd[0][23:8] = 16'hB2C3;
      wide_write(ODD_WINDOW_LAST, 32'h1F2E_3D4C, "odd window end", 4'b1001);
      odd[WINDOW_WORDS-1][31:24] = 8'h1F;
      odd[WINDOW_WORDS-1][7:0]   = 8'h4C;
      wide_write(EVEN_WINDOW_LAST, 32'h5566_7788, "even window end", 4'b0011);
      even[WINDOW_WORDS-1][15:0] = 16'h7788;
      wide_expect_read(ODD_WINDOW, odd[0], "odd window start after strobes 0110");
      wide_expect_read(ODD_WINDOW_LAST, odd[WINDOW_WORDS-1], "odd window end after strobes 1001");
      wide_expect_read(EVEN_WINDOW_LAST, even[WINDOW_WORDS-1], "even window end after strobes");

      // Give START something to fail on, so an alias that started a job would show ERROR
      env.write(REG_WIDTH, 48);
      env.write(REG_HEIGHT, 64);
      env.write(REG_FILL_VALUE, 32'h77);
      env.write(REG_IRQ_ENABLE, 32'h5);
      env.write(REG_CTRL, CMD_START);
      env.wait_cycles(10);
      env.expect_read(REG_ERR_CAUSE, 32'(CAUSE_SIZE), "ERR_CAUSE before the aliases");
      read_registers(saved);

      log.note("just past the even window: unmapped, reads 0, writes ignored");
      foreach (unmapped[i]) wide_unmapped(unmapped[i]);

      log.note("just past the odd window and the whole refused range: PSLVERR");
      for (int a = int'(REFUSED_FIRST); a <= int'(REFUSED_LAST); a += 4)
        wide_refused(15'(a), 32'hFFFF_FFFF, "refused range");
      expect_registers(saved, "after accesses past the windows");

      log.note("the old 14-bit aliases of the registers land in the odd window");
      begin
        bit [13:0] aliases[10] = '{
            REG_ID,
            REG_CTRL,
            REG_IRQ_STATUS,
            REG_IRQ_ENABLE,
            REG_KVALID,
            REG_ERR_CAUSE,
            REG_WIDTH,
            REG_MODE,
            REG_ODD_BASE,
            REG_ODD_KERNEL_BASE
        };
        bit [31:0] values[10] = '{
            32'hFFFF_FFFF,
            CMD_START,
            32'hF,
            32'hF,
            KVALID_BOTH,
            32'h0,
            32'd64,
            MODE_QUAD,
            32'hFFFF_FFF8,
            32'h0000_1000
        };
        foreach (aliases[i]) begin
          int index = int'(aliases[i]) / 4;
          wide_write(ODD_WINDOW + 15'(aliases[i]), values[i], $sformatf(
                     "alias 0x%04h", ODD_WINDOW + 15'(aliases[i])));
          odd[index] = values[i];
        end
        env.wait_cycles(10);
        expect_registers(saved, "after writes to the aliases");
        foreach (aliases[i])
        wide_expect_read(ODD_WINDOW + 15'(aliases[i]), values[i], $sformatf(
                         "alias 0x%04h read back", ODD_WINDOW + 15'(aliases[i])));
      end
      check_windows(even, odd, "after the accesses past the windows and the aliases");
      env.write(REG_IRQ_STATUS, 32'hF);
      env.write(REG_ERR_CAUSE, 0);
      env.write(REG_IRQ_ENABLE, 0);

      log.note("load both kernel sets through the windows and run a quad job");
      env.write_window(env.board.kernels);
      load_odd_kernels(quad);
      env.write(REG_KVALID, KVALID_BOTH);
      env.backpressure(0);
      quad_job(frame_case, job, quad, "quad job after the window tests");
    endtask

    //-------------------------------------------------------------------------
    // Both windows during a quad job and in the stopped state
    //-------------------------------------------------------------------------
    task automatic window_refused(int index, string what);
      wide_refused(ODD_WINDOW + 15'(4 * index), 32'hDEAD_BEEF, {what, ", odd window"});
      wide_refused(EVEN_WINDOW + 15'(4 * index), 32'hDEAD_BEEF, {what, ", even window"});
    endtask

    task automatic check_sets(string what);
      for (int i = 0; i < WINDOW_WORDS; i += 97) begin
        wide_expect_read(ODD_WINDOW + 15'(4 * i), set_word(odd_kernels, i), $sformatf(
                         "%s, odd word %0d", what, i));
        wide_expect_read(EVEN_WINDOW + 15'(4 * i), set_word(env.board.kernels, i), $sformatf(
                         "%s, even word %0d", what, i));
      end
    endtask

    task automatic test_window_busy();
      ngb_case frame_case = env.load_case("noisy_160x240");
      ngb_job_t job = env.default_job(frame_case.width, frame_case.height);
      ngb_quad_t quad = default_quad(job);
      phase_e phases[7] = '{
          PHASE_FILL,
          PHASE_PASS1,
          PHASE_FIELD,
          PHASE_PASS2,
          PHASE_FILLIN,
          PHASE_PASS3,
          PHASE_DRAIN
      };
      bit reached;
      bit accepted;
      bit denied;
      bit error;
      bit [31:0] data;
      bring_up_quad(job, quad);
      env.backpressure(1);

      log.note("both windows are refused in every phase of a quad job");
      prepare_quad_job(frame_case, job, quad);
      env.write(REG_IRQ_ENABLE, 32'hF);
      env.write(REG_CTRL, CMD_START);
      foreach (phases[i]) begin
        env.wait_phase(phases[i], env.job_bound(job), reached);
        if (!reached) begin
          log.note($sformatf("phase %0d not seen in STATUS", phases[i]));
          continue;
        end
        window_refused(i * 229 % WINDOW_WORDS, $sformatf("phase %0d", phases[i]));
      end
      env.wait_irq(env.job_bound(job), "quad job with refused window accesses");
      env.expect_irq_status(IRQ_DONE, "quad job with refused window accesses");
      check_quad_done(job, quad, "quad job with refused window accesses");
      env.expect_read(REG_KVALID, KVALID_BOTH, "KVALID after the job");
      check_sets("after the job");

      log.note("both windows are refused in the stopped state");
      q_request(accepted, denied, "idle");
      if (!accepted) log.fail("idle: request not accepted");
      window_refused(0, "stopped");
      window_refused(WINDOW_WORDS - 1, "stopped");
      env.write_refused(REG_KVALID, 0, "KVALID write when stopped");
      q_release("stopped");
      check_sets("after the stopped state");

      log.note("the odd window works in the denied state");
      leave_error_pending();
      q_request(accepted, denied, "ERROR pending");
      if (!denied) log.fail("request with ERROR pending not denied");
      wide_write(ODD_WINDOW + 15'h100, 32'h0BAD_F00D, "odd window in the denied state");
      wide_expect_read(ODD_WINDOW + 15'h100, 32'h0BAD_F00D, "odd window in the denied state");
      wide_write(ODD_WINDOW + 15'h100, set_word(odd_kernels, 'h100 / 4), "odd window restored");
      q_release("denied");
      env.write(REG_IRQ_STATUS, 32'hF);
      env.write(REG_WIDTH, job.width);
      env.expect_read(REG_KVALID, KVALID_BOTH, "KVALID after the denied state");
      quad_job(frame_case, job, quad, "quad job after the window accesses");
    endtask
`endif

  endclass

endpackage
