// Sequencer Q-channel proof harness

// Every input of the sequencer is a free input of this harness, so the proof
// covers any command, unit state and request sequence. The proof reads it with
// FORMAL defined. Verilator reads it without FORMAL and runs the same
// properties as concurrent assertions.
module ngb_formal_ctl
  import ngb_pkg::*;
#(
    parameter bit SENSOR_BUILD = 1'b0
) (
    input logic                               i_clk,
    input logic                               i_rst_n,
    input logic                               i_qreqn_sync,
    input logic                               i_start,
    input logic                               i_abort,
    input logic                               i_kload,
    input logic                               i_kload_odd,
    input job_config_t                        i_config,
    input logic          [AXI_ADDR_WIDTH-1:0] i_kernel_base,
    input logic          [AXI_ADDR_WIDTH-1:0] i_odd_kernel_base,
    input logic                               i_kernels_valid,
    input logic                               i_odd_kernels_valid,
    input logic                               i_window_active,
    input logic                               i_status_pending,
    input logic                               i_apb_access,
    input logic                               i_fill_busy,
    input logic                               i_fill_error_valid,
    input error_report_t                      i_fill_error,
    input logic                               i_grad_busy,
    input logic                               i_orient_busy,
    input logic                               i_segm_busy,
    input logic                               i_freq_busy,
    input logic                               i_freq_fill_in,
    input logic                               i_gabor_busy,
    input logic                               i_wdma_busy,
    input logic                               i_wdma_error_valid,
    input error_report_t                      i_wdma_error,
    input logic                               i_thin_busy
);

  logic                           qacceptn;
  logic                           qdeny;
  logic                           qactive;
  logic                           busy;
  logic                           kload_busy;
  logic                           stopped;
  phase_e                         phase;
  logic                           job_done;
  logic                           job_error;
  logic                           job_aborted;
  logic                           kload_done;
  logic                           kload_ok;
  logic                           error_valid;
  error_report_t                  error_report;
  logic          [UNIT_COUNT-1:0] unit_enables;
  logic                           abort;
  logic                           fill_start;
  logic                           fill_kload_start;
  logic                           fill_kload_odd;
  logic                           grad_start;
  logic                           orient_start;
  logic                           segm_start;
  logic                           freq_start;
  logic                           kbank_start;
  logic                           gabor_start;
  logic                           wdma_start;
  logic                           wdma_map_start;
  logic                           thin_pass3_start;
  logic                           thin_start;

  ngb_ctl #(
      .SENSOR_BUILD(SENSOR_BUILD)
  ) u_ctl (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_qreqn_sync       (i_qreqn_sync),
      .o_qacceptn         (qacceptn),
      .o_qdeny            (qdeny),
      .o_qactive          (qactive),
      .i_start            (i_start),
      .i_abort            (i_abort),
      .i_kload            (i_kload),
      .i_kload_odd        (i_kload_odd),
      .i_config           (i_config),
      .i_kernel_base      (i_kernel_base),
      .i_odd_kernel_base  (i_odd_kernel_base),
      .i_kernels_valid    (i_kernels_valid),
      .i_odd_kernels_valid(i_odd_kernels_valid),
      .i_window_active    (i_window_active),
      .i_status_pending   (i_status_pending),
      .i_apb_access       (i_apb_access),
      .o_busy             (busy),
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
      .o_abort            (abort),
      .o_fill_start       (fill_start),
      .o_fill_kload_start (fill_kload_start),
      .o_fill_kload_odd   (fill_kload_odd),
      .i_fill_busy        (i_fill_busy),
      .i_fill_error_valid (i_fill_error_valid),
      .i_fill_error       (i_fill_error),
      .o_grad_start       (grad_start),
      .i_grad_busy        (i_grad_busy),
      .o_orient_start     (orient_start),
      .i_orient_busy      (i_orient_busy),
      .o_segm_start       (segm_start),
      .i_segm_busy        (i_segm_busy),
      .o_freq_start       (freq_start),
      .i_freq_busy        (i_freq_busy),
      .i_freq_fill_in     (i_freq_fill_in),
      .o_kbank_start      (kbank_start),
      .o_gabor_start      (gabor_start),
      .i_gabor_busy       (i_gabor_busy),
      .o_wdma_start       (wdma_start),
      .o_wdma_map_start   (wdma_map_start),
      .i_wdma_busy        (i_wdma_busy),
      .i_wdma_error_valid (i_wdma_error_valid),
      .i_wdma_error       (i_wdma_error),
      .o_thin_pass3_start (thin_pass3_start),
      .o_thin_start       (thin_start),
      .i_thin_busy        (i_thin_busy)
  );

  // Find cycles in which a request may be accepted
  logic quiet;
  logic status_event;

  // An end event or error report sets a status bit at the next edge
  assign status_event = job_done || job_error || job_aborted || kload_done || error_valid;
  assign quiet = !busy && !kload_busy && !i_start && !i_kload && !i_kload_odd && !i_window_active &&
      !i_status_pending && !status_event;

  // Outputs the properties do not read
  logic unused_outputs;
  assign unused_outputs = ^{qactive, stopped, phase, kload_ok, error_report, unit_enables, abort,
                            fill_start, fill_kload_start, fill_kload_odd, grad_start, orient_start, segm_start,
                            freq_start, kbank_start, gabor_start, wdma_start, wdma_map_start,
                            thin_pass3_start, thin_start};

  // Remember the previous cycle
  logic previous_running_r;
  logic previous_request_n_r;
  logic previous_acceptn_r;
  logic previous_deny_r;
  logic previous_quiet_r;

  always_ff @(posedge i_clk) begin
    previous_running_r   <= i_rst_n;
    previous_request_n_r <= i_qreqn_sync;
    previous_acceptn_r   <= qacceptn;
    previous_deny_r      <= qdeny;
    previous_quiet_r     <= quiet;
  end

  // Name each violation, one expression each
  logic step;
  logic accept_fell_on_high_request;
  logic accept_rose_on_low_request;
  logic deny_rose_on_high_request;
  logic deny_fell_on_low_request;
  logic accept_with_deny;
  logic accept_while_active;
  logic run_state_after_reset;

  assign step = i_rst_n && previous_running_r;
  assign accept_fell_on_high_request = step && previous_acceptn_r && !qacceptn &&
      previous_request_n_r;
  assign accept_rose_on_low_request = step && !previous_acceptn_r && qacceptn &&
      !previous_request_n_r;
  assign deny_rose_on_high_request = step && !previous_deny_r && qdeny && previous_request_n_r;
  assign deny_fell_on_low_request = step && previous_deny_r && !qdeny && !previous_request_n_r;
  assign accept_with_deny = i_rst_n && !qacceptn && qdeny;
  assign accept_while_active = step && previous_acceptn_r && !qacceptn && !previous_quiet_r;
  assign run_state_after_reset = i_rst_n && !previous_running_r && (!qacceptn || qdeny);

