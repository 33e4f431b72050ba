// Sequencer harness simulation

// Drives the sequencer harness with a random register block, power controller
// and units. The register block refuses commands while busy or stopped, the
// power controller follows the Q-channel rules and the units answer each start
// with a random busy time.
module ngb_formal_ctl_tb;
  import ngb_pkg::*;
  import ngb_formal_random_pkg::*;

  localparam int SEED = 11;
  localparam int CYCLES = 20000;
  localparam int MAX_UNIT_CYCLES = 24;

  logic                               clk;
  logic                               rst_n;
  logic                               qreqn;
  logic                               start;
  logic                               abort;
  logic                               kload;
  logic                               kload_odd;
  job_config_t                        job_config;
  logic          [AXI_ADDR_WIDTH-1:0] kernel_base;
  logic          [AXI_ADDR_WIDTH-1:0] odd_kernel_base;
  logic                               kernels_valid;
  logic                               odd_kernels_valid;
  logic                               window_active;
  logic                               status_pending;
  logic                               apb_access;
  logic                               fill_busy;
  logic                               fill_error_valid;
  error_report_t                      fill_error;
  logic                               grad_busy;
  logic                               orient_busy;
  logic                               segm_busy;
  logic                               freq_busy;
  logic                               freq_fill_in;
  logic                               gabor_busy;
  logic                               wdma_busy;
  logic                               wdma_error_valid;
  error_report_t                      wdma_error;
  logic                               thin_busy;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ngb_formal_ctl u_harness (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_qreqn_sync       (qreqn),
      .i_start            (start),
      .i_abort            (abort),
      .i_kload            (kload),
      .i_kload_odd        (kload_odd),
      .i_config           (job_config),
      .i_kernel_base      (kernel_base),
      .i_odd_kernel_base  (odd_kernel_base),
      .i_kernels_valid    (kernels_valid),
      .i_odd_kernels_valid(odd_kernels_valid),
      .i_window_active    (window_active),
      .i_status_pending   (status_pending),
      .i_apb_access       (apb_access),
      .i_fill_busy        (fill_busy),
      .i_fill_error_valid (fill_error_valid),
      .i_fill_error       (fill_error),
      .i_grad_busy        (grad_busy),
      .i_orient_busy      (orient_busy),
      .i_segm_busy        (segm_busy),
      .i_freq_busy        (freq_busy),
      .i_freq_fill_in     (freq_fill_in),
      .i_gabor_busy       (gabor_busy),
      .i_wdma_busy        (wdma_busy),
      .i_wdma_error_valid (wdma_error_valid),
      .i_wdma_error       (wdma_error),
      .i_thin_busy        (thin_busy)
  );

  // Register block: commands and window accesses decided in the access cycle
  logic command_allowed;
  logic end_event;
  logic start_request_r;
  logic kload_request_r;
  logic kload_odd_request_r;
  logic window_request_r;
  logic window_held_r;

  assign command_allowed = !u_harness.busy && !u_harness.kload_busy && !u_harness.stopped &&
      !window_held_r;
  assign start = start_request_r && command_allowed;
  assign kload = kload_request_r && command_allowed && !start_request_r;
  assign kload_odd = kload_odd_request_r && command_allowed && !start_request_r && !kload_request_r;
  assign window_active = window_held_r ||
      (window_request_r && command_allowed && !start_request_r && !kload_request_r &&
       !kload_odd_request_r);
  assign end_event = u_harness.job_done || u_harness.job_error || u_harness.job_aborted ||
      u_harness.kload_done || u_harness.error_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      start_request_r     <= 1'b0;
      kload_request_r     <= 1'b0;
      kload_odd_request_r <= 1'b0;
      window_request_r    <= 1'b0;
      window_held_r       <= 1'b0;
      abort               <= 1'b0;
      status_pending      <= 1'b0;
      apb_access          <= 1'b0;
      kernels_valid       <= 1'b1;
      odd_kernels_valid   <= 1'b1;
    end else begin
      start_request_r     <= random_below(40) == 0;
      kload_request_r     <= random_below(120) == 0;
      kload_odd_request_r <= random_below(120) == 0;
      window_request_r    <= random_below(60) == 0;
      window_held_r       <= window_active && random_below(3) != 0;
      abort               <= u_harness.busy && random_below(400) == 0;
      apb_access          <= random_below(8) == 0;
      if (end_event) begin
        status_pending <= 1'b1;
      end else if (random_below(30) == 0) begin
        status_pending <= 1'b0;
      end
      kernels_valid <= random_below(50) != 0;
      odd_kernels_valid <= random_below(50) != 0;
    end
  end

  // Configuration, mostly legal, changed only between jobs like the shadow copy
  always @(posedge clk) begin
    if (!u_harness.busy && random_below(16) == 0) begin
      job_config            <= '0;
      job_config.width      <= SIZE_WIDTH'(16 * (2 + random_below(16)));
      job_config.height     <= SIZE_WIDTH'(16 * (2 + random_below(24)));
      job_config.frame_base <= {29'(random_below(1000)), 3'(random_below(20) == 0)};
      job_config.image_base <= {29'(random_below(1000)), 3'(random_below(20) == 0)};
      job_config.map_base   <= {29'(random_below(1000)), 3'(random_below(20) == 0)};
      job_config.quad       <= random_below(2) == 0;
      job_config.thin       <= random_below(2) == 0;
      job_config.bin_base   <= {29'(random_below(1000)), 3'(random_below(20) == 0)};
      job_config.skel_base  <= {29'(random_below(1000)), 3'(random_below(20) == 0)};
      job_config.odd_base   <= {29'(random_below(1000)), 3'(random_below(20) == 0)};
      kernel_base           <= {29'(random_below(1000)), 3'(random_below(20) == 0)};
      odd_kernel_base       <= {29'(random_below(1000)), 3'(random_below(20) == 0)};
    end
  end

  // Power controller: request, wait for an answer, release, wait for run
  logic [7:0] request_delay;

  always @(posedge clk) begin
    if (!rst_n) begin
      qreqn         <= 1'b1;
      request_delay <= 8'd20;
    end else if (request_delay != '0) begin
      request_delay <= request_delay - 1'b1;
    end else if (qreqn && u_harness.qacceptn && !u_harness.qdeny) begin
      qreqn         <= 1'b0;
      request_delay <= 8'(random_below(4));
    end else if (!qreqn && (!u_harness.qacceptn || u_harness.qdeny)) begin
      qreqn         <= 1'b1;
      request_delay <= 8'(random_below(60));
    end
  end

  // Units: each start gives a random busy time, an abort ends it
  int unsigned fill_left;
  int unsigned grad_left;
  int unsigned field_left;
  int unsigned freq_left;
  int unsigned gabor_left;
  int unsigned wdma_left;
  logic        wdma_drain;
  int unsigned thin_left;

  assign fill_busy    = fill_left != 0;
  assign grad_busy    = grad_left != 0;
  assign orient_busy  = field_left != 0;
  assign segm_busy    = field_left != 0;
  assign freq_busy    = freq_left != 0;
  assign freq_fill_in = freq_left != 0 && freq_left < 4;
  assign gabor_busy   = gabor_left != 0;
  assign wdma_busy    = wdma_left != 0;
  assign thin_busy    = thin_left != 0;

  function automatic int unsigned busy_time();
    return 1 + random_below(MAX_UNIT_CYCLES);
  endfunction

  always @(posedge clk) begin
    if (!rst_n || u_harness.abort) begin
      fill_left  <= 0;
      grad_left  <= 0;
      field_left <= 0;
      freq_left  <= 0;
      gabor_left <= 0;
      wdma_left  <= 0;
      wdma_drain <= 1'b0;
      thin_left  <= 0;
    end else begin
      fill_left  <= (u_harness.fill_start || u_harness.fill_kload_start) ? busy_time() :
          (fill_left != 0 ? fill_left - 1 : 0);
      grad_left <= u_harness.grad_start ? busy_time() : (grad_left != 0 ? grad_left - 1 : 0);
      field_left <= u_harness.orient_start ? busy_time() + MAX_UNIT_CYCLES :
          (field_left != 0 ? field_left - 1 : 0);
      freq_left <= u_harness.freq_start ? busy_time() + 4 : (freq_left != 0 ? freq_left - 1 : 0);
      gabor_left <= u_harness.gabor_start ? busy_time() : (gabor_left != 0 ? gabor_left - 1 : 0);
      thin_left <= u_harness.thin_start ? busy_time() : (thin_left != 0 ? thin_left - 1 : 0);
      if (u_harness.wdma_start) begin
        wdma_left  <= 1;
        wdma_drain <= 1'b0;
      end else if (u_harness.wdma_map_start) begin
        wdma_left  <= busy_time();
        wdma_drain <= 1'b1;
      end else if (wdma_drain && wdma_left != 0) begin
        wdma_left <= wdma_left - 1;
      end
    end
  end

  // Unit errors, one source at a time, only while that unit is busy in its phase
  always @(posedge clk) begin
    fill_error_valid <= 1'b0;
    wdma_error_valid <= 1'b0;
    fill_error       <= '{cause: CAUSE_READ, address: random_below(32'hFFFF_FFFF)};
    wdma_error       <= '{cause: CAUSE_WRITE, address: random_below(32'hFFFF_FFFF)};
    if (rst_n && !u_harness.abort) begin
      if (fill_busy && u_harness.phase inside {PHASE_FILL, PHASE_KLOAD} && random_below(
              60
          ) == 0) begin
        fill_error_valid <= 1'b1;
      end else if (wdma_busy && u_harness.phase inside {PHASE_PASS3, PHASE_PASS4, PHASE_DRAIN} && random_below(
              60
          ) == 0) begin
        wdma_error_valid <= 1'b1;
      end
    end
  end

  initial begin
    int passed;
    int failed;
    random_seed(SEED);
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    $display("ctl harness: %0d cycles of random commands, units and power requests", CYCLES);
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      if (cycle % 5000 == 4999) begin
        $display("ctl harness: %0d cycles", cycle + 1);
      end
    end
    u_harness.u_checks.report(passed, failed);
    $display("ctl harness: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
