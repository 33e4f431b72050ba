// Sequencer and register block test
module tb_ctl
  import ngb_pkg::*;
  import ngb_unit_pkg::*;
#(
    parameter bit SENSOR_BUILD = 1'b0
);

  localparam int CLOCK_HALF = 5;
  localparam int WAIT_LIMIT = 20000;
  localparam int WATCHDOG_CYCLES = 2000000;
  localparam int SEED = 7;

  // Register offsets
  localparam logic [APB_ADDR_WIDTH-1:0] ID = 15'h000;
  localparam logic [APB_ADDR_WIDTH-1:0] CTRL = 15'h004;
  localparam logic [APB_ADDR_WIDTH-1:0] STATUS = 15'h008;
  localparam logic [APB_ADDR_WIDTH-1:0] IRQ_STATUS = 15'h00C;
  localparam logic [APB_ADDR_WIDTH-1:0] IRQ_ENABLE = 15'h010;
  localparam logic [APB_ADDR_WIDTH-1:0] KVALID = 15'h014;
  localparam logic [APB_ADDR_WIDTH-1:0] ERR_CAUSE = 15'h018;
  localparam logic [APB_ADDR_WIDTH-1:0] ERR_ADDR = 15'h01C;
  localparam logic [APB_ADDR_WIDTH-1:0] WIDTH = 15'h020;
  localparam logic [APB_ADDR_WIDTH-1:0] HEIGHT = 15'h024;
  localparam logic [APB_ADDR_WIDTH-1:0] FRAME_BASE = 15'h044;
  localparam logic [APB_ADDR_WIDTH-1:0] IMAGE_BASE = 15'h048;
  localparam logic [APB_ADDR_WIDTH-1:0] MAP_BASE = 15'h04C;
  localparam logic [APB_ADDR_WIDTH-1:0] KERNEL_BASE = 15'h050;
  localparam logic [APB_ADDR_WIDTH-1:0] MODE = 15'h054;
  localparam logic [APB_ADDR_WIDTH-1:0] ODD_BASE = 15'h058;
  localparam logic [APB_ADDR_WIDTH-1:0] ODD_SHIFT = 15'h05C;
  localparam logic [APB_ADDR_WIDTH-1:0] ODD_KERNEL_BASE = 15'h060;
  localparam logic [APB_ADDR_WIDTH-1:0] THIN_CTRL = 15'h064;
  localparam logic [APB_ADDR_WIDTH-1:0] BIN_BASE = 15'h068;
  localparam logic [APB_ADDR_WIDTH-1:0] SKEL_BASE = 15'h06C;
  localparam logic [APB_ADDR_WIDTH-1:0] THIN_STATUS = 15'h070;
  localparam logic [APB_ADDR_WIDTH-1:0] LOAD_WAITS = 15'h0A0;
  localparam logic [APB_ADDR_WIDTH-1:0] CYCLES_PASS4 = 15'h0A4;
  localparam logic [APB_ADDR_WIDTH-1:0] ENABLES_THIN = 15'h0F0;
  localparam logic [APB_ADDR_WIDTH-1:0] CYCLES = 15'h080;
  localparam logic [APB_ADDR_WIDTH-1:0] ENABLES = 15'h0C0;
  localparam logic [APB_ADDR_WIDTH-1:0] WINDOW = 15'h2000;
  localparam logic [APB_ADDR_WIDTH-1:0] ODD_WINDOW = 15'h4000;
  localparam logic [APB_ADDR_WIDTH-1:0] WINDOW_BYTES = 15'h1900;

  // Command and interrupt bits
  localparam logic [31:0] START = 32'h1;
  localparam logic [31:0] ABORT = 32'h2;
  localparam logic [31:0] KLOAD = 32'h4;
  localparam logic [31:0] KLOAD_ODD = 32'h8;
  localparam logic [31:0] KVALID_EVEN = 32'h1;
  localparam logic [31:0] KVALID_ODD = 32'h2;
  localparam logic [31:0] KVALID_BOTH = 32'h3;
  localparam logic [31:0] STATUS_KVALID_ODD = 32'h100;
  localparam logic [31:0] IRQ_DONE = 32'h1;
  localparam logic [31:0] IRQ_ERROR = 32'h2;
  localparam logic [31:0] IRQ_ABORTED = 32'h4;
  localparam logic [31:0] IRQ_KLOAD_DONE = 32'h8;
  localparam logic [31:0] MODE_THIN = 32'h4;
  localparam logic [31:0] THIN_CTRL_MASK = 32'h000F_01FF;
  localparam logic [31:0] THIN_CONVERGED = 32'h100;

  localparam int CYCLE_COUNTERS = 8;
  localparam int ENABLE_COUNTERS = UNIT_COUNT + 2;
  localparam int ENABLE_TREE = 10;
  localparam int ENABLE_NORM = 11;
  localparam int ENABLE_THIN = 12;
  localparam logic [UNIT_COUNT-1:0] PASS4_ENABLES = UNIT_COUNT'((1 << UNIT_WDMA) | (1 << UNIT_THIN));
  localparam int WINDOW_WORDS = KSRAM_DEPTH * 4;
  localparam int ODD_WINDOW_FIRST = ODD_FIRST_WORD * 4;

  // Stand-in units
  typedef enum int {
    STAND_FILL   = 0,
    STAND_GRAD   = 1,
    STAND_ORIENT = 2,
    STAND_SEGM   = 3,
    STAND_FREQ   = 4,
    STAND_GABOR  = 5,
    STAND_WDMA   = 6,
    STAND_THIN   = 7
  } stand_e;
  localparam int STANDS = 8;
  localparam int STAND_UNIT[STANDS] = '{
      int'(UNIT_FILL),
      int'(UNIT_GRAD),
      int'(UNIT_ORIENT),
      int'(UNIT_SEGM),
      int'(UNIT_FREQ),
      int'(UNIT_GABOR),
      int'(UNIT_WDMA),
      int'(UNIT_THIN)
  };

  // Clock, reset and power request
  logic clk;
  logic rst_n;
  logic qreqn;
  logic qreqn_sync;
  int cycle;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_WIDTH-1:0] paddr;
  logic [APB_DATA_WIDTH-1:0] pwdata;
  logic [3:0] pstrb;
  logic [APB_DATA_WIDTH-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;
  logic qacceptn;
  logic qdeny;
  logic qactive;

  // Register block to sequencer
  logic start_command;
  logic abort_command;
  logic kload_command;
  logic kload_odd_command;
  job_config_t config_shadow;
  logic [AXI_ADDR_WIDTH-1:0] kernel_base;
  logic [AXI_ADDR_WIDTH-1:0] odd_kernel_base;
  logic kernels_valid;
  logic odd_kernels_valid;
  logic window_active;
  logic status_pending;
  logic apb_access;
  logic job_busy;
  logic kload_busy;
  logic stopped;
  phase_e phase;
  logic job_done;
  logic job_error;
  logic job_aborted;
  logic kload_done;
  logic kload_ok;
  logic error_valid;
  error_report_t error_report;
  logic [UNIT_COUNT-1:0] unit_enables;
  logic tree_enable;
  logic norm_enable;
  logic load_wait;

  // Kernel window
  logic window_valid;
  logic window_write;
  logic [WINDOW_WORD_WIDTH-1:0] window_address;
  logic [APB_DATA_WIDTH-1:0] window_write_data;
  logic [3:0] window_write_strobe;
  logic window_done;
  logic [APB_DATA_WIDTH-1:0] window_read_data;

  // Unit control
  logic unit_abort;
  logic fill_start;
  logic fill_kload_start;
  logic fill_kload_odd;
  logic grad_start;
  logic orient_start;
  logic segm_start;
  logic freq_start;
  logic freq_fill_in;
  logic kbank_start;
  logic gabor_start;
  logic wdma_start;
  logic wdma_map_start;
  logic thin_pass3_start;
  logic thin_start;
  logic thin_status_valid;
  logic [THIN_ITERATION_WIDTH-1:0] thin_iterations;
  logic thin_converged;
  logic stand_start[STANDS];
  logic stand_busy[STANDS];
  logic stand_error_valid[STANDS];
  error_report_t stand_error[STANDS];

  // Stand-in settings
  int stand_length[STANDS];
  int stand_abort_length[STANDS];
  int stand_error_at[STANDS];
  int fill_in_length;
  int map_length;
  int kload_length;
  int window_delay;
  int thin_result_iterations;
  logic thin_result_converged;

  // Free clock
  ngb_unit_clock #(
      .HALF_PERIOD(CLOCK_HALF)
  ) u_clock (
      .o_clk  (clk),
      .o_rst_n(rst_n)
  );

  always @(posedge clk) cycle <= cycle + 1;

  // Synchronize the power request
  ngb_sync #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_qreqn_sync (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_data (qreqn),
      .o_data (qreqn_sync)
  );

  ngb_csr #(
      .SENSOR_BUILD(SENSOR_BUILD)
  ) u_csr (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_psel               (psel),
      .i_penable            (penable),
      .i_pwrite             (pwrite),
      .i_paddr              (paddr),
      .i_pwdata             (pwdata),
      .i_pstrb              (pstrb),
      .o_prdata             (prdata),
      .o_pready             (pready),
      .o_pslverr            (pslverr),
      .o_irq                (irq),
      .o_start              (start_command),
      .o_abort              (abort_command),
      .o_kload              (kload_command),
      .o_kload_odd          (kload_odd_command),
      .o_config             (config_shadow),
      .o_kernel_base        (kernel_base),
      .o_odd_kernel_base    (odd_kernel_base),
      .o_kernels_valid      (kernels_valid),
      .o_odd_kernels_valid  (odd_kernels_valid),
      .o_window_active      (window_active),
      .o_status_pending     (status_pending),
      .o_apb_access         (apb_access),
      .i_busy               (job_busy),
      .i_kload_busy         (kload_busy),
      .i_stopped            (stopped),
      .i_phase              (phase),
      .i_job_done           (job_done),
      .i_job_error          (job_error),
      .i_job_aborted        (job_aborted),
      .i_kload_done         (kload_done),
      .i_kload_ok           (kload_ok),
      .i_error_valid        (error_valid),
      .i_error              (error_report),
      .i_thin_status_valid  (thin_status_valid),
      .i_thin_iterations    (thin_iterations),
      .i_thin_converged     (thin_converged),
      .i_unit_enables       (unit_enables),
      .i_tree_enable        (tree_enable),
      .i_norm_enable        (norm_enable),
      .i_load_wait          (load_wait),
      .o_window_valid       (window_valid),
      .o_window_write       (window_write),
      .o_window_address     (window_address),
      .o_window_write_data  (window_write_data),
      .o_window_write_strobe(window_write_strobe),
      .i_window_done        (window_done),
      .i_window_read_data   (window_read_data)
  );

  ngb_ctl #(
      .SENSOR_BUILD(SENSOR_BUILD)
  ) u_ctl (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_qreqn_sync       (qreqn_sync),
      .o_qacceptn         (qacceptn),
      .o_qdeny            (qdeny),
      .o_qactive          (qactive),
      .i_start            (start_command),
      .i_abort            (abort_command),
      .i_kload            (kload_command),
      .i_kload_odd        (kload_odd_command),
      .i_config           (config_shadow),
      .i_kernel_base      (kernel_base),
      .i_odd_kernel_base  (odd_kernel_base),
      .i_kernels_valid    (kernels_valid),
      .i_odd_kernels_valid(odd_kernels_valid),
      .i_window_active    (window_active),
      .i_status_pending   (status_pending),
      .i_apb_access       (apb_access),
      .o_busy             (job_busy),
      .o_kload_busy       (kload_busy),
      .o_stopped          (stopped),
      .o_phase            (phase),
      .o_job_done         (job_done),
      .o_job_error        (job_error),
      .o_job_aborted      (job_aborted),
      .o_kload_done       (kload_done),
      .o_kload_ok         (kload_ok),
      .o_error_valid      (error_valid),
      .o_error            (error_report),
      .o_unit_enables     (unit_enables),
      .o_abort            (unit_abort),
      .o_fill_start       (fill_start),
      .o_fill_kload_start (fill_kload_start),
      .o_fill_kload_odd   (fill_kload_odd),
      .i_fill_busy        (stand_busy[STAND_FILL]),
      .i_fill_error_valid (stand_error_valid[STAND_FILL]),
      .i_fill_error       (stand_error[STAND_FILL]),
      .o_grad_start       (grad_start),
      .i_grad_busy        (stand_busy[STAND_GRAD]),
      .o_orient_start     (orient_start),
      .i_orient_busy      (stand_busy[STAND_ORIENT]),
      .o_segm_start       (segm_start),
      .i_segm_busy        (stand_busy[STAND_SEGM]),
      .o_freq_start       (freq_start),
      .i_freq_busy        (stand_busy[STAND_FREQ]),
      .i_freq_fill_in     (freq_fill_in),
      .o_kbank_start      (kbank_start),
      .o_gabor_start      (gabor_start),
      .i_gabor_busy       (stand_busy[STAND_GABOR]),
      .o_wdma_start       (wdma_start),
      .o_wdma_map_start   (wdma_map_start),
      .i_wdma_busy        (stand_busy[STAND_WDMA]),
      .i_wdma_error_valid (stand_error_valid[STAND_WDMA]),
      .i_wdma_error       (stand_error[STAND_WDMA]),
      .o_thin_pass3_start (thin_pass3_start),
      .o_thin_start       (thin_start),
      .i_thin_busy        (stand_busy[STAND_THIN])
  );

  assign stand_start[STAND_FILL]   = fill_start || fill_kload_start;
  assign stand_start[STAND_GRAD]   = grad_start;
  assign stand_start[STAND_ORIENT] = orient_start;
  assign stand_start[STAND_SEGM]   = segm_start;
  assign stand_start[STAND_FREQ]   = freq_start;
  assign stand_start[STAND_GABOR]  = gabor_start;
  assign stand_start[STAND_WDMA]   = wdma_start;
  assign stand_start[STAND_THIN]   = thin_start;

  // Model each unit on its gated clock
  for (genvar unit = 0; unit < STANDS; unit++) begin : g_stand
    int remaining_r;
    int age_r;
    logic busy_r;
    logic error_valid_r;
    logic stopping_r;
    logic map_seen_r;
    logic kload_r;
    error_report_t error_r;
    int remaining;

    always @(posedge clk) begin
      if (!rst_n) begin
        busy_r <= 1'b0;
        error_valid_r <= 1'b0;
        stopping_r <= 1'b0;
        map_seen_r <= 1'b0;
        remaining_r <= 0;
        age_r <= 0;
      end else if (unit_enables[STAND_UNIT[unit]]) begin
        error_valid_r <= 1'b0;
        if (stand_start[unit]) begin
          busy_r <= 1'b1;
          remaining_r <= (unit == STAND_FILL && fill_kload_start) ? kload_length : stand_length[unit];
          kload_r <= fill_kload_start;
          age_r <= 0;
          stopping_r <= 1'b0;
          map_seen_r <= 1'b0;
        end else if (busy_r) begin
          remaining = remaining_r;
          age_r <= age_r + 1;
          if (unit_abort && !stopping_r) begin
            stopping_r <= 1'b1;
            remaining = (remaining < stand_abort_length[unit]) ? remaining
                : stand_abort_length[unit];
          end
          if (stand_error_at[unit] != 0 && age_r == stand_error_at[unit]) begin
            error_valid_r <= 1'b1;
            error_r.cause <= unit == STAND_WDMA ? CAUSE_WRITE :
                kload_r ? CAUSE_KERNEL_READ : CAUSE_READ;
            error_r.address <= 32'h8000_0000 + 32'(unit * 32'h100 + age_r);
            if (!stopping_r) begin
              stopping_r <= 1'b1;
              remaining = (remaining < stand_abort_length[unit]) ? remaining
                  : stand_abort_length[unit];
            end
          end
          if (unit == STAND_WDMA && wdma_map_start && !stopping_r) begin
            map_seen_r <= 1'b1;
            remaining = map_length;
          end
          // Hold the write DMA until the map phase
          if (unit == STAND_WDMA && !map_seen_r && !stopping_r && !wdma_map_start
              && !(unit_abort || (stand_error_at[unit] != 0 && age_r == stand_error_at[unit]))
              && remaining <= 1) begin
            remaining = 2;
          end
          if (remaining <= 1) begin
            busy_r <= 1'b0;
          end
          remaining_r <= remaining - 1;
        end
      end
    end

    assign stand_busy[unit] = busy_r;
    assign stand_error_valid[unit] = error_valid_r;
    assign stand_error[unit] = error_r;
  end

  // Report the thinning status in the last busy cycle of a pass 4 that was not stopped
  assign thin_status_valid = g_stand[STAND_THIN].busy_r && !g_stand[STAND_THIN].stopping_r
      && g_stand[STAND_THIN].remaining_r <= 1;
  assign thin_iterations = THIN_ITERATION_WIDTH'(thin_result_iterations);
  assign thin_converged = thin_result_converged;

  assign freq_fill_in = g_stand[STAND_FREQ].busy_r && !g_stand[STAND_FREQ].stopping_r
      && g_stand[STAND_FREQ].remaining_r <= fill_in_length;

  // Model the kernel bank window on its gated clock
  logic [APB_DATA_WIDTH-1:0] window_memory[WINDOW_WORDS];
  logic window_pending_r;
  int window_count_r;
  logic window_write_r;
  logic [WINDOW_WORD_WIDTH-1:0] window_address_r;
  logic [APB_DATA_WIDTH-1:0] window_data_r;
  logic [3:0] window_strobe_r;
  logic window_done_r;
  logic [APB_DATA_WIDTH-1:0] window_read_r;

  always @(posedge clk) begin
    if (!rst_n) begin
      window_pending_r <= 1'b0;
      window_done_r <= 1'b0;
    end else if (unit_enables[UNIT_KBANK]) begin
      window_done_r <= 1'b0;
      if (window_valid) begin
        window_pending_r <= 1'b1;
        window_count_r <= window_delay;
        window_write_r <= window_write;
        window_address_r <= window_address;
        window_data_r <= window_write_data;
        window_strobe_r <= window_write_strobe;
      end else if (window_pending_r) begin
        if (window_count_r <= 1) begin
          window_pending_r <= 1'b0;
          window_done_r <= 1'b1;
          window_read_r <= window_memory[window_address_r];
          if (window_write_r) begin
            for (int lane = 0; lane < 4; lane++) begin
              if (window_strobe_r[lane]) begin
                window_memory[window_address_r][8*lane+:8] <= window_data_r[8*lane+:8];
              end
            end
          end
        end else begin
          window_count_r <= window_count_r - 1;
        end
      end
    end
  end

  assign window_done = window_done_r;
  assign window_read_data = window_read_r;

  // Drive the gabor gate counters
  always @(negedge clk) begin
    tree_enable <= 1'($urandom_range(1));
    norm_enable <= 1'($urandom_range(1));
    load_wait   <= 1'($urandom_range(1));
  end

  // Test bookkeeping
  ngb_unit_tally tally = new("ctl");
  ngb_unit_errors test_errors = new();
  string test_name;

  task automatic check(input bit condition, input string message);
    if (!condition) begin
      test_errors.add_at(longint'(cycle), message);
    end
  endtask

  task automatic begin_test(input string name);
    test_name = name;
    test_errors.label = {"FAIL ", name};
    test_errors.clear();
    $display("test %s", name);
  endtask

  task automatic end_test();
    tally.judge(test_name, test_errors.count == 0, "", $sformatf("%0d errors", test_errors.count));
  endtask

  // Monitor events at each edge
  phase_e phase_log[$];
  int phase_cycle_log[$];
  phase_e last_phase;
  int start_cycle;
  int end_cycle;
  int done_count;
  int error_count;
  int aborted_count;
  int kload_done_count;
  int kload_ok_count;
  int error_valid_count;
  int error_valid_cycle;
  int unit_abort_count;
  int abort_command_cycle;
  int unit_error_cycle;
  int fill_kload_start_count;
  int fill_kload_odd_start_count;
  int thin_pass3_start_count;
  int thin_status_count;
  logic expected_fill_odd_r;
  int stand_start_count[STANDS];
  int stand_abort_seen[STANDS];
  logic [31:0] model_cycles[CYCLE_COUNTERS];
  logic [31:0] model_enables[ENABLE_COUNTERS];
  logic [31:0] model_load_waits;
  logic [31:0] model_pass4;
  logic [UNIT_COUNT-1:0] enable_trace[$];
  int monitor_errors;
  logic window_valid_seen;
  int window_valid_cycle;
  int window_done_cycle;

  task automatic clear_log();
    phase_log.delete();
    phase_cycle_log.delete();
    done_count = 0;
    error_count = 0;
    aborted_count = 0;
    kload_done_count = 0;
    kload_ok_count = 0;
    error_valid_count = 0;
    unit_abort_count = 0;
    abort_command_cycle = -1;
    unit_error_cycle = -1;
    fill_kload_start_count = 0;
    fill_kload_odd_start_count = 0;
    thin_pass3_start_count = 0;
    thin_status_count = 0;
    enable_trace.delete();
    for (int unit = 0; unit < STANDS; unit++) begin
      stand_start_count[unit] = 0;
      stand_abort_seen[unit]  = 0;
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      // Record phases
      if (phase != last_phase) begin
        phase_log.push_back(phase);
        phase_cycle_log.push_back(cycle);
      end
      last_phase <= phase;

      // Record events
      if (start_command) start_cycle <= cycle;
      if (job_done) done_count++;
      if (job_error) error_count++;
      if (job_aborted) aborted_count++;
      if (kload_done) kload_done_count++;
      if (kload_ok) kload_ok_count++;
      if (job_done || job_error || job_aborted || kload_done) end_cycle <= cycle;
      if (error_valid) begin
        error_valid_count++;
        error_valid_cycle <= cycle;
      end
      if (unit_abort) unit_abort_count++;
      if (abort_command) abort_command_cycle <= cycle;
      if ((stand_error_valid[STAND_FILL] || stand_error_valid[STAND_WDMA]) && unit_error_cycle < 0)
        unit_error_cycle <= cycle;
      if (fill_kload_start) fill_kload_start_count++;
      if (fill_kload_start && fill_kload_odd) fill_kload_odd_start_count++;
      if (thin_pass3_start) thin_pass3_start_count++;
      if (thin_status_valid) thin_status_count++;
      if (job_busy) enable_trace.push_back(unit_enables);

      // Check the thinning clock: off with THIN clear, and only it and the write DMA in pass 4
      if (!config_shadow.thin && unit_enables[UNIT_THIN] && !stand_busy[STAND_THIN]) begin
        monitor_errors++;
        $display("  monitor cycle %0d: thinning clock on with THIN clear", cycle);
      end
      if (phase == PHASE_PASS4 && unit_enables != PASS4_ENABLES) begin
        monitor_errors++;
        $display("  monitor cycle %0d: enables %b in pass 4", cycle, unit_enables);
      end
      if (stand_busy[STAND_THIN] && !(phase inside {PHASE_PASS4, PHASE_ABORT})) begin
        monitor_errors++;
        $display("  monitor cycle %0d: thinning unit busy in %s", cycle, phase.name());
      end

      // Check the odd flag is high exactly through an odd kernel load
      if (kload_command || kload_odd_command) expected_fill_odd_r <= kload_odd_command;
      if (fill_kload_odd != (kload_busy && expected_fill_odd_r)) begin
        monitor_errors++;
        $display("  monitor cycle %0d: odd load flag %0b with load busy %0b", cycle,
                 fill_kload_odd, kload_busy);
      end
      if (window_valid) window_valid_cycle <= cycle;
      if (window_done) window_done_cycle <= cycle;
      for (int unit = 0; unit < STANDS; unit++) begin
        if (stand_start[unit]) stand_start_count[unit]++;
        if (unit_abort && stand_busy[unit]) stand_abort_seen[unit]++;
        // Check the clock runs for a start or while busy
        if ((stand_start[unit] || stand_busy[unit]) && !unit_enables[STAND_UNIT[unit]]) begin
          monitor_errors++;
          $display("  monitor cycle %0d: unit %0d gated while started or busy", cycle, unit);
        end
      end

      // Check the kernel bank clock during window accesses
      if ((window_valid || window_pending_r || window_done) && !unit_enables[UNIT_KBANK]) begin
        monitor_errors++;
        $display("  monitor cycle %0d: kernel bank gated during a window access", cycle);
      end
      if (window_valid && !window_active) begin
        monitor_errors++;
        $display("  monitor cycle %0d: window valid without active", cycle);
      end
      if (window_done && !window_active) begin
        monitor_errors++;
        $display("  monitor cycle %0d: window done without active", cycle);
      end

      // Check starts only in the first cycle of their phase
      if (fill_start != (phase == PHASE_FILL && last_phase != PHASE_FILL)
          || grad_start != (phase == PHASE_PASS1 && last_phase != PHASE_PASS1)
          || freq_start != (phase == PHASE_PASS2 && last_phase != PHASE_PASS2)
          || gabor_start != (phase == PHASE_PASS3 && last_phase != PHASE_PASS3)
          || kbank_start != gabor_start || wdma_start != gabor_start
          || orient_start != grad_start || segm_start != grad_start
          || wdma_map_start != (phase == PHASE_DRAIN && last_phase != PHASE_DRAIN)
          || thin_start != (phase == PHASE_PASS4 && last_phase != PHASE_PASS4)
          || thin_pass3_start != (gabor_start && config_shadow.thin)
          || unit_abort != (phase == PHASE_ABORT && last_phase != PHASE_ABORT)) begin
        monitor_errors++;
        $display("  monitor cycle %0d: start pulse outside the first cycle of its phase", cycle);
      end

      // Model the counters
      if (start_command) begin
        for (int counter = 0; counter < CYCLE_COUNTERS; counter++) model_cycles[counter] <= 0;
        for (int counter = 0; counter < ENABLE_COUNTERS; counter++) model_enables[counter] <= 0;
        model_load_waits <= 0;
        model_pass4 <= 0;
      end else if (job_busy) begin
        model_cycles[0] <= model_cycles[0] + 1;
        model_pass4 <= model_pass4 + 32'(phase == PHASE_PASS4);
        model_load_waits <= model_load_waits + 32'(load_wait);
        case (phase)
          PHASE_FILL: model_cycles[1] <= model_cycles[1] + 1;
          PHASE_PASS1: model_cycles[2] <= model_cycles[2] + 1;
          PHASE_FIELD: model_cycles[3] <= model_cycles[3] + 1;
          PHASE_PASS2: model_cycles[4] <= model_cycles[4] + 1;
          PHASE_FILLIN: model_cycles[5] <= model_cycles[5] + 1;
          PHASE_PASS3: model_cycles[6] <= model_cycles[6] + 1;
          PHASE_DRAIN, PHASE_ABORT: model_cycles[7] <= model_cycles[7] + 1;
          default: ;
        endcase
        for (int counter = 0; counter < UNIT_THIN; counter++) begin
          model_enables[counter] <= model_enables[counter] + 32'(unit_enables[counter]);
        end
        model_enables[ENABLE_TREE] <= model_enables[ENABLE_TREE] + 32'(tree_enable);
        model_enables[ENABLE_NORM] <= model_enables[ENABLE_NORM] + 32'(norm_enable);
        model_enables[ENABLE_THIN] <= model_enables[ENABLE_THIN] + 32'(unit_enables[UNIT_THIN]);
      end
    end else begin
      last_phase <= PHASE_IDLE;
      for (int counter = 0; counter < CYCLE_COUNTERS; counter++) model_cycles[counter] <= 0;
      for (int counter = 0; counter < ENABLE_COUNTERS; counter++) model_enables[counter] <= 0;
      model_load_waits <= 0;
      model_pass4 <= 0;
    end
  end

  // Stop a hung simulation
  always @(posedge clk) begin
    if (cycle > WATCHDOG_CYCLES) begin
      tally.abandon($sformatf("%0d cycles", cycle));
    end
  end

  // APB master
  int apb_waits;
  int apb_access_cycle;

  task automatic apb_at(input int access_cycle, input logic write,
                        input logic [APB_ADDR_WIDTH-1:0] address, input logic [31:0] data,
                        input logic [3:0] strobe, output logic [31:0] read_data,
                        output logic error);
    @(negedge clk);
    while (cycle < access_cycle - 1) @(negedge clk);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = address;
    pwdata = data;
    pstrb = write ? strobe : 4'h0;
    @(negedge clk);
    penable   = 1'b1;
    apb_waits = 0;
    #1;
    while (!pready && apb_waits < WAIT_LIMIT) begin
      @(negedge clk);
      #1;
      apb_waits++;
    end
    check(pready, "APB transfer timed out");
    read_data = prdata;
    error = pslverr;
    apb_access_cycle = cycle;
    @(posedge clk);
    #1;
    psel = 1'b0;
    penable = 1'b0;
  endtask

  task automatic apb_write(input logic [APB_ADDR_WIDTH-1:0] address, input logic [31:0] data,
                           output logic error);
    logic [31:0] unused;
    apb_at(0, 1'b1, address, data, 4'hF, unused, error);
  endtask

  task automatic write_ok(input logic [APB_ADDR_WIDTH-1:0] address, input logic [31:0] data);
    logic error;
    apb_write(address, data, error);
    check(!error, $sformatf("write 0x%03h refused", address));
  endtask

  task automatic write_refused(input logic [APB_ADDR_WIDTH-1:0] address, input logic [31:0] data);
    logic error;
    apb_write(address, data, error);
    check(error, $sformatf("write 0x%03h not refused", address));
    check(apb_waits == 0, "refused write took wait states");
  endtask

  task automatic read_reg(input logic [APB_ADDR_WIDTH-1:0] address, output logic [31:0] data);
    logic error;
    apb_at(0, 1'b0, address, 32'h0, 4'h0, data, error);
    check(!error, $sformatf("read 0x%03h refused", address));
  endtask

  task automatic expect_reg(input logic [APB_ADDR_WIDTH-1:0] address, input logic [31:0] expected);
    logic [31:0] data;
    read_reg(address, data);
    check(data == expected, $sformatf(
          "register 0x%03h read 0x%08h expected 0x%08h", address, data, expected));
  endtask

  // Wait helpers, all polling at the falling edge
  task automatic wait_cycles(input int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_phase(input phase_e target);
    int waited = 0;
    while (phase != target && waited < WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    check(phase == target, $sformatf("phase %s not reached", target.name()));
  endtask

  task automatic wait_idle();
    int waited = 0;
    @(negedge clk);
    while ((job_busy || kload_busy) && waited < WAIT_LIMIT) begin
      @(negedge clk);
      waited++;
    end
    check(!job_busy && !kload_busy, "job did not end");
    @(negedge clk);
  endtask

  task automatic wait_qchannel(input logic accept_low, input logic deny_high);
    int waited = 0;
    while ((qacceptn != !accept_low || qdeny != deny_high) && waited < 20) begin
      @(negedge clk);
      waited++;
    end
    check(qacceptn == !accept_low && qdeny == deny_high, $sformatf(
          "Q-channel qacceptn %0b qdeny %0b", qacceptn, qdeny));
  endtask

  // Run an access six cycles ahead while a Q-channel request falls offset cycles from the
  // access, and give the cycle at which the synchronized request fell
  task automatic race_access(input int offset, input logic write,
                             input logic [APB_ADDR_WIDTH-1:0] address, input logic [31:0] wdata,
                             output int access, output int sync_low, output logic [31:0] read_data,
                             output logic error);
    wait_cycles(2);
    access   = cycle + 6;
    sync_low = -1;
    fork
      apb_at(access, write, address, wdata, 4'hF, read_data, error);
      begin
        while (cycle < access - 2 + offset) @(negedge clk);
        qreqn = 1'b0;
        while (qreqn_sync) @(negedge clk);
        sync_low = cycle;
      end
    join
  endtask

  // Check the outcome of a command raced against a request: refused and nothing run if the
  // request fell first, else run to its end with the request denied. Release the request.
  task automatic check_command_race(input int offset, input int access, input int sync_low,
                                    input logic error, input logic load, input string cycle_name,
                                    input string command, input string work);
    if (offset == 0) begin
      check(sync_low == access, {"request not decided in the ", cycle_name, " cycle"});
    end
    if (sync_low < access) begin
      check(error, $sformatf("offset %0d: %s accepted while stopped", offset, command));
      wait_qchannel(1'b1, 1'b0);
      check(phase_log.size() == 0, {work, " ran while stopped"});
    end else begin
      check(!error, $sformatf("offset %0d: %s refused", offset, command));
      wait_qchannel(1'b0, 1'b1);
      wait_idle();
      check((load ? kload_ok_count : done_count) == 1, {"raced ", work, " did not finish"});
    end
    qreqn = 1'b1;
    wait_qchannel(1'b0, 1'b0);
  endtask

  // Drop the Q-channel request offset cycles from the planned end of a job or load, and
  // expect the end on time and the request accepted after it
  task automatic race_end(input int start, input int length, input int offset, input string what);
    while (cycle < start + length - 2 + offset) @(negedge clk);
    qreqn = 1'b0;
    wait_idle();
    check(end_cycle == start + length, {what, " end not at the planned cycle"});
    wait_qchannel(1'b0, 1'b1);
    check(qacceptn, $sformatf("offset %0d: request at the %s end accepted", offset, what));
    qreqn = 1'b1;
    wait_qchannel(1'b0, 1'b0);
  endtask

  // Set stand-in timing
  task automatic default_units();
    stand_length[STAND_FILL]   = 20;
    stand_length[STAND_GRAD]   = 16;
    stand_length[STAND_ORIENT] = 30;
    stand_length[STAND_SEGM]   = 26;
    stand_length[STAND_FREQ]   = 24;
    stand_length[STAND_GABOR]  = 22;
    stand_length[STAND_WDMA]   = 4;
    for (int unit = 0; unit < STANDS; unit++) begin
      stand_abort_length[unit] = 1;
      stand_error_at[unit] = 0;
    end
    stand_abort_length[STAND_FILL] = 5;
    stand_abort_length[STAND_WDMA] = 7;
    stand_length[STAND_THIN] = 18;
    stand_abort_length[STAND_THIN] = 2;
    thin_result_iterations = 3;
    thin_result_converged = 1'b1;
    fill_in_length = 8;
    map_length = 12;
    kload_length = 30;
    window_delay = 3;
  endtask

  task automatic long_units();
    stand_length[STAND_FILL] = 40;
    stand_length[STAND_GRAD] = 40;
    stand_length[STAND_ORIENT] = 80;
    stand_length[STAND_SEGM] = 70;
    stand_length[STAND_FREQ] = 80;
    stand_length[STAND_GABOR] = 40;
    stand_length[STAND_THIN] = 60;
    fill_in_length = 40;
    map_length = 40;
    kload_length = 60;
  endtask

  // Write a good configuration
  task automatic configure_good();
    write_ok(WIDTH, 32'd64);
    write_ok(HEIGHT, 32'd64);
    write_ok(FRAME_BASE, 32'h1000_0000);
    write_ok(IMAGE_BASE, 32'h2000_0000);
    write_ok(MAP_BASE, 32'h3000_0000);
    write_ok(KVALID, 32'h1);
  endtask

  // Clear interrupt status and error log
  task automatic clear_status();
    write_ok(IRQ_STATUS, 32'hF);
    write_ok(ERR_CAUSE, 32'h0);
  endtask

  task automatic start_job();
    clear_log();
    write_ok(CTRL, START);
  endtask

  task automatic apply_reset();
    psel = 1'b0;
    penable = 1'b0;
    u_clock.reset(4);
    @(negedge clk);
  endtask

  // Check the end event, interrupt and log after a job
  task automatic check_end(input int done, input int error, input int aborted,
                           input logic [31:0] irq_status);
    check(done_count == done && error_count == error && aborted_count == aborted, $sformatf(
          "end events done %0d error %0d aborted %0d", done_count, error_count, aborted_count));
    expect_reg(IRQ_STATUS, irq_status);
  endtask

  task automatic check_phases(input phase_e expected[$]);
    string seen = "";
    foreach (phase_log[index]) seen = {seen, " ", phase_log[index].name()};
    check(phase_log.size() == expected.size(), $sformatf("phase order:%s", seen));
    foreach (expected[index]) begin
      if (index < phase_log.size()) begin
        check(phase_log[index] == expected[index], $sformatf("phase order:%s", seen));
      end
    end
  endtask

  task automatic check_counters();
    logic [31:0] data;
    for (int counter = 0; counter < CYCLE_COUNTERS; counter++) begin
      read_reg(CYCLES + 14'(4 * counter), data);
      check(data == model_cycles[counter], $sformatf(
            "cycle counter %0d read %0d expected %0d", counter, data, model_cycles[counter]));
    end
    for (int counter = 0; counter < ENABLE_COUNTERS; counter++) begin
      read_reg(ENABLES + 14'(4 * counter), data);
      check(data == model_enables[counter], $sformatf(
            "enable counter %0d read %0d expected %0d", counter, data, model_enables[counter]));
    end
    read_reg(LOAD_WAITS, data);
    check(data == model_load_waits, $sformatf(
          "load-wait counter read %0d expected %0d", data, model_load_waits));
    read_reg(CYCLES_PASS4, data);
    check(data == model_pass4, $sformatf("pass 4 counter read %0d expected %0d", data, model_pass4
          ));
  endtask

  // Configuration check case
  typedef struct {
    logic [31:0] width;
    logic [31:0] height;
    logic [31:0] frame_base;
    logic [31:0] image_base;
    logic [31:0] map_base;
    logic [31:0] kvalid;
    logic [31:0] mode;
    logic [31:0] odd_base;
    cause_e cause;
  } config_case_t;

  // Tests
  task automatic test_reset_values();
    logic [31:0] data;
    begin_test("reset_values");

    // Check ready and enables while reset is low
    u_clock.assert_reset();
    psel = 1'b1;
    penable = 1'b1;
    pwrite = 1'b0;
    paddr = ID;
    for (int step = 0; step < 4; step++) begin
      @(negedge clk);
      check(!pready && !pslverr, "APB answers in reset");
      check(&unit_enables, "unit clock gated in reset");
      check(!irq && qacceptn && !qdeny && !qactive, "power or interrupt outputs in reset");
    end
    psel = 1'b0;
    penable = 1'b0;
    u_clock.release_reset();

    // Read every register
    expect_reg(ID, 32'h4E47_4233);
    check(apb_waits == 0, "register read took wait states");
    expect_reg(CTRL, 0);
    expect_reg(STATUS, 0);
    expect_reg(IRQ_STATUS, 0);
    expect_reg(IRQ_ENABLE, 0);
    expect_reg(KVALID, 0);
    expect_reg(ERR_CAUSE, 0);
    expect_reg(ERR_ADDR, 0);
    for (logic [APB_ADDR_WIDTH-1:0] address = WIDTH; address <= THIN_STATUS; address += 4) begin
      expect_reg(address, 0);
    end
    for (int counter = 0; counter < CYCLE_COUNTERS; counter++) begin
      expect_reg(CYCLES + 14'(4 * counter), 0);
    end
    for (int counter = 0; counter < ENABLE_COUNTERS; counter++) begin
      expect_reg(ENABLES + 14'(4 * counter), 0);
    end
    expect_reg(MODE, 0);
    expect_reg(LOAD_WAITS, 0);
    expect_reg(CYCLES_PASS4, 0);
    expect_reg(ENABLES_THIN, 0);
    check(qacceptn && !qdeny && !qactive && !irq, "power or interrupt outputs after reset");
    check(!job_busy && !kload_busy && phase == PHASE_IDLE, "sequencer not idle after reset");
    check(unit_enables == '0, "unit clocks enabled when idle");
    end_test();
  endtask

  task automatic test_register_access();
    logic error;
    logic [31:0] data;
    logic [APB_ADDR_WIDTH-1:0] unmapped[8] = '{
        15'h074,
        15'h07C,
        15'h0A8,
        15'h0F4,
        15'h100,
        15'h1FFC,
        15'h3900,
        15'h3FFC
    };
    begin_test("register_access");

    // Write ones and read field masks
    write_ok(IRQ_ENABLE, 32'hFFFF_FFFF);
    expect_reg(IRQ_ENABLE, 32'hF);
    write_ok(WIDTH, 32'hFFFF_FFFF);
    expect_reg(WIDTH, 32'h1FF);
    write_ok(HEIGHT, 32'hFFFF_FFFF);
    expect_reg(HEIGHT, 32'h1FF);
    write_ok(15'h028, 32'hFFFF_FFFF);
    expect_reg(15'h028, 32'hFFFF);
    write_ok(15'h02C, 32'hFFFF_FFFF);
    expect_reg(15'h02C, 32'hFF);
    write_ok(15'h030, 32'hFFFF_FFFF);
    expect_reg(15'h030, 32'hFF);
    write_ok(15'h034, 32'hFFFF_FFFF);
    expect_reg(15'h034, 32'h7);
    write_ok(15'h038, 32'hFFFF_FFFF);
    expect_reg(15'h038, 32'h1F);
    write_ok(15'h03C, 32'hFFFF_FFFF);
    expect_reg(15'h03C, 32'hFF);
    write_ok(15'h040, 32'hFFFF_FFFF);
    expect_reg(15'h040, 32'hFF);
    write_ok(FRAME_BASE, 32'h1234_5678);
    expect_reg(FRAME_BASE, SENSOR_BUILD ? 32'h0 : 32'h1234_5678);
    write_ok(IMAGE_BASE, 32'h9ABC_DEF0);
    expect_reg(IMAGE_BASE, 32'h9ABC_DEF0);
    write_ok(MAP_BASE, 32'h0F0F_0F08);
    expect_reg(MAP_BASE, 32'h0F0F_0F08);
    write_ok(KERNEL_BASE, 32'h4444_0000);
    expect_reg(KERNEL_BASE, SENSOR_BUILD ? 32'h0 : 32'h4444_0000);
    write_ok(MODE, 32'hFFFF_FFFF);
    expect_reg(MODE, 32'h7);
    apb_at(0, 1'b1, MODE, 32'h0, 4'b1110, data, error);
    expect_reg(MODE, 32'h7);
    write_ok(MODE, MODE_THIN);
    expect_reg(MODE, MODE_THIN);
    write_ok(MODE, 32'h2);
    expect_reg(MODE, 32'h2);
    write_ok(MODE, 32'h0);
    expect_reg(MODE, 32'h0);
    write_ok(ODD_BASE, 32'hFFFF_FFFF);
    expect_reg(ODD_BASE, 32'hFFFF_FFFF);
    apb_at(0, 1'b1, ODD_BASE, 32'h0, 4'b0010, data, error);
    expect_reg(ODD_BASE, 32'hFFFF_00FF);
    write_ok(ODD_BASE, 32'h5A5A_A5A0);
    expect_reg(ODD_BASE, 32'h5A5A_A5A0);
    write_ok(ODD_SHIFT, 32'hFFFF_FFFF);
    expect_reg(ODD_SHIFT, 32'h1F);
    write_ok(ODD_KERNEL_BASE, 32'h7654_3210);
    expect_reg(ODD_KERNEL_BASE, SENSOR_BUILD ? 32'h0 : 32'h7654_3210);
    expect_reg(KERNEL_BASE, SENSOR_BUILD ? 32'h0 : 32'h4444_0000);
    write_ok(KERNEL_BASE, 32'h0);
    expect_reg(ODD_KERNEL_BASE, SENSOR_BUILD ? 32'h0 : 32'h7654_3210);
    write_ok(ODD_KERNEL_BASE, 32'h0);
    write_ok(ODD_BASE, 32'h0);
    write_ok(ODD_SHIFT, 32'h0);

    // Write the thinning registers, field by field and byte by byte
    write_ok(THIN_CTRL, 32'hFFFF_FFFF);
    expect_reg(THIN_CTRL, THIN_CTRL_MASK);
    apb_at(0, 1'b1, THIN_CTRL, 32'h0, 4'b0100, data, error);
    expect_reg(THIN_CTRL, 32'h0000_01FF);
    apb_at(0, 1'b1, THIN_CTRL, 32'h0, 4'b0010, data, error);
    expect_reg(THIN_CTRL, 32'h0000_00FF);
    apb_at(0, 1'b1, THIN_CTRL, 32'h00A5_0180, 4'b0101, data, error);
    expect_reg(THIN_CTRL, 32'h0005_0080);
    write_ok(BIN_BASE, 32'hFFFF_FFFF);
    expect_reg(BIN_BASE, 32'hFFFF_FFFF);
    apb_at(0, 1'b1, BIN_BASE, 32'h0, 4'b1000, data, error);
    expect_reg(BIN_BASE, 32'h00FF_FFFF);
    write_ok(SKEL_BASE, 32'h1357_9BDF);
    expect_reg(SKEL_BASE, 32'h1357_9BDF);
    expect_reg(BIN_BASE, 32'h00FF_FFFF);
    write_ok(THIN_STATUS, 32'hFFFF_FFFF);
    expect_reg(THIN_STATUS, 0);
    write_ok(CYCLES_PASS4, 32'h5);
    expect_reg(CYCLES_PASS4, 0);
    write_ok(ENABLES_THIN, 32'h5);
    expect_reg(ENABLES_THIN, 0);
    check(config_shadow == '0, "shadow changed without a start");
    write_ok(MODE, 32'h0);
    write_ok(THIN_CTRL, 32'h0);
    write_ok(BIN_BASE, 32'h0);
    write_ok(SKEL_BASE, 32'h0);
    check(apb_waits == 0, "register access took wait states");

    // Write single bytes
    apb_at(0, 1'b1, IMAGE_BASE, 32'h1122_3344, 4'b0100, data, error);
    check(!error, "strobed write refused");
    expect_reg(IMAGE_BASE, 32'h9A22_DEF0);
    apb_at(0, 1'b1, WIDTH, 32'h0000_0100, 4'b0001, data, error);
    expect_reg(WIDTH, 32'h0000_0100);
    apb_at(0, 1'b1, WIDTH, 32'h0000_0040, 4'b0001, data, error);
    expect_reg(WIDTH, 32'h0000_0140);
    apb_at(0, 1'b1, WIDTH, 32'h0000_0000, 4'b0010, data, error);
    expect_reg(WIDTH, 32'h0000_0040);
    apb_at(0, 1'b1, IRQ_ENABLE, 32'h0, 4'b1110, data, error);
    expect_reg(IRQ_ENABLE, 32'hF);

    // Ignore writes to read-only and unmapped addresses
    write_ok(ID, 32'h0);
    expect_reg(ID, 32'h4E47_4233);
    write_ok(STATUS, 32'hFFFF_FFFF);
    expect_reg(STATUS, 0);
    write_ok(ERR_ADDR, 32'hFFFF_FFFF);
    expect_reg(ERR_ADDR, 0);
    write_ok(CYCLES, 32'h5);
    expect_reg(CYCLES, 0);
    write_ok(ENABLES + 15'h2C, 32'h5);
    expect_reg(ENABLES + 15'h2C, 0);
    write_ok(LOAD_WAITS, 32'h5);
    expect_reg(LOAD_WAITS, 0);
    foreach (unmapped[index]) begin
      write_ok(unmapped[index], 32'hFFFF_FFFF);
      expect_reg(unmapped[index], 0);
      check(apb_waits == 0, "unmapped access took wait states");
    end

    // Ignore the low address bits
    expect_reg(IMAGE_BASE + 15'h3, 32'h9A22_DEF0);

    // Read CTRL as zero
    expect_reg(CTRL, 0);

    // Write and read KVALID when idle, one bit per set
    write_ok(KVALID, 32'h1);
    expect_reg(KVALID, 32'h1);
    expect_reg(STATUS, 32'h4);
    write_ok(KVALID, 32'hFFFF_FFFE);
    expect_reg(KVALID, KVALID_ODD);
    expect_reg(STATUS, STATUS_KVALID_ODD);
    check(!kernels_valid && odd_kernels_valid, "KVALID bits not passed to the sequencer");
    write_ok(KVALID, KVALID_BOTH);
    expect_reg(STATUS, 32'h4 | STATUS_KVALID_ODD);
    apb_at(0, 1'b1, KVALID, 32'h0, 4'b1110, data, error);
    expect_reg(KVALID, KVALID_BOTH);
    write_ok(KVALID, 32'h0);
    expect_reg(KVALID, 32'h0);
    write_ok(IRQ_ENABLE, 32'h0);
    end_test();
  endtask

  task automatic test_commands();
    logic error;
    logic [31:0] data;
    logic [31:0] several[8] = '{3, 5, 6, 7, 9, 10, 12, 15};
    begin_test("commands");
    default_units();
    configure_good();

    // Refuse several command bits
    foreach (several[index]) begin
      clear_log();
      write_refused(CTRL, several[index]);
      wait_cycles(3);
      check(!job_busy && !kload_busy && phase_log.size() == 0, "refused command ran");
      expect_reg(KVALID, 32'h1);
    end

    // Do nothing for zero and unstrobed commands
    clear_log();
    write_ok(CTRL, 32'h0);
    apb_at(0, 1'b1, CTRL, START, 4'b1110, data, error);
    check(!error, "unstrobed command refused");
    apb_at(0, 1'b1, CTRL, KLOAD_ODD, 4'b1110, data, error);
    check(!error, "unstrobed odd kernel load refused");
    write_ok(CTRL, 32'hFFFF_FFF0);
    wait_cycles(3);
    check(!job_busy && !kload_busy && phase_log.size() == 0, "empty command started a job");

    // Ignore abort when idle
    write_ok(CTRL, ABORT);
    wait_cycles(3);
    check(!job_busy && phase_log.size() == 0 && aborted_count == 0, "idle abort did something");
    expect_reg(IRQ_STATUS, 0);

    // Refuse start, load and KVALID while busy
    long_units();
    start_job();
    wait_cycles(2);
    write_refused(CTRL, START);
    write_refused(CTRL, KLOAD);
    write_refused(CTRL, KLOAD_ODD);
    write_refused(KVALID, 32'h0);
    expect_reg(KVALID, 32'h1);
    check(fill_kload_start_count == 0, "kernel load started during a job");
    data = 0;
    read_reg(STATUS, data);
    check(data[0] == 1'b1, "STATUS.BUSY low during a job");
    check(data[7:4] == phase, "STATUS.PHASE differs from the phase");
    write_ok(IRQ_ENABLE, 32'h0);
    wait_idle();
    check_end(1, 0, 0, IRQ_DONE);
    clear_status();

    // Refuse a kernel load by build, and commands during a load
    clear_log();
    if (SENSOR_BUILD) begin
      write_refused(CTRL, KLOAD);
      write_refused(CTRL, KLOAD_ODD);
      wait_cycles(3);
      check(!kload_busy && fill_kload_start_count == 0, "sensor build started a kernel load");
      expect_reg(KVALID, 32'h1);
    end else begin
      write_ok(CTRL, KLOAD);
      wait_cycles(2);
      check(kload_busy, "kernel load not busy");
      write_refused(CTRL, START);
      write_refused(CTRL, KLOAD);
      write_refused(CTRL, KLOAD_ODD);
      write_refused(KVALID, 32'h1);
      write_refused(CTRL, 32'h3);
      wait_idle();
      check(kload_done_count == 1 && kload_ok_count == 1, "kernel load did not end");
      clear_status();

      // Refuse every command but ABORT during an odd load
      clear_log();
      write_ok(CTRL, KLOAD_ODD);
      wait_cycles(2);
      check(kload_busy, "odd kernel load not busy");
      write_refused(CTRL, START);
      write_refused(CTRL, KLOAD);
      write_refused(CTRL, KLOAD_ODD);
      write_refused(KVALID, 32'h3);
      write_ok(CTRL, ABORT);
      wait_idle();
      check(
          kload_done_count == 1 && kload_ok_count == 1 && unit_abort_count == 0 &&
                aborted_count == 0 && phase_log.size() == 2 && fill_kload_start_count == 1,
          "odd kernel load with refused commands");
      expect_reg(KVALID, KVALID_BOTH);
      clear_status();
    end
    default_units();
    end_test();
  endtask

  task automatic test_shadow();
    job_config_t first;
    begin_test("shadow");
    default_units();
    long_units();
    configure_good();
    write_ok(15'h028, 32'h1234);
    write_ok(15'h040, 32'h55);
    write_ok(MODE, 32'h7);
    write_ok(ODD_BASE, 32'h4444_0008);
    write_ok(ODD_SHIFT, 32'h0D);
    write_ok(THIN_CTRL, 32'h000C_01A7);
    write_ok(BIN_BASE, 32'h7777_0010);
    write_ok(SKEL_BASE, 32'h7778_0018);
    write_ok(KVALID, KVALID_BOTH);
    start_job();
    first = config_shadow;
    check(
        first.width == 64 && first.variance_threshold == 16'h1234 && first.fill_value == 8'h55
            && first.blend && first.quad && first.odd_base == 32'h4444_0008
            && first.odd_shift == 5'h0D && first.thin && first.thin_threshold == 8'hA7
            && first.thin_polarity && first.thin_max_iterations == 4'hC
            && first.bin_base == 32'h7777_0010 && first.skel_base == 32'h7778_0018,
        "shadow not loaded at start");

    // Write every job register during the job
    write_ok(WIDTH, 32'd256);
    write_ok(HEIGHT, 32'd400);
    write_ok(15'h028, 32'hBEEF);
    write_ok(15'h02C, 32'h11);
    write_ok(15'h030, 32'h22);
    write_ok(15'h034, 32'h3);
    write_ok(15'h038, 32'h4);
    write_ok(15'h03C, 32'h66);
    write_ok(15'h040, 32'h77);
    write_ok(FRAME_BASE, 32'h1111_1110);
    write_ok(IMAGE_BASE, 32'h2222_2220);
    write_ok(MAP_BASE, 32'h3333_3330);
    write_ok(MODE, 32'h0);
    write_ok(ODD_BASE, 32'h5555_5550);
    write_ok(ODD_SHIFT, 32'h3);
    write_ok(ODD_KERNEL_BASE, 32'h6666_6660);
    write_ok(THIN_CTRL, 32'h0003_0022);
    write_ok(BIN_BASE, 32'h8888_0000);
    write_ok(SKEL_BASE, 32'h9999_0008);
    check(config_shadow == first, "shadow changed during the job");
    wait_phase(PHASE_PASS4);
    write_ok(THIN_CTRL, 32'h0009_0133);
    write_ok(SKEL_BASE, 32'h9999_0000);
    check(config_shadow == first, "shadow changed in pass 4");
    expect_reg(THIN_CTRL, 32'h0009_0133);
    expect_reg(MODE, 0);
    expect_reg(ODD_BASE, 32'h5555_5550);
    expect_reg(WIDTH, 256);
    expect_reg(15'h028, 32'hBEEF);
    while (job_busy) begin
      @(negedge clk);
      check(config_shadow == first, "shadow changed during the job");
    end
    wait_idle();
    check_end(1, 0, 0, IRQ_DONE);
    clear_status();

    // Take the new values at the next start
    start_job();
    check(
        config_shadow.width == 256 && config_shadow.height == 400
          && config_shadow.variance_threshold == 16'hBEEF
          && config_shadow.coherence_threshold == 8'h11
          && config_shadow.target_deviation == 8'h22 && config_shadow.default_frequency == 3'h3
          && config_shadow.output_shift == 5'h4 && config_shadow.output_offset == 8'h66
          && config_shadow.fill_value == 8'h77
          && config_shadow.frame_base == (SENSOR_BUILD ? 32'h0 : 32'h1111_1110)
          && config_shadow.image_base == 32'h2222_2220 && config_shadow.map_base == 32'h3333_3330
          && !config_shadow.blend && !config_shadow.quad
          && config_shadow.odd_base == 32'h5555_5550 && config_shadow.odd_shift == 5'h3
          && !config_shadow.thin && config_shadow.thin_threshold == 8'h33
          && config_shadow.thin_polarity && config_shadow.thin_max_iterations == 4'h9
          && config_shadow.bin_base == 32'h8888_0000 && config_shadow.skel_base == 32'h9999_0000,
        "shadow not reloaded at the next start");
    wait_idle();
    check_end(1, 0, 0, IRQ_DONE);
    clear_status();
    default_units();
    end_test();
  endtask

  task automatic test_phase_order();
    logic [31:0] data;
    int job_start;
    begin_test("phase_order");
    for (int trial = 0; trial < 6; trial++) begin
      default_units();
      if (trial > 0) begin
        for (int unit = 0; unit < STANDS; unit++) begin
          stand_length[unit] = $urandom_range(40, 1);
        end
        fill_in_length = $urandom_range(30, 0);
        map_length = $urandom_range(30, 1);
      end
      configure_good();
      start_job();
      job_start = apb_access_cycle;
      check(start_cycle == job_start, "start pulse not in the access cycle");
      wait_idle();
      check_phases('{PHASE_CHECK, PHASE_FILL, PHASE_PASS1, PHASE_FIELD, PHASE_PASS2, PHASE_FILLIN,
                   PHASE_PASS3, PHASE_DRAIN, PHASE_IDLE});
      check(phase_cycle_log[0] == job_start + 1, "check phase not in the cycle after start");
      check(phase_cycle_log[1] == job_start + 2, "fill phase not two cycles after start");
      check(end_cycle == phase_cycle_log[8], "end event not in the first idle cycle");
      check(
          stand_start_count[STAND_FILL] == 1 && stand_start_count[STAND_GRAD] == 1
            && stand_start_count[STAND_FREQ] == 1 && stand_start_count[STAND_WDMA] == 1,
          "each unit not started once");
      check(unit_abort_count == 0 && error_valid_count == 0, "abort or error in a good job");
      check_end(1, 0, 0, IRQ_DONE);
      check_counters();
      read_reg(CYCLES, data);
      check(data == 32'(end_cycle - job_start - 1), $sformatf(
            "job cycles %0d, start %0d end %0d", data, job_start, end_cycle));
      check(irq == 1'b0, "interrupt with enable clear");
      write_ok(IRQ_ENABLE, IRQ_DONE);
      wait_cycles(2);
      check(irq == 1'b1, "interrupt low with DONE enabled");
      write_ok(IRQ_STATUS, IRQ_DONE);
      expect_reg(IRQ_STATUS, 0);
      check(irq == 1'b0, "interrupt high after clear");
      write_ok(IRQ_ENABLE, 0);
      clear_status();
    end
    default_units();
    end_test();
  endtask

  task automatic test_config_errors();
    config_case_t cases[$];
    logic [31:0] data;
    begin_test("config_errors");
    default_units();
    cases = '{
        '{48, 64, 0, 0, 0, 1, 0, 0, CAUSE_SIZE},
        '{272, 64, 0, 0, 0, 1, 0, 0, CAUSE_SIZE},
        '{72, 64, 0, 0, 0, 1, 0, 0, CAUSE_SIZE},
        '{64, 32, 0, 0, 0, 1, 0, 0, CAUSE_SIZE},
        '{64, 416, 0, 0, 0, 1, 0, 0, CAUSE_SIZE},
        '{64, 392, 0, 0, 0, 1, 0, 0, CAUSE_SIZE},
        '{0, 0, 0, 0, 0, 1, 0, 0, CAUSE_SIZE},
        '{48, 64, 4, 4, 4, 0, 0, 0, CAUSE_SIZE},
        '{64, 64, 0, 4, 0, 1, 0, 0, CAUSE_ALIGN},
        '{256, 400, 0, 0, 1, 1, 0, 0, CAUSE_ALIGN},
        '{64, 64, 2, 0, 0, 1, 0, 0, SENSOR_BUILD ? CAUSE_NONE : CAUSE_ALIGN},
        '{64, 64, 0, 32'h8000_0004, 0, 0, 0, 0, CAUSE_ALIGN},
        '{64, 64, 0, 0, 0, 0, 0, 0, CAUSE_KERNELS},
        '{256, 400, 8, 8, 8, 1, 0, 0, CAUSE_NONE},
        '{64, 400, 0, 0, 0, 1, 0, 0, CAUSE_NONE},
        '{64, 64, 0, 0, 0, 3, 2, 4, CAUSE_ALIGN},
        '{64, 64, 0, 0, 0, 1, 2, 4, CAUSE_ALIGN},
        '{64, 64, 0, 0, 0, 1, 1, 4, CAUSE_NONE},
        '{64, 64, 0, 0, 0, 1, 0, 32'h8000_0001, CAUSE_NONE},
        '{64, 64, 0, 0, 0, 1, 2, 0, CAUSE_KERNELS},
        '{64, 64, 0, 0, 0, 2, 2, 0, CAUSE_KERNELS},
        '{64, 64, 0, 0, 0, 2, 0, 0, CAUSE_KERNELS},
        '{64, 64, 0, 0, 0, 0, 3, 0, CAUSE_KERNELS},
        '{64, 64, 0, 0, 0, 3, 3, 8, CAUSE_NONE},
        '{64, 64, 0, 0, 0, 3, 0, 0, CAUSE_NONE},
        '{48, 64, 0, 0, 0, 0, 2, 4, CAUSE_SIZE},
        '{64, 64, 0, 4, 0, 0, 2, 0, CAUSE_ALIGN}
    };
    foreach (cases[index]) begin
      write_ok(WIDTH, cases[index].width);
      write_ok(HEIGHT, cases[index].height);
      write_ok(FRAME_BASE, cases[index].frame_base);
      write_ok(IMAGE_BASE, cases[index].image_base);
      write_ok(MAP_BASE, cases[index].map_base);
      write_ok(KVALID, cases[index].kvalid);
      write_ok(MODE, cases[index].mode);
      write_ok(ODD_BASE, cases[index].odd_base);
      start_job();
      wait_idle();
      if (cases[index].cause == CAUSE_NONE) begin
        check(done_count == 1, $sformatf("case %0d did not end with DONE", index));
        expect_reg(ERR_CAUSE, 0);
      end else begin
        check_phases('{PHASE_CHECK, PHASE_IDLE});
        check(end_cycle == start_cycle + 2, "configuration error not two cycles after start");
        check(error_count == 1 && done_count == 0, $sformatf(
              "case %0d did not end with ERROR", index));
        check(stand_start_count[STAND_FILL] == 0, "fill started after a configuration error");
        expect_reg(IRQ_STATUS, IRQ_ERROR);
        expect_reg(ERR_CAUSE, 32'(cases[index].cause));
        expect_reg(ERR_ADDR, 0);
      end
      clear_status();
    end
    write_ok(MODE, 0);
    write_ok(ODD_BASE, 0);
    configure_good();
    end_test();
  endtask

  task automatic test_error_log();
    logic [31:0] data;
    logic error;
    int delta;
    begin_test("error_log");
    default_units();
    configure_good();

    // Store a fill error and end with ERROR
    stand_error_at[STAND_FILL] = 5;
    start_job();
    wait_idle();
    delta = error_valid_cycle - start_cycle;
    check_phases('{PHASE_CHECK, PHASE_FILL, PHASE_ABORT, PHASE_IDLE});
    check_end(0, 1, 0, IRQ_ERROR);
    expect_reg(ERR_CAUSE, 32'(CAUSE_READ));
    expect_reg(ERR_ADDR, 32'h8000_0005);
    write_ok(IRQ_STATUS, IRQ_ERROR);

    // Set overflow on a later error
    stand_error_at[STAND_FILL] = 0;
    stand_error_at[STAND_WDMA] = 6;
    start_job();
    wait_idle();
    check_phases('{PHASE_CHECK, PHASE_FILL, PHASE_PASS1, PHASE_FIELD, PHASE_PASS2, PHASE_FILLIN,
                 PHASE_PASS3, PHASE_ABORT, PHASE_IDLE});
    check_end(0, 1, 0, IRQ_ERROR);
    expect_reg(ERR_CAUSE, 32'(CAUSE_READ) | 32'h100);
    expect_reg(ERR_ADDR, 32'h8000_0005);
    check(stand_abort_seen[STAND_GABOR] == 1, "gabor not aborted after a write error");

    // Clear by any write, also without strobes
    apb_at(0, 1'b1, ERR_CAUSE, 32'h0, 4'h0, data, error);
    expect_reg(ERR_CAUSE, 0);
    expect_reg(ERR_ADDR, 0);
    write_ok(IRQ_STATUS, IRQ_ERROR);

    // Error in the drain phase
    stand_error_at[STAND_WDMA] = 0;
    stand_length[STAND_WDMA] = 2;
    map_length = 30;
    start_job();
    wait_phase(PHASE_DRAIN);
    stand_error_at[STAND_WDMA] = g_stand[STAND_WDMA].age_r + 5;
    wait_idle();
    check_phases('{PHASE_CHECK, PHASE_FILL, PHASE_PASS1, PHASE_FIELD, PHASE_PASS2, PHASE_FILLIN,
                 PHASE_PASS3, PHASE_DRAIN, PHASE_ABORT, PHASE_IDLE});
    check_end(0, 1, 0, IRQ_ERROR);
    expect_reg(ERR_CAUSE, 32'(CAUSE_WRITE));
    clear_status();
    default_units();

    // Clear in the cycle before, of and after a new error
    stand_error_at[STAND_FILL] = 5;
    for (int offset = -1; offset <= 1; offset++) begin
      start_job();
      apb_at(start_cycle + delta + offset, 1'b1, ERR_CAUSE, 32'h0, 4'hF, data, error);
      check(apb_access_cycle == start_cycle + delta + offset, "clear not at the planned cycle");
      wait_idle();
      check(error_valid_cycle == start_cycle + delta, "error not at the planned cycle");
      expect_reg(ERR_CAUSE, offset < 0 ? 32'(CAUSE_READ) : offset == 0 ? 32'(CAUSE_READ) : 32'h0);
      clear_status();
    end
    stand_error_at[STAND_FILL] = 0;

    // Keep a status bit set in its clearing cycle
    start_job();
    wait_idle();
    delta = end_cycle - start_cycle;
    write_ok(IRQ_STATUS, IRQ_DONE);
    for (int offset = -1; offset <= 1; offset++) begin
      start_job();
      apb_at(start_cycle + delta + offset, 1'b1, IRQ_STATUS, IRQ_DONE, 4'hF, data, error);
      wait_idle();
      check(end_cycle == start_cycle + delta, "job end not at the planned cycle");
      expect_reg(IRQ_STATUS, offset == 1 ? 32'h0 : IRQ_DONE);
      write_ok(IRQ_STATUS, IRQ_DONE);
    end
    clear_status();
    end_test();
  endtask

  task automatic test_abort_phases();
    phase_e targets[$];
    int first_offsets[$];
    int same_edge_seen;
    int earlier_edge_seen;
    logic [STANDS-1:0] started_in[7] = '{
        8'b00000001,
        8'b00001110,
        8'b00000000,
        8'b00010000,
        8'b00000000,
        8'b01100000,
        8'b01000000
    };
    begin_test("abort_phases");
    targets = '{
        PHASE_FILL,
        PHASE_PASS1,
        PHASE_FIELD,
        PHASE_PASS2,
        PHASE_FILLIN,
        PHASE_PASS3,
        PHASE_DRAIN
    };
    foreach (targets[index]) begin
      for (int late = 0; late < 2; late++) begin
        default_units();
        long_units();
        configure_good();
        start_job();
        wait_phase(targets[index]);
        if (late != 0) wait_cycles(5);
        write_ok(CTRL, ABORT);
        check(phase == PHASE_ABORT || !job_busy, $sformatf(
              "abort in %s not taken", targets[index].name()));
        wait_idle();
        check(
            phase_log.size() >= 2 && phase_log[phase_log.size()-2] == PHASE_ABORT
              && phase_log[phase_log.size()-3] == targets[index],
            $sformatf("abort phase not entered from %s", targets[index].name()));
        check(unit_abort_count == 1, "abort not pulsed once");
        check_end(0, 0, 1, IRQ_ABORTED);
        expect_reg(ERR_CAUSE, 0);
        check_counters();
        for (int unit = 0; unit < STANDS; unit++) begin
          check(!stand_busy[unit], "unit busy after the abort drain");
        end
        clear_status();
      end
    end

    // Abort in the first cycle of each phase
    default_units();
    configure_good();
    start_job();
    wait_idle();
    clear_status();
    first_offsets.delete();
    for (int index = 1; index < 8; index++) begin
      first_offsets.push_back(phase_cycle_log[index] - start_cycle);
    end
    foreach (first_offsets[index]) begin
      logic [31:0] data;
      logic error;
      start_job();
      apb_at(start_cycle + first_offsets[index], 1'b1, CTRL, ABORT, 4'hF, data, error);
      wait_idle();
      check(
          !error && phase_log.size() == index + 4 && phase_log[index+1] == targets[index]
            && phase_log[index+2] == PHASE_ABORT,
          $sformatf("abort in the first cycle of %s", targets[index].name()));
      check(aborted_count == 1 && unit_abort_count == 1, "abort in a first cycle not ended");
      for (int unit = 0; unit < STANDS; unit++) begin
        check(!stand_busy[unit], "unit busy after an abort in a first cycle");
        if (started_in[index][unit]) begin
          check(stand_abort_seen[unit] == 1, $sformatf(
                "unit %0d started in %s missed the abort", unit, targets[index].name()));
        end
      end
      clear_status();
    end

    // Report an error in the abort drain to the log only
    default_units();
    long_units();
    stand_abort_length[STAND_WDMA] = 20;
    stand_length[STAND_WDMA] = 100;
    start_job();
    wait_phase(PHASE_PASS3);
    wait_cycles(3);
    write_ok(CTRL, ABORT);
    stand_error_at[STAND_WDMA] = g_stand[STAND_WDMA].age_r + 4;
    wait_idle();
    check(error_valid_count == 1, "error in the abort drain not reported");
    check_end(0, 0, 1, IRQ_ABORTED);
    expect_reg(ERR_CAUSE, 32'(CAUSE_WRITE));
    clear_status();

    // Sweep an ABORT across a write error
    // The error pulse trails its port event by one cycle, so a pulse in the cycle after the
    // ABORT's access cycle stands for the same port edge and must win.
    same_edge_seen = 0;
    earlier_edge_seen = 0;
    for (int offset = 0; offset < 8; offset++) begin
      logic [31:0] data;
      logic error;
      logic expect_error;
      default_units();
      long_units();
      stand_abort_length[STAND_WDMA] = 20;
      stand_length[STAND_WDMA] = 100;
      start_job();
      wait_phase(PHASE_PASS3);
      wait_cycles(3);
      stand_error_at[STAND_WDMA] = g_stand[STAND_WDMA].age_r + 8;
      apb_at(cycle + 2 + offset, 1'b1, CTRL, ABORT, 4'hF, data, error);
      wait_idle();
      expect_error = unit_error_cycle >= 0 && unit_error_cycle <= abort_command_cycle + 1;
      if (unit_error_cycle == abort_command_cycle + 1) same_edge_seen++;
      if (unit_error_cycle == abort_command_cycle + 2) earlier_edge_seen++;
      $display("  ABORT command in cycle %0d, write error pulse in cycle %0d, %s",
               abort_command_cycle, unit_error_cycle,
               error_count != 0 ? string'("ERROR") : string'("ABORTED"));
      check(!error && unit_error_cycle >= 0, "ABORT refused or write error not given");
      check_end(0, int'(expect_error), int'(!expect_error), expect_error ? IRQ_ERROR : IRQ_ABORTED);
      expect_reg(ERR_CAUSE, 32'(CAUSE_WRITE));
      clear_status();
    end
    check(same_edge_seen != 0 && earlier_edge_seen != 0,
          "ABORT sweep missed the error edge or the edge before it");

    // Ignore abort once the job has ended
    default_units();
    start_job();
    wait_idle();
    write_ok(CTRL, ABORT);
    wait_cycles(2);
    check_end(1, 0, 0, IRQ_DONE);
    clear_status();
    default_units();
    end_test();
  endtask

  // Run a kernel load command on an unaligned base and expect the alignment error two cycles
  // after the command, with no fill
  task automatic unaligned_load(input logic [31:0] command, input logic [31:0] kvalid,
                                input string what);
    int load_start;
    clear_log();
    write_ok(CTRL, command);
    load_start = apb_access_cycle;
    wait_idle();
    check(end_cycle == load_start + 2, {what, " not two cycles after the command"});
    check(fill_kload_start_count == 0, {"fill started for an ", what});
    check(kload_done_count == 1 && kload_ok_count == 0, {what, " events"});
    expect_reg(IRQ_STATUS, IRQ_KLOAD_DONE | IRQ_ERROR);
    expect_reg(KVALID, kvalid);
    expect_reg(ERR_CAUSE, 32'(CAUSE_ALIGN));
    expect_reg(ERR_ADDR, 0);
    clear_status();
  endtask

  task automatic test_kernel_load();
    logic [31:0] data;
    int load_start;
    logic [31:0] job_cycles;
    begin_test("kernel_load");
    default_units();
    write_ok(KVALID, 32'h1);
    if (SENSOR_BUILD) begin
      write_refused(CTRL, KLOAD);
      expect_reg(KVALID, 32'h1);
      write_ok(KERNEL_BASE, 32'h100);
      expect_reg(KERNEL_BASE, 32'h0);
      end_test();
      return;
    end

    // Load successfully
    write_ok(KERNEL_BASE, 32'h4000_0000);
    read_reg(CYCLES, job_cycles);
    clear_log();
    write_ok(CTRL, KLOAD);
    load_start = apb_access_cycle;
    check(!kernels_valid, "KVALID not cleared at load");
    expect_reg(STATUS, 32'h2 | (32'(PHASE_KLOAD) << 4));
    wait_idle();
    check_phases('{PHASE_KLOAD, PHASE_IDLE});
    check(phase_cycle_log[0] == load_start + 1, "load not busy after the command");
    check(fill_kload_start_count == 1 && kload_done_count == 1 && kload_ok_count == 1,
          "kernel load events");
    check(done_count + error_count + aborted_count == 0, "job event in a kernel load");
    expect_reg(IRQ_STATUS, IRQ_KLOAD_DONE);
    expect_reg(KVALID, 32'h1);
    expect_reg(CYCLES, job_cycles);
    clear_status();

    // Ignore abort during a load
    clear_log();
    write_ok(CTRL, KLOAD);
    write_ok(CTRL, ABORT);
    wait_idle();
    check(kload_ok_count == 1 && aborted_count == 0 && unit_abort_count == 0,
          "abort changed a kernel load");
    clear_status();

    // Fail on a read error
    stand_error_at[STAND_FILL] = 7;
    clear_log();
    write_ok(CTRL, KLOAD);
    wait_idle();
    check(kload_done_count == 1 && kload_ok_count == 0, "failed load reported ok");
    expect_reg(IRQ_STATUS, IRQ_KLOAD_DONE | IRQ_ERROR);
    expect_reg(KVALID, 0);
    expect_reg(ERR_CAUSE, 32'(CAUSE_KERNEL_READ));
    expect_reg(ERR_ADDR, 32'h8000_0007);
    clear_status();
    stand_error_at[STAND_FILL] = 0;

    // Fail on an unaligned base
    write_ok(KVALID, 32'h1);
    write_ok(KERNEL_BASE, 32'h4000_0004);
    unaligned_load(KLOAD, 0, "unaligned load");

    // Start a job after a good load
    write_ok(KERNEL_BASE, 32'h4000_0000);
    write_ok(CTRL, KLOAD);
    wait_idle();
    clear_status();
    configure_good();
    start_job();
    wait_idle();
    check_end(1, 0, 0, IRQ_DONE);
    clear_status();
    end_test();
  endtask

  task automatic test_window();
    logic [31:0] data;
    logic error;
    logic [31:0] expected[int];
    int words[8] = '{0, 1, 2, 3, 4, 799, 1598, 1599};
    begin_test("window");
    default_units();
    if (!SENSOR_BUILD) begin
      apb_at(0, 1'b1, WINDOW, 32'h1234, 4'hF, data, error);
      check(error && apb_waits == 0, "window write not refused in the memory build");
      apb_at(0, 1'b0, WINDOW + 15'h18FC, 32'h0, 4'h0, data, error);
      check(error && apb_waits == 0, "window read not refused in the memory build");
      check(!window_active, "window active in the memory build");
      end_test();
      return;
    end

    // Write and read back words at both ends and in the middle
    write_ok(KVALID, 32'h0);
    foreach (words[index]) begin
      int word;
      word = words[index];
      window_delay = 1 + index % 4;
      expected[word] = $urandom;
      apb_at(0, 1'b1, WINDOW + 14'(4 * word), expected[word], 4'hF, data, error);
      check(!error, "window write refused");
      check(apb_waits == window_delay + 2, $sformatf("window write waited %0d cycles", apb_waits));
      check(window_done_cycle == apb_access_cycle, "ready not in the done cycle");
      check(window_valid_cycle == apb_access_cycle - window_delay - 1, "window valid timing");
      check(window_memory[word] == expected[word], "window write data");
    end
    foreach (expected[word]) begin
      apb_at(0, 1'b0, WINDOW + 14'(4 * word), 32'h0, 4'h0, data, error);
      check(!error && data == expected[word], $sformatf("window word %0d read 0x%08h", word, data));
    end

    // Honour strobes
    apb_at(0, 1'b1, WINDOW + 15'h8, 32'hAABB_CCDD, 4'b0101, data, error);
    apb_at(0, 1'b0, WINDOW + 15'h8, 32'h0, 4'h0, data, error);
    check(data == {expected[2][31:24], 8'hBB, expected[2][15:8], 8'hDD}, "window strobes");

    // Leave KVALID alone
    expect_reg(KVALID, 32'h0);

    // Refuse window accesses during a job
    configure_good();
    long_units();
    start_job();
    wait_cycles(3);
    apb_at(0, 1'b1, WINDOW, 32'h0, 4'hF, data, error);
    check(error && apb_waits == 0, "window write not refused during a job");
    apb_at(0, 1'b0, WINDOW, 32'h0, 4'h0, data, error);
    check(error && apb_waits == 0, "window read not refused during a job");
    check(window_memory[0] == expected[0], "refused window write changed the memory");
    wait_idle();
    clear_status();

    // Wait long for a slow kernel bank
    window_delay = 40;
    apb_at(0, 1'b0, WINDOW + 15'h4, 32'h0, 4'h0, data, error);
    check(!error && data == expected[1] && apb_waits == 42, "slow window read");
    default_units();
    end_test();
  endtask

  task automatic test_kernel_load_odd();
    logic [31:0] data;
    logic error;
    int load_start;
    int delta;
    logic [31:0] job_cycles;
    begin_test("kernel_load_odd");
    default_units();
    write_ok(KVALID, KVALID_EVEN);
    if (SENSOR_BUILD) begin
      write_refused(CTRL, KLOAD_ODD);
      wait_cycles(3);
      check(!kload_busy && fill_kload_start_count == 0, "odd kernel load ran in the sensor build");
      expect_reg(KVALID, KVALID_EVEN);
      write_ok(ODD_KERNEL_BASE, 32'h100);
      expect_reg(ODD_KERNEL_BASE, 32'h0);
      end_test();
      return;
    end

    // Load the odd set and keep the even bit
    write_ok(KERNEL_BASE, 32'h4000_0004);
    write_ok(ODD_KERNEL_BASE, 32'h5000_0000);
    read_reg(CYCLES, job_cycles);
    clear_log();
    write_ok(CTRL, KLOAD_ODD);
    load_start = apb_access_cycle;
    check(kernels_valid && !odd_kernels_valid, "odd load did not clear only KVALID.ODD");
    expect_reg(STATUS, 32'h2 | 32'h4 | (32'(PHASE_KLOAD) << 4));
    expect_reg(KVALID, KVALID_EVEN);
    wait_idle();
    check_phases('{PHASE_KLOAD, PHASE_IDLE});
    check(phase_cycle_log[0] == load_start + 1, "odd load not busy after the command");
    check(fill_kload_start_count == 1 && fill_kload_odd_start_count == 1,
          "fill not started once for the odd set");
    check(kload_done_count == 1 && kload_ok_count == 1, "odd kernel load events");
    check(done_count + error_count + aborted_count == 0, "job event in an odd kernel load");
    expect_reg(IRQ_STATUS, IRQ_KLOAD_DONE);
    expect_reg(KVALID, KVALID_BOTH);
    expect_reg(STATUS, 32'h4 | STATUS_KVALID_ODD);
    expect_reg(CYCLES, job_cycles);
    expect_reg(ERR_CAUSE, 0);
    delta = end_cycle - load_start;
    clear_status();

    // Load the even set and keep the odd bit
    write_ok(KERNEL_BASE, 32'h4000_0000);
    write_ok(ODD_KERNEL_BASE, 32'h5000_0002);
    clear_log();
    write_ok(CTRL, KLOAD);
    check(!kernels_valid && odd_kernels_valid, "even load did not clear only KVALID.EVEN");
    expect_reg(KVALID, KVALID_ODD);
    wait_idle();
    check(fill_kload_start_count == 1 && fill_kload_odd_start_count == 0 && kload_ok_count == 1,
          "even load with an unaligned odd base");
    expect_reg(KVALID, KVALID_BOTH);
    clear_status();

    // Fail the odd set on a read error and keep the even bit
    stand_error_at[STAND_FILL] = 9;
    clear_log();
    write_ok(ODD_KERNEL_BASE, 32'h5000_0000);
    write_ok(CTRL, KLOAD_ODD);
    wait_idle();
    check(kload_done_count == 1 && kload_ok_count == 0, "failed odd load reported ok");
    expect_reg(IRQ_STATUS, IRQ_KLOAD_DONE | IRQ_ERROR);
    expect_reg(KVALID, KVALID_EVEN);
    expect_reg(ERR_CAUSE, 32'(CAUSE_KERNEL_READ));
    expect_reg(ERR_ADDR, 32'h8000_0009);
    clear_status();

    // Fail the even set with the odd bit set
    write_ok(KVALID, KVALID_BOTH);
    clear_log();
    write_ok(CTRL, KLOAD);
    wait_idle();
    check(kload_done_count == 1 && kload_ok_count == 0, "failed even load reported ok");
    expect_reg(KVALID, KVALID_ODD);
    expect_reg(ERR_CAUSE, 32'(CAUSE_KERNEL_READ));
    clear_status();
    stand_error_at[STAND_FILL] = 0;

    // Fail an unaligned odd base, checking ODD_KERNEL_BASE only
    write_ok(KVALID, KVALID_BOTH);
    write_ok(KERNEL_BASE, 32'h4000_0000);
    write_ok(ODD_KERNEL_BASE, 32'h5000_0001);
    unaligned_load(KLOAD_ODD, KVALID_EVEN, "unaligned odd load");
    write_ok(KERNEL_BASE, 32'h4000_0006);
    write_ok(ODD_KERNEL_BASE, 32'h5000_0000);
    clear_log();
    write_ok(CTRL, KLOAD_ODD);
    wait_idle();
    check(kload_ok_count == 1 && fill_kload_odd_start_count == 1,
          "odd load refused for an unaligned even base");
    expect_reg(KVALID, KVALID_BOTH);
    clear_status();
    write_ok(KERNEL_BASE, 32'h4000_0000);

    // Write KVALID on the edges around the end of an odd load
    for (int offset = -1; offset <= 1; offset++) begin
      write_ok(KVALID, KVALID_EVEN);
      clear_log();
      write_ok(CTRL, KLOAD_ODD);
      load_start = apb_access_cycle;
      apb_at(load_start + delta + offset, 1'b1, KVALID, 32'h0, 4'hF, data, error);
      check(apb_access_cycle == load_start + delta + offset,
            "KVALID write not at the planned cycle");
      wait_idle();
      check(end_cycle == load_start + delta, "odd load end not at the planned cycle");
      check(error == (offset < 0), $sformatf("offset %0d: KVALID write refused %0b", offset, error
            ));
      expect_reg(KVALID, offset < 0 ? KVALID_BOTH : offset == 0 ? KVALID_ODD : 32'h0);
      clear_status();
    end

    // Start jobs in quad mode only with both sets valid
    configure_good();
    write_ok(MODE, 32'h2);
    write_ok(KVALID, KVALID_EVEN);
    clear_status();
    start_job();
    wait_idle();
    check_end(0, 1, 0, IRQ_ERROR);
    expect_reg(ERR_CAUSE, 32'(CAUSE_KERNELS));
    clear_status();
    write_ok(ODD_KERNEL_BASE, 32'h5000_0000);
    write_ok(CTRL, KLOAD_ODD);
    wait_idle();
    clear_status();
    start_job();
    wait_idle();
    check_end(1, 0, 0, IRQ_DONE);
    write_ok(MODE, 32'h0);
    clear_status();
    end_test();
  endtask

  task automatic test_window_odd();
    logic [31:0] data;
    logic error;
    logic [31:0] expected[int];
    logic [APB_ADDR_WIDTH-1:0] address;
    logic [APB_ADDR_WIDTH-1:0] ends[6] = '{
        WINDOW,
        WINDOW + WINDOW_BYTES - 4,
        ODD_WINDOW,
        ODD_WINDOW + 15'h4,
        ODD_WINDOW + 15'h10,
        ODD_WINDOW + WINDOW_BYTES - 4
    };
    logic [APB_ADDR_WIDTH-1:0] refused[6] = '{
        ODD_WINDOW + WINDOW_BYTES,
        ODD_WINDOW + WINDOW_BYTES + 15'h4,
        15'h6000,
        15'h6004,
        15'h7FFC,
        15'h7FFF
    };
    logic [APB_ADDR_WIDTH-1:0] register_aliases[6] = '{
        ODD_WINDOW + CTRL,
        ODD_WINDOW + KVALID,
        ODD_WINDOW + ERR_CAUSE,
        ODD_WINDOW + IRQ_STATUS,
        ODD_WINDOW + MODE,
        ODD_WINDOW + ODD_KERNEL_BASE
    };
    begin_test("window_odd");
    default_units();
    configure_good();
    clear_status();
    clear_log();

    // Refuse the range past the odd window in both builds
    foreach (refused[index]) begin
      apb_at(0, 1'b1, refused[index], 32'hFFFF_FFFF, 4'hF, data, error);
      check(error && apb_waits == 0, $sformatf("write 0x%04h not refused", refused[index]));
      apb_at(0, 1'b0, refused[index], 32'h0, 4'h0, data, error);
      check(error && apb_waits == 0 && data == 0, $sformatf(
            "read 0x%04h not refused", refused[index]));
    end
    check(!window_active && phase_log.size() == 0, "refused range reached the kernel bank");
    expect_reg(KVALID, KVALID_EVEN);
    expect_reg(ERR_CAUSE, 0);
    expect_reg(IRQ_STATUS, 0);

    // Leave the even window's unmapped tail as it was
    apb_at(0, 1'b1, WINDOW + WINDOW_BYTES, 32'hFFFF_FFFF, 4'hF, data, error);
    check(!error && apb_waits == 0, "write past the even window refused");
    apb_at(0, 1'b0, 15'h3FFC, 32'h0, 4'h0, data, error);
    check(!error && apb_waits == 0 && data == 0, "read of 0x3FFC not unmapped");

    if (!SENSOR_BUILD) begin
      // Refuse both windows and the register aliases in the memory build
      foreach (ends[index]) begin
        apb_at(0, 1'b1, ends[index], 32'h1, 4'hF, data, error);
        check(error && apb_waits == 0, $sformatf("window write 0x%04h not refused", ends[index]));
        apb_at(0, 1'b0, ends[index], 32'h0, 4'h0, data, error);
        check(error && apb_waits == 0, $sformatf("window read 0x%04h not refused", ends[index]));
      end
      foreach (register_aliases[index]) begin
        apb_at(0, 1'b1, register_aliases[index], 32'h1, 4'hF, data, error);
        check(error, $sformatf("alias 0x%04h not refused", register_aliases[index]));
      end
      wait_cycles(3);
      check(!window_active && phase_log.size() == 0 && fill_kload_start_count == 0,
            "refused window access did something");
      expect_reg(KVALID, KVALID_EVEN);
      expect_reg(MODE, 0);
      end_test();
      return;
    end

    // Write and read back the first and last words of both windows
    foreach (ends[index]) begin
      int word;
      address = ends[index];
      word = address >= ODD_WINDOW ? ODD_WINDOW_FIRST + int'(15'(address - ODD_WINDOW)) / 4
          : int'(15'(address - WINDOW)) / 4;
      expected[word] = $urandom;
      apb_at(0, 1'b1, address, expected[word], 4'hF, data, error);
      check(!error && window_memory[word] == expected[word], $sformatf(
            "window write 0x%04h to lane %0d", address, word));
    end
    foreach (expected[word]) begin
      address = word >= ODD_WINDOW_FIRST ? ODD_WINDOW + 15'(4 * (word - ODD_WINDOW_FIRST))
          : WINDOW + 15'(4 * word);
      apb_at(0, 1'b0, address, 32'h0, 4'h0, data, error);
      check(!error && data == expected[word], $sformatf(
            "window read 0x%04h returned 0x%08h", address, data));
    end
    check(
        window_memory[ODD_WINDOW_FIRST - 1] == expected[ODD_WINDOW_FIRST - 1]
              && window_memory[WINDOW_WORDS - 1] == expected[WINDOW_WORDS - 1],
        "last lanes of the two sets");

    // Write every odd word of kernel 39 and read it back
    for (int lane = 0; lane < 40; lane++) begin
      address = ODD_WINDOW + 15'(16 * 390 + 4 * lane);
      apb_at(0, 1'b1, address, 32'hC0DE_0000 + 32'(lane), 4'hF, data, error);
      check(!error, "odd kernel 39 write refused");
    end
    for (int lane = 0; lane < 40; lane++) begin
      check(window_memory[ODD_WINDOW_FIRST+4*390+lane] == 32'hC0DE_0000 + 32'(lane), $sformatf(
            "odd kernel 39 lane %0d", lane));
    end

    // Write the old register aliases as odd kernel words, changing no register
    write_ok(IRQ_ENABLE, 32'hF);
    foreach (register_aliases[index]) begin
      int word;
      word = ODD_WINDOW_FIRST + int'(15'(register_aliases[index] - ODD_WINDOW)) / 4;
      apb_at(0, 1'b1, register_aliases[index], START, 4'hF, data, error);
      check(!error && window_memory[word] == START, $sformatf(
            "alias 0x%04h not written as odd kernel lane %0d", register_aliases[index], word));
    end
    wait_cycles(3);
    check(phase_log.size() == 0 && !job_busy && fill_kload_start_count == 0,
          "alias write started a job or load");
    expect_reg(KVALID, KVALID_EVEN);
    expect_reg(MODE, 0);
    expect_reg(IRQ_ENABLE, 32'hF);
    write_ok(IRQ_ENABLE, 0);
    apb_at(0, 1'b0, ODD_WINDOW + ID, 32'h0, 4'h0, data, error);
    check(!error && data == window_memory[ODD_WINDOW_FIRST],
          "alias of ID not read from the window");

    // Leave KVALID.ODD alone
    expect_reg(KVALID, KVALID_EVEN);

    // Refuse the odd window during a job
    long_units();
    start_job();
    wait_cycles(3);
    apb_at(0, 1'b1, ODD_WINDOW, ~expected[ODD_WINDOW_FIRST], 4'hF, data, error);
    check(error && apb_waits == 0, "odd window write not refused during a job");
    apb_at(0, 1'b0, ODD_WINDOW + WINDOW_BYTES - 4, 32'h0, 4'h0, data, error);
    check(error && apb_waits == 0, "odd window read not refused during a job");
    check(window_memory[ODD_WINDOW_FIRST] == expected[ODD_WINDOW_FIRST],
          "refused odd window write changed the memory");
    wait_idle();
    clear_status();
    default_units();
    end_test();
  endtask

  task automatic test_qchannel();
    logic [31:0] data;
    logic error;
    int end_offset;
    begin_test("qchannel");
    default_units();
    configure_good();
    clear_status();

    // Accept when idle and clean
    qreqn = 1'b0;
    wait_qchannel(1'b1, 1'b0);
    expect_reg(STATUS, 32'h4 | 32'h8);
    check(qactive, "qactive low after an APB access while stopped");
    qreqn = 1'b1;
    wait_qchannel(1'b0, 1'b0);
    wait_cycles(1);
    check(!qactive, "qactive high back in run");

    // Refuse commands while stopped and flag activity
    qreqn = 1'b0;
    wait_qchannel(1'b1, 1'b0);
    wait_cycles(3);
    check(!qactive, "qactive high while stopped without access");
    write_refused(CTRL, START);
    check(qactive, "qactive low after a refused start");
    write_refused(CTRL, KLOAD);
    write_refused(CTRL, KLOAD_ODD);
    write_refused(KVALID, 32'h0);
    apb_at(0, 1'b1, WINDOW, 32'h0, 4'hF, data, error);
    check(error, "window access not refused while stopped");
    apb_at(0, 1'b0, WINDOW, 32'h0, 4'h0, data, error);
    check(error, "window read not refused while stopped");
    apb_at(0, 1'b1, ODD_WINDOW, 32'h0, 4'hF, data, error);
    check(error && apb_waits == 0, "odd window write not refused while stopped");
    apb_at(0, 1'b0, ODD_WINDOW + WINDOW_BYTES - 4, 32'h0, 4'h0, data, error);
    check(error && apb_waits == 0, "odd window read not refused while stopped");
    apb_at(0, 1'b1, ODD_WINDOW + WINDOW_BYTES, 32'h0, 4'hF, data, error);
    check(error && apb_waits == 0, "access past the odd window not refused while stopped");
    check(!window_active && fill_kload_start_count == 0, "stopped state started a window access");
    write_ok(CTRL, ABORT);
    write_ok(IRQ_ENABLE, 32'h5);
    expect_reg(IRQ_ENABLE, 32'h5);
    write_ok(IRQ_ENABLE, 32'h0);
    expect_reg(KVALID, 32'h1);
    check(!job_busy && !kload_busy && qacceptn == 1'b0, "stopped state left");
    qreqn = 1'b1;
    wait_qchannel(1'b0, 1'b0);
    wait_cycles(1);
    check(!qactive, "qactive high back in run");

    // Deny while busy, with qactive high
    long_units();
    start_job();
    wait_cycles(2);
    check(qactive, "qactive low during a job");
    qreqn = 1'b0;
    wait_qchannel(1'b0, 1'b1);
    check(job_busy, "job stopped by a denied request");
    write_refused(CTRL, START);
    qreqn = 1'b1;
    wait_qchannel(1'b0, 1'b0);
    wait_idle();
    check(!qactive, "qactive high after the job");

    // Deny with an interrupt pending, enabled or not
    check(done_count == 1, "job after denial did not end");
    qreqn = 1'b0;
    wait_qchannel(1'b0, 1'b1);
    qreqn = 1'b1;
    wait_qchannel(1'b0, 1'b0);
    write_ok(IRQ_STATUS, IRQ_DONE);
    qreqn = 1'b0;
    wait_qchannel(1'b1, 1'b0);
    qreqn = 1'b1;
    wait_qchannel(1'b0, 1'b0);

    // Deny with only an error logged
    default_units();
    stand_error_at[STAND_FILL] = 4;
    start_job();
    wait_idle();
    stand_error_at[STAND_FILL] = 0;
    write_ok(IRQ_STATUS, 32'hF);
    expect_reg(IRQ_STATUS, 0);
    expect_reg(ERR_CAUSE, 32'(CAUSE_READ));
    qreqn = 1'b0;
    wait_qchannel(1'b0, 1'b1);
    qreqn = 1'b1;
    wait_qchannel(1'b0, 1'b0);
    write_ok(ERR_CAUSE, 0);
    qreqn = 1'b0;
    wait_qchannel(1'b1, 1'b0);
    qreqn = 1'b1;
    wait_qchannel(1'b0, 1'b0);

    // Deny during a kernel load or a window access
    if (!SENSOR_BUILD) begin
      long_units();
      write_ok(CTRL, KLOAD);
      qreqn = 1'b0;
      wait_qchannel(1'b0, 1'b1);
      qreqn = 1'b1;
      wait_qchannel(1'b0, 1'b0);
      wait_idle();
      clear_status();
      clear_log();
      write_ok(CTRL, KLOAD_ODD);
      wait_cycles(1);
      check(qactive, "qactive low during an odd kernel load");
      qreqn = 1'b0;
      wait_qchannel(1'b0, 1'b1);
      check(kload_busy, "odd kernel load stopped by a denied request");
      qreqn = 1'b1;
      wait_qchannel(1'b0, 1'b0);
      wait_idle();
      check(kload_ok_count == 1, "odd kernel load after a denied request");
      clear_status();
      write_ok(KVALID, KVALID_EVEN);
      default_units();
    end else begin
      window_delay = 30;
      fork
        apb_at(0, 1'b0, WINDOW, 32'h0, 4'h0, data, error);
        begin
          wait_cycles(4);
          qreqn = 1'b0;
          wait_qchannel(1'b0, 1'b1);
          check(qactive, "qactive low during a window access");
        end
      join
      qreqn = 1'b1;
      wait_qchannel(1'b0, 1'b0);
      default_units();
    end

    // Race a request against the start of a window access
    if (SENSOR_BUILD) begin
      for (int offset = -3; offset <= 3; offset++) begin
        int access;
        int sync_low;
        window_delay = 6;
        clear_log();
        race_access(offset, 1'b0, WINDOW, 32'h0, access, sync_low, data, error);
        if (offset == 0) begin
          check(sync_low == access, "request not decided in the window access cycle");
        end
        if (sync_low < access) begin
          check(error, $sformatf("offset %0d: window access accepted while stopped", offset));
          wait_qchannel(1'b1, 1'b0);
        end else begin
          check(!error, $sformatf("offset %0d: window access refused", offset));
          wait_qchannel(1'b0, 1'b1);
        end
        qreqn = 1'b1;
        wait_qchannel(1'b0, 1'b0);
      end
      default_units();
    end

    // Race a request against an odd kernel load command and its end
    if (!SENSOR_BUILD) begin
      int load_length;
      default_units();
      clear_status();
      clear_log();
      write_ok(CTRL, KLOAD_ODD);
      wait_idle();
      load_length = end_cycle - apb_access_cycle;
      clear_status();
      for (int offset = -3; offset <= 3; offset++) begin
        int access;
        int sync_low;
        clear_status();
        clear_log();
        race_access(offset, 1'b1, CTRL, KLOAD_ODD, access, sync_low, data, error);
        check_command_race(offset, access, sync_low, error, 1'b1, "odd load command", "odd load",
                           "odd load");
      end
      for (int offset = -2; offset <= 2; offset++) begin
        int load_start;
        clear_status();
        clear_log();
        write_ok(CTRL, KLOAD_ODD);
        load_start = apb_access_cycle;
        race_end(load_start, load_length, offset, "odd load");
      end
      clear_status();
      write_ok(KVALID, KVALID_EVEN);
    end

    // Race a request against the end of a job
    default_units();
    clear_status();
    start_job();
    wait_idle();
    clear_status();
    end_offset = end_cycle - start_cycle;
    for (int offset = -2; offset <= 2; offset++) begin
      start_job();
      race_end(start_cycle, end_offset, offset, "job");
      clear_status();
    end

    // Race a request against the start command
    for (int offset = -3; offset <= 3; offset++) begin
      int access;
      int sync_low;
      default_units();
      clear_status();
      clear_log();
      race_access(offset, 1'b1, CTRL, START, access, sync_low, data, error);
      check(apb_access_cycle == access, "start not at the planned cycle");
      check_command_race(offset, access, sync_low, error, 1'b0, "start", "start", "job");
    end
    clear_status();
    end_test();
  endtask

  // Write a good configuration with THIN set
  task automatic configure_thin();
    configure_good();
    write_ok(MODE, MODE_THIN);
    write_ok(THIN_CTRL, 32'h0005_0080);
    write_ok(BIN_BASE, 32'h4000_0000);
    write_ok(SKEL_BASE, 32'h5000_0000);
  endtask

  function automatic logic [31:0] thin_status_value();
    return 32'(thin_result_iterations) | (thin_result_converged ? THIN_CONVERGED : 32'h0);
  endfunction

  task automatic test_thin_sequence();
    int job_start;
    int plain_start;
    int plain_offsets[$];
    logic [UNIT_COUNT-1:0] plain_trace[$];
    int pass3_index;
    int drain_index;
    begin_test("thin_sequence");
    for (int trial = 0; trial < 6; trial++) begin
      default_units();
      if (trial > 0) begin
        for (int unit = 0; unit < STANDS; unit++) begin
          stand_length[unit] = $urandom_range(40, 1);
        end
        fill_in_length = $urandom_range(30, 0);
        map_length = $urandom_range(30, 1);
      end
      thin_result_iterations = $urandom_range(15, 0);
      thin_result_converged  = 1'($urandom_range(1));

      // Run the job with THIN clear
      configure_good();
      write_ok(MODE, 0);
      clear_status();
      start_job();
      plain_start = apb_access_cycle;
      wait_idle();
      check_phases('{PHASE_CHECK, PHASE_FILL, PHASE_PASS1, PHASE_FIELD, PHASE_PASS2, PHASE_FILLIN,
                   PHASE_PASS3, PHASE_DRAIN, PHASE_IDLE});
      check(stand_start_count[STAND_THIN] == 0 && thin_pass3_start_count == 0,
            "thinning started with THIN clear");
      check_end(1, 0, 0, IRQ_DONE);
      check_counters();
      expect_reg(CYCLES_PASS4, 0);
      expect_reg(ENABLES_THIN, 0);
      plain_offsets.delete();
      foreach (phase_cycle_log[index])
      plain_offsets.push_back(phase_cycle_log[index] - plain_start);
      plain_trace = enable_trace;
      clear_status();

      // Run it again with THIN set
      configure_thin();
      start_job();
      job_start = apb_access_cycle;
      wait_idle();
      check_phases('{PHASE_CHECK, PHASE_FILL, PHASE_PASS1, PHASE_FIELD, PHASE_PASS2, PHASE_FILLIN,
                   PHASE_PASS3, PHASE_PASS4, PHASE_DRAIN, PHASE_IDLE});
      check(stand_start_count[STAND_THIN] == 1 && thin_pass3_start_count == 1,
            "thinning not started once in pass 3 and once in pass 4");
      check(stand_start_count[STAND_WDMA] == 1 && stand_start_count[STAND_GABOR] == 1,
            "write DMA or gabor not started once");
      check(thin_status_count == 1, "thinning status not given once");
      check(unit_abort_count == 0 && error_valid_count == 0, "abort or error in a good job");
      check_end(1, 0, 0, IRQ_DONE);
      check_counters();
      expect_reg(THIN_STATUS, thin_status_value());
      if (phase_log.size() == 10 && plain_offsets.size() == 9) begin
        // Check every phase up to pass 3 at the cycles of the job with THIN clear
        for (int index = 0; index <= 7; index++) begin
          check(phase_cycle_log[index] - job_start == plain_offsets[index], $sformatf(
                "%s at offset %0d, %0d with THIN clear",
                phase_log[index].name(),
                phase_cycle_log[index] - job_start,
                plain_offsets[index]
                ));
        end
        check(phase_cycle_log[8] - phase_cycle_log[7] == stand_length[STAND_THIN] + 2,
              "pass 4 not two cycles longer than the thinning unit's busy time");

        // Check the enables equal cycle for cycle up to pass 3 end, the thinning clock apart
        pass3_index = plain_offsets[6] - 1;
        drain_index = plain_offsets[7] - 1;
        for (int index = 0; index < drain_index; index++) begin
          logic [UNIT_COUNT-1:0] others;
          others = enable_trace[index];
          others[UNIT_THIN] = 1'b0;
          check(others == plain_trace[index], $sformatf(
                "enables %b at busy cycle %0d, %b with THIN clear",
                enable_trace[index],
                index,
                plain_trace[index]
                ));
          check(enable_trace[index][UNIT_THIN] == (index >= pass3_index), $sformatf(
                "thinning clock %0b at busy cycle %0d", enable_trace[index][UNIT_THIN], index));
        end
        foreach (plain_trace[index]) begin
          check(!plain_trace[index][UNIT_THIN], "thinning clock on with THIN clear");
        end
      end
      clear_status();
    end

    // Deny a power request in pass 4
    default_units();
    long_units();
    configure_thin();
    clear_status();
    start_job();
    wait_phase(PHASE_PASS4);
    wait_cycles(3);
    qreqn = 1'b0;
    wait_qchannel(1'b0, 1'b1);
    check(job_busy && phase == PHASE_PASS4 && qactive, "pass 4 stopped by a denied request");
    write_refused(CTRL, START);
    qreqn = 1'b1;
    wait_qchannel(1'b0, 1'b0);
    wait_idle();
    check_end(1, 0, 0, IRQ_DONE);
    clear_status();
    write_ok(MODE, 0);
    default_units();
    end_test();
  endtask

  typedef struct {
    logic [31:0] width;
    logic [31:0] image_base;
    logic [31:0] mode;
    logic [31:0] bin_base;
    logic [31:0] skel_base;
    logic [31:0] kvalid;
    cause_e cause;
  } thin_case_t;

  task automatic test_thin_config();
    thin_case_t cases[$];
    begin_test("thin_config");
    default_units();
    cases = '{
        '{64, 0, MODE_THIN, 4, 0, 1, CAUSE_ALIGN},
        '{64, 0, MODE_THIN, 0, 1, 1, CAUSE_ALIGN},
        '{64, 0, MODE_THIN, 2, 6, 1, CAUSE_ALIGN},
        '{64, 0, MODE_THIN | 32'h3, 32'h8000_0000, 32'h0000_0007, 3, CAUSE_ALIGN},
        '{64, 0, 32'h0, 4, 1, 1, CAUSE_NONE},
        '{64, 0, 32'h3, 4, 1, 3, CAUSE_NONE},
        '{48, 0, MODE_THIN, 4, 0, 1, CAUSE_SIZE},
        '{64, 0, MODE_THIN, 4, 0, 0, CAUSE_ALIGN},
        '{64, 4, MODE_THIN, 0, 0, 1, CAUSE_ALIGN},
        '{64, 0, MODE_THIN, 32'h8000_0008, 32'hFFFF_FFF8, 1, CAUSE_NONE},
        '{64, 0, MODE_THIN, 0, 0, 0, CAUSE_KERNELS},
        '{64, 0, MODE_THIN | 32'h2, 0, 0, 1, CAUSE_KERNELS},
        '{64, 0, MODE_THIN | 32'h3, 0, 0, 3, CAUSE_NONE}
    };
    foreach (cases[index]) begin
      configure_good();
      write_ok(WIDTH, cases[index].width);
      write_ok(IMAGE_BASE, cases[index].image_base);
      write_ok(MODE, cases[index].mode);
      write_ok(BIN_BASE, cases[index].bin_base);
      write_ok(SKEL_BASE, cases[index].skel_base);
      write_ok(KVALID, cases[index].kvalid);
      clear_status();
      start_job();
      wait_idle();
      if (cases[index].cause == CAUSE_NONE) begin
        check(done_count == 1, $sformatf("case %0d did not end with DONE", index));
        check(stand_start_count[STAND_THIN] == int'((cases[index].mode & MODE_THIN) != 0),
              $sformatf("case %0d: pass 4 run %0d times", index, stand_start_count[STAND_THIN]));
        expect_reg(ERR_CAUSE, 0);
      end else begin
        check_phases('{PHASE_CHECK, PHASE_IDLE});
        check(end_cycle == start_cycle + 2, "configuration error not two cycles after start");
        check(error_count == 1 && done_count == 0, $sformatf(
              "case %0d did not end with ERROR", index));
        check(thin_pass3_start_count == 0 && stand_start_count[STAND_THIN] == 0,
              "thinning started after a configuration error");
        expect_reg(IRQ_STATUS, IRQ_ERROR);
        expect_reg(ERR_CAUSE, 32'(cases[index].cause));
        expect_reg(ERR_ADDR, 0);
      end
    end
    clear_status();
    write_ok(MODE, 0);
    write_ok(BIN_BASE, 0);
    write_ok(SKEL_BASE, 0);
    configure_good();
    end_test();
  endtask

  task automatic test_thin_abort();
    phase_e targets[3] = '{PHASE_PASS3, PHASE_PASS4, PHASE_DRAIN};
    int pass4_first;
    int status_cycle;
    int delta;
    begin_test("thin_abort");

    // Abort early and late in pass 3, pass 4 and the drain after it
    foreach (targets[index]) begin
      for (int late = 0; late < 2; late++) begin
        default_units();
        long_units();
        configure_thin();
        clear_status();
        start_job();
        wait_phase(targets[index]);
        if (late != 0) wait_cycles(5);
        write_ok(CTRL, ABORT);
        wait_idle();
        check(
            phase_log.size() >= 3 && phase_log[phase_log.size()-2] == PHASE_ABORT
              && phase_log[phase_log.size()-3] == targets[index],
            $sformatf("abort phase not entered from %s", targets[index].name()));
        check(unit_abort_count == 1, "abort not pulsed once");
        check_end(0, 0, 1, IRQ_ABORTED);
        expect_reg(ERR_CAUSE, 0);
        check_counters();
        for (int unit = 0; unit < STANDS; unit++) begin
          check(!stand_busy[unit], "unit busy after the abort drain");
        end
        if (targets[index] == PHASE_PASS3) begin
          check(stand_start_count[STAND_THIN] == 0 && thin_pass3_start_count == 1,
                "pass 4 started after an abort in pass 3");
        end
        if (targets[index] == PHASE_PASS4) begin
          check(stand_abort_seen[STAND_THIN] == 1, "thinning unit missed the abort");
          check(thin_status_count == 0, "stopped pass 4 gave a status");
        end
        expect_reg(THIN_STATUS, targets[index] == PHASE_DRAIN ? thin_status_value() : 32'h0);
        clear_status();
      end
    end

    // Abort in the first cycle of pass 4
    default_units();
    configure_thin();
    clear_status();
    start_job();
    wait_idle();
    pass4_first = phase_cycle_log[7] - start_cycle;
    clear_status();
    begin
      logic [31:0] data;
      logic error;
      start_job();
      apb_at(start_cycle + pass4_first, 1'b1, CTRL, ABORT, 4'hF, data, error);
      wait_idle();
      check(
          !error && phase_log.size() == 10 && phase_log[7] == PHASE_PASS4
              && phase_log[8] == PHASE_ABORT,
          "abort in the first cycle of pass 4");
      check(stand_start_count[STAND_THIN] == 1 && stand_abort_seen[STAND_THIN] == 1,
            "thinning unit started in the first cycle of pass 4 missed the abort");
      check(aborted_count == 1 && unit_abort_count == 1, "abort in pass 4 first cycle not ended");
      expect_reg(THIN_STATUS, 0);
      clear_status();
    end

    // Hold the abort drain until the thinning unit stops
    default_units();
    long_units();
    stand_abort_length[STAND_THIN] = 25;
    configure_thin();
    clear_status();
    start_job();
    wait_phase(PHASE_PASS4);
    wait_cycles(4);
    write_ok(CTRL, ABORT);
    wait_idle();
    check(phase_cycle_log[phase_log.size()-1] - phase_cycle_log[phase_log.size()-2] >= 25,
          "abort drain ended before the thinning unit stopped");
    check_end(0, 0, 1, IRQ_ABORTED);
    clear_status();

    // End with ERROR on a write error in pass 4, and in pass 3 of a THIN job
    for (int in_pass4 = 1; in_pass4 >= 0; in_pass4--) begin
      default_units();
      long_units();
      stand_length[STAND_WDMA] = 100;
      stand_abort_length[STAND_WDMA] = 10;
      configure_thin();
      clear_status();
      start_job();
      wait_phase(in_pass4 != 0 ? PHASE_PASS4 : PHASE_PASS3);
      wait_cycles(2);
      stand_error_at[STAND_WDMA] = g_stand[STAND_WDMA].age_r + 6;
      wait_idle();
      stand_error_at[STAND_WDMA] = 0;
      check_phases(in_pass4 != 0 ?
                   '{
                       PHASE_CHECK,
                       PHASE_FILL,
                       PHASE_PASS1,
                       PHASE_FIELD,
                       PHASE_PASS2,
                       PHASE_FILLIN,
                       PHASE_PASS3,
                       PHASE_PASS4,
                       PHASE_ABORT,
                       PHASE_IDLE
                   } :
                   '{
                       PHASE_CHECK,
                       PHASE_FILL,
                       PHASE_PASS1,
                       PHASE_FIELD,
                       PHASE_PASS2,
                       PHASE_FILLIN,
                       PHASE_PASS3,
                       PHASE_ABORT,
                       PHASE_IDLE
                   });
      check_end(0, 1, 0, IRQ_ERROR);
      expect_reg(ERR_CAUSE, 32'(CAUSE_WRITE));
      check(stand_abort_seen[STAND_THIN] == in_pass4, "thinning unit abort after a write error");
      check(stand_start_count[STAND_THIN] == in_pass4, "pass 4 run after a write error in pass 3");
      check(thin_status_count == 0, "status given after a write error");
      expect_reg(THIN_STATUS, 0);
      check_counters();
      clear_status();
    end

    // Sweep an ABORT across the end of pass 4: the status is kept only if pass 4 ended first
    default_units();
    configure_thin();
    clear_status();
    start_job();
    wait_idle();
    status_cycle = -1;
    for (int index = 0; index < phase_log.size(); index++) begin
      if (phase_log[index] == PHASE_DRAIN) status_cycle = phase_cycle_log[index] - 2;
    end
    delta = status_cycle - start_cycle;
    clear_status();
    for (int offset = -2; offset <= 2; offset++) begin
      logic [31:0] data;
      logic error;
      start_job();
      apb_at(start_cycle + delta + offset, 1'b1, CTRL, ABORT, 4'hF, data, error);
      wait_idle();
      $display("  ABORT %0d cycles from the status cycle, THIN_STATUS expected %s", offset,
               offset >= 0 ? "written" : "zero");
      check(!error && aborted_count == 1, "ABORT around the end of pass 4 not taken");
      expect_reg(THIN_STATUS, offset >= 0 ? thin_status_value() : 32'h0);
      clear_status();
    end
    write_ok(MODE, 0);
    default_units();
    end_test();
  endtask

  task automatic test_thin_status();
    logic [31:0] data;
    begin_test("thin_status");
    default_units();

    // Write the status at the end of a THIN job
    configure_thin();
    thin_result_iterations = 3;
    thin_result_converged  = 1'b1;
    clear_status();
    start_job();
    wait_idle();
    check_end(1, 0, 0, IRQ_DONE);
    expect_reg(THIN_STATUS, 32'h103);
    clear_status();

    // Keep it through a job with THIN clear
    write_ok(MODE, 0);
    start_job();
    wait_idle();
    check_end(1, 0, 0, IRQ_DONE);
    expect_reg(THIN_STATUS, 32'h103);
    clear_status();

    // Clear it at a THIN start and keep it clear through an abort in pass 3
    long_units();
    write_ok(MODE, MODE_THIN);
    thin_result_iterations = 7;
    thin_result_converged  = 1'b0;
    start_job();
    read_reg(THIN_STATUS, data);
    check(data == 0, $sformatf("THIN_STATUS 0x%03h after a THIN start", data));
    wait_phase(PHASE_PASS3);
    write_ok(CTRL, ABORT);
    wait_idle();
    check_end(0, 0, 1, IRQ_ABORTED);
    expect_reg(THIN_STATUS, 0);
    clear_status();

    // Write the full fields, then clear them by a THIN job with a write error in pass 4
    default_units();
    thin_result_iterations = 15;
    thin_result_converged  = 1'b1;
    start_job();
    wait_idle();
    check_end(1, 0, 0, IRQ_DONE);
    expect_reg(THIN_STATUS, 32'h10F);
    clear_status();
    stand_length[STAND_WDMA] = 100;
    stand_length[STAND_THIN] = 40;
    thin_result_iterations   = 2;
    start_job();
    wait_phase(PHASE_PASS4);
    stand_error_at[STAND_WDMA] = g_stand[STAND_WDMA].age_r + 5;
    wait_idle();
    stand_error_at[STAND_WDMA] = 0;
    check_end(0, 1, 0, IRQ_ERROR);
    expect_reg(ERR_CAUSE, 32'(CAUSE_WRITE));
    expect_reg(THIN_STATUS, 0);
    clear_status();

    // Clear it by a THIN start that fails its checks, but not by one with THIN clear
    default_units();
    thin_result_iterations = 1;
    thin_result_converged  = 1'b0;
    start_job();
    wait_idle();
    expect_reg(THIN_STATUS, 32'h001);
    clear_status();
    write_ok(MODE, 0);
    write_ok(WIDTH, 48);
    start_job();
    wait_idle();
    check_end(0, 1, 0, IRQ_ERROR);
    expect_reg(THIN_STATUS, 32'h001);
    clear_status();
    write_ok(WIDTH, 64);
    write_ok(MODE, MODE_THIN);
    write_ok(SKEL_BASE, 32'h5000_0004);
    start_job();
    wait_idle();
    check_end(0, 1, 0, IRQ_ERROR);
    expect_reg(ERR_CAUSE, 32'(CAUSE_ALIGN));
    expect_reg(THIN_STATUS, 0);
    clear_status();
    write_ok(SKEL_BASE, 32'h5000_0000);

    // Clear it by a reset
    start_job();
    wait_idle();
    expect_reg(THIN_STATUS, 32'h001);
    clear_status();
    apply_reset();
    expect_reg(THIN_STATUS, 0);
    default_units();
    end_test();
  endtask

  task automatic test_reset_in_job();
    begin_test("reset_in_job");
    default_units();
    long_units();
    configure_good();
    write_ok(IRQ_ENABLE, 32'hF);
    start_job();
    wait_phase(PHASE_PASS2);
    stand_error_at[STAND_FILL] = 0;
    apply_reset();
    check(!job_busy && phase == PHASE_IDLE && unit_enables == '0, "sequencer not idle after reset");
    for (int unit = 0; unit < STANDS; unit++) begin
      check(!stand_busy[unit], "unit busy after reset");
    end
    expect_reg(KVALID, 0);
    expect_reg(IRQ_ENABLE, 0);
    expect_reg(WIDTH, 0);
    expect_reg(MODE, 0);
    expect_reg(CYCLES, 0);
    expect_reg(LOAD_WAITS, 0);
    check(config_shadow == '0, "shadow not cleared by reset");
    default_units();
    end_test();
  endtask

  // Run every test
  initial begin
    void'($urandom(SEED));
    monitor_errors = 0;
    cycle = 0;
    qreqn = 1'b1;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    default_units();
    foreach (window_memory[word]) window_memory[word] = '0;
    clear_log();
    $display("tb_ctl: %s build", SENSOR_BUILD ? "sensor" : "memory");
    apply_reset();

    test_reset_values();
    test_register_access();
    test_commands();
    test_shadow();
    test_phase_order();
    test_config_errors();
    test_error_log();
    test_abort_phases();
    test_kernel_load();
    test_window();
    test_kernel_load_odd();
    test_window_odd();
    test_qchannel();
    test_thin_sequence();
    test_thin_config();
    test_thin_abort();
    test_thin_status();
    test_reset_in_job();

    // Count monitor findings as one test
    begin_test("monitors");
    check(monitor_errors == 0, $sformatf("%0d monitor errors", monitor_errors));
    end_test();

    tally.finish();
  end

endmodule