`ifdef FORMAL
  // Start in reset
  ngb_formal_reset u_reset (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  // Prove the Q-channel handshake
  assert property (@(posedge i_clk) !accept_fell_on_high_request);
  assert property (@(posedge i_clk) !accept_rose_on_low_request);
  assert property (@(posedge i_clk) !deny_rose_on_high_request);
  assert property (@(posedge i_clk) !deny_fell_on_low_request);
  assert property (@(posedge i_clk) !accept_with_deny);
  assert property (@(posedge i_clk) !accept_while_active);
  assert property (@(posedge i_clk) !run_state_after_reset);

`ifdef NGB_FORMAL_CSR
  // Assume the register block refuses commands while busy or stopped
  assume property (@(posedge i_clk) !i_rst_n || !(i_start || i_kload || i_kload_odd) ||
                   (!busy && !kload_busy && qacceptn));

  // Prove nothing runs while the request is accepted
  assert property (@(posedge i_clk) !i_rst_n || qacceptn || (!busy && !kload_busy));
`endif
`else
  // The one-expression forms serve the proof only
  logic unused_proof_signals;
  assign unused_proof_signals = ^{accept_fell_on_high_request, accept_rose_on_low_request,
                                  deny_rose_on_high_request, deny_fell_on_low_request,
                                  accept_with_deny, accept_while_active, run_state_after_reset};

  // Count property failures and the cycles that exercise each property
  `include "ngb_formal_checks.svh"
  `NGB_FORMAL_CHECK_COUNTER(8)

  initial begin
    u_checks.name[0] = "accept falls only on a low request";
    u_checks.name[1] = "accept rises only on a high request";
    u_checks.name[2] = "deny rises only on a low request";
    u_checks.name[3] = "deny falls only on a high request";
    u_checks.name[4] = "never accept and deny together";
    u_checks.name[5] = "no accept while active or pending";
    u_checks.name[6] = "run state after reset";
    u_checks.name[7] = "nothing runs while accepted";
  end

  // Mark the cycles in which each antecedent holds
  assign check_triggered[0] = qacceptn && i_qreqn_sync;
  assign check_triggered[1] = !qacceptn && !i_qreqn_sync;
  assign check_triggered[2] = !qdeny && i_qreqn_sync;
  assign check_triggered[3] = qdeny && !i_qreqn_sync;
  assign check_triggered[4] = !qacceptn || qdeny;
  assign check_triggered[5] = qacceptn && !i_qreqn_sync && !quiet;
  assign check_triggered[6] = !previous_running_r;
  assign check_triggered[7] = !qacceptn;

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (qacceptn && i_qreqn_sync) |=> qacceptn)
  else begin
    u_checks.count_failure(0);
    $display("ngb_formal_ctl: accept fell while the request was high");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (!qacceptn && !i_qreqn_sync) |=> !qacceptn)
  else begin
    u_checks.count_failure(1);
    $display("ngb_formal_ctl: accept rose while the request was low");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (!qdeny && i_qreqn_sync) |=> !qdeny)
  else begin
    u_checks.count_failure(2);
    $display("ngb_formal_ctl: deny rose while the request was high");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (qdeny && !i_qreqn_sync) |=> qdeny)
  else begin
    u_checks.count_failure(3);
    $display("ngb_formal_ctl: deny fell while the request was low");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(!qacceptn && qdeny))
  else begin
    u_checks.count_failure(4);
    $display("ngb_formal_ctl: accept and deny together");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (qacceptn && !quiet) |=> qacceptn)
  else begin
    u_checks.count_failure(5);
    $display("ngb_formal_ctl: request accepted while active or with status pending");
  end

  assert property (@(posedge i_clk) !i_rst_n ##1 i_rst_n |-> (qacceptn && !qdeny))
  else begin
    u_checks.count_failure(6);
    $display("ngb_formal_ctl: not in the run state after reset");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !qacceptn |-> (!busy && !kload_busy))
  else begin
    u_checks.count_failure(7);
    $display("ngb_formal_ctl: job or kernel load running while accepted");
  end
`endif

endmodule
