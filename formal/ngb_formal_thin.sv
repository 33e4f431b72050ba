// Thinning unit bank proof harness

// The harness plays the sequencer, the Gabor filter and the write master
// around the thinning unit. A job starts with a pass-3 pulse while the unit
// is idle, with a legal frame size and the thin bit set, and the job
// configuration then holds until the job ends. The filter delivers the
// frame's W * H bytes with free valid cycles, free bytes and free foreground
// bits, and no byte outside pass 3. Pass 4 starts once, after the last byte,
// and the job ends when the unit drops busy. An abort may come in any cycle
// that does not start pass 3 or pass 4, and a reset in any cycle. Both ready
// inputs are free. The store is read through the RAM abstraction, so every
// word read from it is free.
//
// The proof reads this file with FORMAL defined and shows that no cycle reads
// and writes one bank of the store and that the binarizer writes only in pass
// 3. With NGB_FORMAL_PASS4_ONLY also defined, the bounded tasks never start
// pass 3 and let pass 4 start from idle. Verilator reads the file without
// FORMAL and runs the same properties as concurrent assertions.
module ngb_formal_thin
  import ngb_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  job_config_t                            i_config,
    input  logic                                   i_pass3_start,
    input  logic                                   i_pixel_valid,
    input  logic        [         PIXEL_WIDTH-1:0] i_pixel,
    input  logic                                   i_pixel_foreground,
    input  logic                                   i_start,
    input  logic                                   i_abort,
    input  logic                                   i_bin_ready,
    input  logic                                   i_skel_ready,
    // Seen by a testbench
    output logic                                   o_busy,
    output logic                                   o_status_valid,
    output logic        [THIN_ITERATION_WIDTH-1:0] o_iterations,
    output logic                                   o_converged,
    output logic                                   o_bin_valid,
    output logic        [     THIN_WORD_WIDTH-1:0] o_bin_data,
    output logic                                   o_skel_valid,
    output logic        [     THIN_WORD_WIDTH-1:0] o_skel_data
);

  localparam int PIXEL_COUNT_WIDTH = $clog2(MAX_FRAME_WIDTH * MAX_FRAME_HEIGHT + 1);

  ngb_thin u_thin (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_config          (i_config),
      .i_pass3_start     (i_pass3_start),
      .i_pixel_valid     (i_pixel_valid),
      .i_pixel           (i_pixel),
      .i_pixel_foreground(i_pixel_foreground),
      .i_start           (i_start),
      .i_abort           (i_abort),
      .o_busy            (o_busy),
      .o_status_valid    (o_status_valid),
      .o_iterations      (o_iterations),
      .o_converged       (o_converged),
      .o_bin_valid       (o_bin_valid),
      .o_bin_data        (o_bin_data),
      .i_bin_ready       (i_bin_ready),
      .o_skel_valid      (o_skel_valid),
      .o_skel_data       (o_skel_data),
      .i_skel_ready      (i_skel_ready)
  );

  // Job phases the sequencer passes through
  typedef enum logic [1:0] {
    JOB_IDLE,
    JOB_PASS3,
    JOB_PASS4
  } job_state_e;

  job_state_e                          job_state_r;
  job_config_t                         job_config_r;
  logic        [PIXEL_COUNT_WIDTH-1:0] pixels_r;
  logic        [PIXEL_COUNT_WIDTH-1:0] frame_pixels;
  logic                                pass4_first_r;

  assign frame_pixels = PIXEL_COUNT_WIDTH'(job_config_r.width) *
      PIXEL_COUNT_WIDTH'(job_config_r.height);

  // Follow the job
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_state_r   <= JOB_IDLE;
      pixels_r      <= '0;
      pass4_first_r <= 1'b0;
    end else begin
      pass4_first_r <= i_start;
      if (i_abort) begin
        job_state_r <= JOB_IDLE;
      end else if (i_pass3_start) begin
        job_state_r <= JOB_PASS3;
        pixels_r    <= '0;
      end else if (i_start) begin
        job_state_r <= JOB_PASS4;
      end else if (job_state_r == JOB_PASS4 && !pass4_first_r && !o_busy) begin
        job_state_r <= JOB_IDLE;
      end
      if (i_pixel_valid && !i_pass3_start) begin
        pixels_r <= pixels_r + 1'b1;
      end
    end
  end

  // Hold the configuration of the job
  always_ff @(posedge i_clk) begin
    if (i_pass3_start || (i_start && job_state_r == JOB_IDLE)) begin
      job_config_r <= i_config;
    end
  end

  // Check a frame size against the specification's limits
  function automatic logic legal_size(input job_config_t job);
    return (job.width >= SIZE_WIDTH'(MIN_FRAME_WIDTH)) &&
        (job.width <= SIZE_WIDTH'(MAX_FRAME_WIDTH)) &&
        (job.width[3:0] == '0) &&
        (job.height >= SIZE_WIDTH'(MIN_FRAME_HEIGHT)) &&
        (job.height <= SIZE_WIDTH'(MAX_FRAME_HEIGHT)) &&
        (job.height[3:0] == '0);
  endfunction

`ifdef FORMAL
  // Start in reset
  ngb_formal_reset u_reset (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  // Drive the unit as the sequencer and the filter do
  always_comb begin
    if (i_rst_n) begin
      assume (!(i_abort && (i_pass3_start || i_start)));
      assume (!(i_pass3_start && i_start));
      if (i_pass3_start) begin
        assume (job_state_r == JOB_IDLE);
        assume (!o_busy);
        assume (i_config.thin);
        assume (legal_size(i_config));
      end
      if (job_state_r != JOB_IDLE) begin
        assume (i_config == job_config_r);
      end
      if (i_pixel_valid) begin
        assume (job_state_r == JOB_PASS3 && !i_pass3_start);
        assume (pixels_r < frame_pixels);
      end
`ifdef NGB_FORMAL_PASS4_ONLY
      // Start pass 4 from idle, with no pass 3 and no bytes
      assume (!i_pass3_start && !i_pixel_valid);
      if (i_start) begin
        assume (job_state_r == JOB_IDLE);
        assume (!o_busy);
        assume (i_config.thin);
        assume (legal_size(i_config));
      end
`else
      if (i_start) begin
        assume (job_state_r == JOB_PASS3);
        assume (pixels_r == frame_pixels);
      end
`endif
    end
  end

  // Prove no cycle reads and writes one bank
  assert property (@(posedge i_clk) !i_rst_n || !u_thin.bank_conflict);

  // Prove the binarizer writes only in pass 3
  assert property (@(posedge i_clk) !i_rst_n || !u_thin.pack_write || (job_state_r == JOB_PASS3));

  // Strengthen the induction, the unit is busy only in pass 4
  assert property (@(posedge i_clk) !i_rst_n || !o_busy || (job_state_r == JOB_PASS4));

  // Reach a read and a write of the store in one cycle, and a write pass of a one-word row
  cover property (@(posedge i_clk) i_rst_n && u_thin.pass_read && u_thin.pass_write);
  cover property (@(posedge i_clk) i_rst_n && u_thin.pass_read && u_thin.pass_write &&
                  (job_config_r.width == SIZE_WIDTH'(MIN_FRAME_WIDTH)));
`else
  // The environment rules serve the proof only
  logic unused_environment;
  assign unused_environment = ^{frame_pixels, pixels_r, legal_size(i_config)};

  // Count property failures and the cycles that exercise each property
  `include "ngb_formal_checks.svh"
  `NGB_FORMAL_CHECK_COUNTER(3)

  initial begin
    u_checks.name[0] = "no read and write on one bank";
    u_checks.name[1] = "busy only in pass 4";
    u_checks.name[2] = "binarizer writes only in pass 3";
  end

  // Mark the cycles in which each property is exercised
  assign check_triggered[0] = u_thin.pass_read && u_thin.pass_write;
  assign check_triggered[1] = o_busy;
  assign check_triggered[2] = u_thin.pack_write;

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !u_thin.bank_conflict)
  else begin
    u_checks.count_failure(0);
    $error("thin harness: read and write on one bank");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_busy |-> (job_state_r == JOB_PASS4))
  else begin
    u_checks.count_failure(1);
    $error("thin harness: busy outside pass 4");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   u_thin.pack_write |-> (job_state_r == JOB_PASS3))
  else begin
    u_checks.count_failure(2);
    $error("thin harness: binarizer write outside pass 3");
  end
`endif

endmodule
