// Job sequencer and power control
module ngb_ctl
  import ngb_pkg::*;
#(
    parameter bit SENSOR_BUILD = 1'b0
) (
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    // Q-channel, request already synchronized
    input  logic                               i_qreqn_sync,
    output logic                               o_qacceptn,
    output logic                               o_qdeny,
    output logic                               o_qactive,
    // Commands and state from the register block
    input  logic                               i_start,
    input  logic                               i_abort,
    input  logic                               i_kload,
    input  logic                               i_kload_odd,
    input  job_config_t                        i_config,
    input  logic          [AXI_ADDR_WIDTH-1:0] i_kernel_base,
    input  logic          [AXI_ADDR_WIDTH-1:0] i_odd_kernel_base,
    input  logic                               i_kernels_valid,
    input  logic                               i_odd_kernels_valid,
    input  logic                               i_window_active,
    input  logic                               i_status_pending,
    input  logic                               i_apb_access,
    // State and events to the register block
    output logic                               o_busy,
    output logic                               o_kload_busy,
    output logic                               o_stopped,
    output phase_e                             o_phase,
    output logic                               o_job_done,
    output logic                               o_job_error,
    output logic                               o_job_aborted,
    output logic                               o_kload_done,
    output logic                               o_kload_ok,
    output logic                               o_error_valid,
    output error_report_t                      o_error,
    // Clock enables, held on during reset
    output logic          [    UNIT_COUNT-1:0] o_unit_enables,
    // Unit control
    output logic                               o_abort,
    output logic                               o_fill_start,
    output logic                               o_fill_kload_start,
    output logic                               o_fill_kload_odd,
    input  logic                               i_fill_busy,
    input  logic                               i_fill_error_valid,
    input  error_report_t                      i_fill_error,
    output logic                               o_grad_start,
    input  logic                               i_grad_busy,
    output logic                               o_orient_start,
    input  logic                               i_orient_busy,
    output logic                               o_segm_start,
    input  logic                               i_segm_busy,
    output logic                               o_freq_start,
    input  logic                               i_freq_busy,
    input  logic                               i_freq_fill_in,
    output logic                               o_kbank_start,
    output logic                               o_gabor_start,
    input  logic                               i_gabor_busy,
    output logic                               o_wdma_start,
    output logic                               o_wdma_map_start,
    input  logic                               i_wdma_busy,
    input  logic                               i_wdma_error_valid,
    input  error_report_t                      i_wdma_error,
    output logic                               o_thin_pass3_start,
    output logic                               o_thin_start,
    input  logic                               i_thin_busy
);

  // Q-channel states
  typedef enum logic [1:0] {
    POWER_RUN     = 2'd0,
    POWER_STOPPED = 2'd1,
    POWER_DENIED  = 2'd2
  } power_e;

  localparam int ALIGN_BITS = 3;

  // Phase state
  phase_e                         state_r;
  phase_e                         state_nxt;
  logic                           first_cycle_r;
  logic                           end_error_r;
  logic                           end_error_nxt;
  logic                           kload_failed_r;
  logic                           kload_failed_nxt;
  logic                           kload_odd_r;
  logic                           kload_odd_nxt;

  // End events and error report
  logic                           job_done_r;
  logic                           job_error_r;
  logic                           job_aborted_r;
  logic                           kload_done_r;
  logic                           kload_ok_r;
  logic                           job_done_nxt;
  logic                           job_error_nxt;
  logic                           job_aborted_nxt;
  logic                           kload_done_nxt;
  logic                           kload_ok_nxt;
  logic                           error_valid_r;
  error_report_t                  error_r;
  logic                           own_error_valid;
  cause_e                         own_error_cause;

  // Configuration checks
  cause_e                         config_cause;
  logic                           size_bad;
  logic                           align_bad;
  logic                           kernels_bad;
  logic                           kload_command;
  logic          [ALIGN_BITS-1:0] kload_base_low;
  logic                           unit_error;
  logic                           units_idle;

  // Q-channel state
  power_e                         power_r;
  power_e                         power_nxt;
  logic                           qacceptn_r;
  logic                           qdeny_r;
  logic                           qactive_r;
  logic                           stopped_access_r;
  logic                           stopped_access_nxt;
  logic                           accept_allowed;

  // Clock enables
  logic          [UNIT_COUNT-1:0] enables;

  // Configuration fields the checks do not read
  logic                           unused_inputs;

  // Check the configuration in order
  always_comb begin
    size_bad = i_config.width < SIZE_WIDTH'(MIN_FRAME_WIDTH)
        || i_config.width > SIZE_WIDTH'(MAX_FRAME_WIDTH)
        || i_config.height < SIZE_WIDTH'(MIN_FRAME_HEIGHT)
        || i_config.height > SIZE_WIDTH'(MAX_FRAME_HEIGHT)
        || i_config.width[3:0] != 4'd0
        || i_config.height[3:0] != 4'd0;
    align_bad = i_config.image_base[ALIGN_BITS-1:0] != '0
        || i_config.map_base[ALIGN_BITS-1:0] != '0
        || (!SENSOR_BUILD && i_config.frame_base[ALIGN_BITS-1:0] != '0)
        || (i_config.quad && i_config.odd_base[ALIGN_BITS-1:0] != '0)
        || (i_config.thin && i_config.bin_base[ALIGN_BITS-1:0] != '0)
        || (i_config.thin && i_config.skel_base[ALIGN_BITS-1:0] != '0);
    kernels_bad = !i_kernels_valid || (i_config.quad && !i_odd_kernels_valid);
    if (size_bad) begin
      config_cause = CAUSE_SIZE;
    end else if (align_bad) begin
      config_cause = CAUSE_ALIGN;
    end else if (kernels_bad) begin
      config_cause = CAUSE_KERNELS;
    end else begin
      config_cause = CAUSE_NONE;
    end
  end

  assign unused_inputs = ^{i_config.thin_threshold, i_config.thin_polarity,
                           i_config.thin_max_iterations, i_config.blend, i_config.odd_shift,
                           i_config.variance_threshold,
                           i_config.coherence_threshold,
                           i_config.target_deviation, i_config.default_frequency,
                           i_config.output_shift, i_config.output_offset, i_config.fill_value,
                           i_config.frame_base[AXI_ADDR_WIDTH-1:ALIGN_BITS],
                           i_config.image_base[AXI_ADDR_WIDTH-1:ALIGN_BITS],
                           i_config.map_base[AXI_ADDR_WIDTH-1:ALIGN_BITS],
                           i_config.odd_base[AXI_ADDR_WIDTH-1:ALIGN_BITS],
                           i_config.bin_base[AXI_ADDR_WIDTH-1:ALIGN_BITS],
                           i_config.skel_base[AXI_ADDR_WIDTH-1:ALIGN_BITS],
                           i_kernel_base[AXI_ADDR_WIDTH-1:ALIGN_BITS],
                           i_odd_kernel_base[AXI_ADDR_WIDTH-1:ALIGN_BITS]};

  // Select the base of the kernel load command
  assign kload_command = i_kload || i_kload_odd;
  assign kload_base_low = i_kload_odd ? i_odd_kernel_base[ALIGN_BITS-1:0] :
      i_kernel_base[ALIGN_BITS-1:0];

  assign unit_error = i_fill_error_valid || i_wdma_error_valid;
  assign units_idle = !i_fill_busy && !i_grad_busy && !i_orient_busy && !i_segm_busy
      && !i_freq_busy && !i_gabor_busy && !i_wdma_busy && !i_thin_busy;

  // Sequence the phases
  always_comb begin
    state_nxt        = state_r;
    end_error_nxt    = end_error_r;
    kload_failed_nxt = kload_failed_r;
    kload_odd_nxt    = kload_odd_r;
    job_done_nxt     = 1'b0;
    job_error_nxt    = 1'b0;
    job_aborted_nxt  = 1'b0;
    kload_done_nxt   = 1'b0;
    kload_ok_nxt     = 1'b0;
    own_error_valid  = 1'b0;
    own_error_cause  = CAUSE_NONE;
    case (state_r)
      PHASE_IDLE: begin
        if (i_start) begin
          state_nxt = PHASE_CHECK;
        end else if (kload_command && !SENSOR_BUILD) begin
          state_nxt        = PHASE_KLOAD;
          kload_odd_nxt    = i_kload_odd;
          kload_failed_nxt = kload_base_low != '0;
        end
      end
      PHASE_CHECK: begin
        if (config_cause != CAUSE_NONE) begin
          state_nxt       = PHASE_IDLE;
          job_error_nxt   = 1'b1;
          own_error_valid = 1'b1;
          own_error_cause = config_cause;
        end else if (i_abort) begin
          state_nxt     = PHASE_ABORT;
          end_error_nxt = 1'b0;
        end else begin
          state_nxt = PHASE_FILL;
        end
      end
      PHASE_FILL, PHASE_PASS1, PHASE_FIELD, PHASE_PASS2, PHASE_FILLIN, PHASE_PASS3, PHASE_PASS4,
      PHASE_DRAIN: begin
        if (unit_error) begin
          state_nxt     = PHASE_ABORT;
          end_error_nxt = 1'b1;
        end else if (i_abort) begin
          state_nxt     = PHASE_ABORT;
          end_error_nxt = 1'b0;
        end else begin
          case (state_r)
            PHASE_FILL: begin
              if (!first_cycle_r && !i_fill_busy) begin
                state_nxt = PHASE_PASS1;
              end
            end
            PHASE_PASS1: begin
              if (!first_cycle_r && !i_grad_busy) begin
                state_nxt = PHASE_FIELD;
              end
            end
            PHASE_FIELD: begin
              if (!i_orient_busy && !i_segm_busy) begin
                state_nxt = PHASE_PASS2;
              end
            end
            PHASE_PASS2: begin
              if (!first_cycle_r && (i_freq_fill_in || !i_freq_busy)) begin
                state_nxt = PHASE_FILLIN;
              end
            end
            PHASE_FILLIN: begin
              if (!i_freq_busy) begin
                state_nxt = PHASE_PASS3;
              end
            end
            PHASE_PASS3: begin
              if (!first_cycle_r && !i_gabor_busy) begin
                state_nxt = i_config.thin ? PHASE_PASS4 : PHASE_DRAIN;
              end
            end
            PHASE_PASS4: begin
              if (!first_cycle_r && !i_thin_busy) begin
                state_nxt = PHASE_DRAIN;
              end
            end
            default: begin
              if (!first_cycle_r && !i_wdma_busy) begin
                state_nxt    = PHASE_IDLE;
                job_done_nxt = 1'b1;
              end
            end
          endcase
        end
      end
      PHASE_ABORT: begin
        // Let a unit error reported in the first cycle win over the ABORT. The command arrives
        // in its APB access cycle, while the error pulse follows the failing response by one
        // edge, so both belong to the same port edge.
        if (first_cycle_r && unit_error) begin
          end_error_nxt = 1'b1;
        end
        if (!first_cycle_r && units_idle) begin
          state_nxt       = PHASE_IDLE;
          job_error_nxt   = end_error_r;
          job_aborted_nxt = !end_error_r;
        end
      end
      PHASE_KLOAD: begin
        if (i_fill_error_valid) begin
          kload_failed_nxt = 1'b1;
        end
        if (first_cycle_r && kload_failed_r) begin
          state_nxt       = PHASE_IDLE;
          kload_done_nxt  = 1'b1;
          own_error_valid = 1'b1;
          own_error_cause = CAUSE_ALIGN;
        end else if (!first_cycle_r && !i_fill_busy) begin
          state_nxt      = PHASE_IDLE;
          kload_done_nxt = 1'b1;
          kload_ok_nxt   = !kload_failed_nxt;
        end
      end
      default: begin
        state_nxt = PHASE_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= PHASE_IDLE;
      first_cycle_r  <= 1'b0;
      end_error_r    <= 1'b0;
      kload_failed_r <= 1'b0;
      kload_odd_r    <= 1'b0;
      job_done_r     <= 1'b0;
      job_error_r    <= 1'b0;
      job_aborted_r  <= 1'b0;
      kload_done_r   <= 1'b0;
      kload_ok_r     <= 1'b0;
    end else begin
      state_r        <= state_nxt;
      first_cycle_r  <= state_nxt != state_r;
      end_error_r    <= end_error_nxt;
      kload_failed_r <= kload_failed_nxt;
      kload_odd_r    <= kload_odd_nxt;
      job_done_r     <= job_done_nxt;
      job_error_r    <= job_error_nxt;
      job_aborted_r  <= job_aborted_nxt;
      kload_done_r   <= kload_done_nxt;
      kload_ok_r     <= kload_ok_nxt;
    end
  end

  // Forward one error report per cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      error_valid_r <= 1'b0;
      error_r       <= '{cause: CAUSE_NONE, address: '0};
    end else begin
      error_valid_r <= unit_error || own_error_valid;
      if (i_fill_error_valid) begin
        error_r <= i_fill_error;
      end else if (i_wdma_error_valid) begin
        error_r <= i_wdma_error;
      end else if (own_error_valid) begin
        error_r <= '{cause: own_error_cause, address: '0};
      end
    end
  end

  // Pulse starts in the first cycle of a phase
  assign o_fill_start = state_r == PHASE_FILL && first_cycle_r;
  assign o_fill_kload_start = state_r == PHASE_KLOAD && first_cycle_r && !kload_failed_r;
  assign o_fill_kload_odd = state_r == PHASE_KLOAD && kload_odd_r;
  assign o_grad_start = state_r == PHASE_PASS1 && first_cycle_r;
  assign o_orient_start = o_grad_start;
  assign o_segm_start = o_grad_start;
  assign o_freq_start = state_r == PHASE_PASS2 && first_cycle_r;
  assign o_kbank_start = state_r == PHASE_PASS3 && first_cycle_r;
  assign o_gabor_start = o_kbank_start;
  assign o_wdma_start = o_kbank_start;
  assign o_wdma_map_start = state_r == PHASE_DRAIN && first_cycle_r;
  assign o_thin_pass3_start = o_kbank_start && i_config.thin;
  assign o_thin_start = state_r == PHASE_PASS4 && first_cycle_r;
  assign o_abort = state_r == PHASE_ABORT && first_cycle_r;

  // Enable unit clocks by phase and busy
  always_comb begin
    enables = '0;
    enables[UNIT_FILL] = state_r == PHASE_FILL || state_r == PHASE_KLOAD || i_fill_busy;
    enables[UNIT_FBUF] = state_r inside {PHASE_FILL, PHASE_PASS1, PHASE_PASS2, PHASE_FILLIN,
                                         PHASE_PASS3, PHASE_ABORT};
    enables[UNIT_GRAD] = state_r == PHASE_PASS1 || i_grad_busy;
    enables[UNIT_ORIENT] = state_r inside {PHASE_PASS1, PHASE_FIELD} || i_orient_busy;
    enables[UNIT_SEGM] = state_r inside {PHASE_PASS1, PHASE_FIELD} || i_segm_busy;
    enables[UNIT_FREQ] = state_r inside {PHASE_PASS2, PHASE_FILLIN} || i_freq_busy;
    enables[UNIT_KBANK] = state_r inside {PHASE_PASS3, PHASE_KLOAD, PHASE_ABORT} || i_window_active;
    enables[UNIT_GABOR] = state_r == PHASE_PASS3 || i_gabor_busy;
    enables[UNIT_WDMA] = state_r inside {PHASE_PASS3, PHASE_PASS4, PHASE_DRAIN} || i_wdma_busy;
    enables[UNIT_BMAP] = state_r inside {PHASE_PASS1, PHASE_FIELD, PHASE_PASS2, PHASE_FILLIN,
                                         PHASE_PASS3, PHASE_DRAIN, PHASE_ABORT};
    enables[UNIT_THIN] = (i_config.thin && state_r inside {PHASE_PASS3, PHASE_PASS4})
        || i_thin_busy;
  end

  assign o_unit_enables = enables | {UNIT_COUNT{~i_rst_n}};

  // Decide a power request
  // Deny also while an end event or error report is on its way to the status registers, because
  // the register block sets IRQ_STATUS and the log one edge later.
  assign accept_allowed = state_r == PHASE_IDLE && !i_start && !kload_command && !i_window_active
      && !i_status_pending && !job_done_r && !job_error_r && !job_aborted_r && !kload_done_r
      && !error_valid_r;

  always_comb begin
    power_nxt = power_r;
    case (power_r)
      POWER_RUN: begin
        if (!i_qreqn_sync) begin
          power_nxt = accept_allowed ? POWER_STOPPED : POWER_DENIED;
        end
      end
      POWER_STOPPED, POWER_DENIED: begin
        if (i_qreqn_sync) begin
          power_nxt = POWER_RUN;
        end
      end
      default: power_nxt = POWER_RUN;
    endcase
  end

  assign stopped_access_nxt = power_nxt == POWER_STOPPED
      && (stopped_access_r || (power_r == POWER_STOPPED && i_apb_access));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      power_r          <= POWER_RUN;
      qacceptn_r       <= 1'b1;
      qdeny_r          <= 1'b0;
      qactive_r        <= 1'b0;
      stopped_access_r <= 1'b0;
    end else begin
      power_r          <= power_nxt;
      qacceptn_r       <= power_nxt != POWER_STOPPED;
      qdeny_r          <= power_nxt == POWER_DENIED;
      qactive_r        <= state_nxt != PHASE_IDLE || i_window_active || stopped_access_nxt;
      stopped_access_r <= stopped_access_nxt;
    end
  end

  // Drive outputs
  assign o_qacceptn = qacceptn_r;
  assign o_qdeny = qdeny_r;
  assign o_qactive = qactive_r;
  assign o_busy = state_r != PHASE_IDLE && state_r != PHASE_KLOAD;
  assign o_kload_busy = state_r == PHASE_KLOAD;
  assign o_stopped = power_r == POWER_STOPPED;
  assign o_phase = state_r;
  assign o_job_done = job_done_r;
  assign o_job_error = job_error_r;
  assign o_job_aborted = job_aborted_r;
  assign o_kload_done = kload_done_r;
  assign o_kload_ok = kload_ok_r;
  assign o_error_valid = error_valid_r;
  assign o_error = error_r;

`ifndef SYNTHESIS
  // Hold the previous cycle for the checks
  logic check_busy_r;
  logic check_qacceptn_r;
  logic check_qdeny_r;
  logic check_qreqn_r;
  logic check_quiet_r;
  logic check_quiet;
  logic check_kload_busy_r;
  logic check_fill_odd_r;
  logic check_command_odd_r;
  logic [3:0] check_ends;
  logic [2:0] check_errors;
  logic check_running;

  assign check_ends = {o_job_done, o_job_error, o_job_aborted, o_kload_done};
  assign check_errors = {i_fill_error_valid, i_wdma_error_valid, own_error_valid};
  assign check_running = state_r inside {PHASE_FILL, PHASE_PASS1, PHASE_FIELD, PHASE_PASS2,
                                         PHASE_FILLIN, PHASE_PASS3, PHASE_PASS4, PHASE_DRAIN};
  assign check_quiet = !o_busy && !o_kload_busy && !i_start && !kload_command && !i_window_active
      && !i_status_pending;

  always_ff @(posedge i_clk) begin
    check_busy_r       <= o_busy;
    check_qacceptn_r   <= o_qacceptn;
    check_qdeny_r      <= o_qdeny;
    check_qreqn_r      <= i_qreqn_sync;
    check_quiet_r      <= check_quiet;
    check_kload_busy_r <= o_kload_busy;
    check_fill_odd_r   <= o_fill_kload_odd;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_command_odd_r <= 1'b0;
    end else if (kload_command) begin
      check_command_odd_r <= i_kload_odd;
    end
  end

  // Check one job end at a time
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(check_ends))
  else $error("ngb_ctl: more than one end event");

  // Check busy falls with the end event
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_job_done || o_job_error || o_job_aborted || o_kload_done)
                   |-> (!o_busy && !o_kload_busy))
  else $error("ngb_ctl: busy with an end event");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (check_busy_r && !o_busy) |-> (o_job_done || o_job_error || o_job_aborted))
  else $error("ngb_ctl: job ended without an end event");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_kload_ok |-> o_kload_done)
  else $error("ngb_ctl: kernel load ok without done");

  // Check busy never high in idle
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r == PHASE_IDLE) |-> (!o_busy && !o_kload_busy))
  else $error("ngb_ctl: busy in idle");

  // Check commands only accepted when idle
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_start || kload_command) |-> (state_r == PHASE_IDLE && !o_stopped))
  else $error("ngb_ctl: command while busy or stopped");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_start, i_kload, i_kload_odd}
  ))
  else $error("ngb_ctl: start and kernel load together");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(SENSOR_BUILD && kload_command))
  else $error("ngb_ctl: kernel load in the sensor build");

  // Check the odd flag follows the command through the load
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_fill_kload_start |-> o_fill_kload_odd == check_command_odd_r)
  else $error("ngb_ctl: odd flag differs from the command at the load start");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_kload_busy && check_kload_busy_r) |-> o_fill_kload_odd == check_fill_odd_r)
  else $error("ngb_ctl: odd flag changed during a kernel load");

  // Check one error source per cycle
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(check_errors))
  else $error("ngb_ctl: two error reports in one cycle");

  // Check Q-channel outputs
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_qacceptn |-> o_stopped)
  else $error("ngb_ctl: accept outside the stopped state");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_qdeny && !o_qacceptn))
  else $error("ngb_ctl: accept and deny together");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_qacceptn != check_qacceptn_r |-> o_qacceptn == check_qreqn_r)
  else $error("ngb_ctl: accept changed without a request change");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_qdeny != check_qdeny_r |-> o_qdeny != check_qreqn_r)
  else $error("ngb_ctl: deny changed without a request change");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (check_qacceptn_r && !o_qacceptn) |-> check_quiet_r)
  else $error("ngb_ctl: request accepted while active");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_stopped |-> (!o_busy && !o_kload_busy && !i_window_active))
  else $error("ngb_ctl: active in the stopped state");

  // Check enables during reset
  assert property (@(posedge i_clk) !i_rst_n |-> &o_unit_enables)
  else $error("ngb_ctl: unit clock gated in reset");

  // Check the ending chosen for errors and ABORT
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (check_running && unit_error) |-> (state_nxt == PHASE_ABORT && end_error_nxt))
  else $error("ngb_ctl: unit error in a running phase not ending with ERROR");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (check_running && i_abort && !unit_error)
                   |-> (state_nxt == PHASE_ABORT && !end_error_nxt))
  else $error("ngb_ctl: ABORT in a running phase not ending as aborted");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r == PHASE_ABORT)
                   |-> (end_error_nxt == (end_error_r || (first_cycle_r && unit_error))))
  else $error("ngb_ctl: ending changed after the first abort drain cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r == PHASE_ABORT && state_nxt == PHASE_IDLE)
                   |-> (job_error_nxt == end_error_r && job_aborted_nxt == !end_error_r))
  else $error("ngb_ctl: abort drain ended with the wrong event");

  // Check pass 4 runs only in a THIN job, and follows pass 3 there
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r == PHASE_PASS4) |-> i_config.thin)
  else $error("ngb_ctl: pass 4 in a job with THIN clear");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_nxt == PHASE_PASS4 && state_r != PHASE_PASS4)
                   |-> (state_r == PHASE_PASS3))
  else $error("ngb_ctl: pass 4 entered from %s", state_r.name());

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (state_r == PHASE_PASS3 && state_nxt == PHASE_DRAIN) |-> !i_config.thin)
  else $error("ngb_ctl: THIN job left pass 3 for the drain");

  // Check the thinning unit busy only in pass 4 and the abort drain
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_thin_busy |-> (state_r inside {PHASE_PASS4, PHASE_ABORT}))
  else $error("ngb_ctl: thinning unit busy in %s", state_r.name());

  // Check the thinning starts in a THIN job only, with the clock on
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_thin_pass3_start || o_thin_start) |-> (i_config.thin && enables[UNIT_THIN]))
  else $error("ngb_ctl: thinning start outside a THIN job or with the clock off");

  // Check the thinning clock stays off in a job with THIN clear
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (!i_config.thin && !i_thin_busy) |-> !enables[UNIT_THIN])
  else $error("ngb_ctl: thinning clock on with THIN clear");

  // Check ABORT ignored with no job and during a kernel load
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_abort && (state_r == PHASE_IDLE || state_r == PHASE_KLOAD))
                   |-> (state_nxt != PHASE_ABORT))
  else $error("ngb_ctl: ABORT started a drain with no job");
`endif

`ifdef FORMAL
  // Hold the previous cycle for the proof
  logic formal_past_valid_r;
  logic formal_qreqn_r;
  logic formal_qacceptn_r;
  logic formal_qdeny_r;
  logic formal_quiet_r;
  logic formal_quiet;

  assign formal_quiet = !o_busy && !o_kload_busy && !i_start && !kload_command && !i_window_active
      && !i_status_pending;

  always_ff @(posedge i_clk) begin
    formal_past_valid_r <= i_rst_n;
    formal_qreqn_r <= i_qreqn_sync;
    formal_qacceptn_r <= o_qacceptn;
    formal_qdeny_r <= o_qdeny;
    formal_quiet_r <= formal_quiet;
  end

  // Assume the register block refuses commands when busy or stopped
  assume property (@(posedge i_clk) !i_rst_n || !(i_start || kload_command)
                   || (state_r == PHASE_IDLE && !o_stopped));

  // Prove accept only when stopped
  assert property (@(posedge i_clk) !i_rst_n || o_qacceptn || o_stopped);

  // Prove never accept and deny together
  assert property (@(posedge i_clk) !i_rst_n || !(o_qdeny && !o_qacceptn));

  // Prove outputs follow request changes
  assert property (@(posedge i_clk) !i_rst_n || !formal_past_valid_r
                   || o_qacceptn == formal_qacceptn_r || o_qacceptn == formal_qreqn_r);
  assert property (@(posedge i_clk) !i_rst_n || !formal_past_valid_r
                   || o_qdeny == formal_qdeny_r || o_qdeny != formal_qreqn_r);

  // Prove no accept while active
  assert property (@(posedge i_clk) !i_rst_n || !formal_past_valid_r || o_qacceptn
                   || !formal_qacceptn_r || formal_quiet_r);
  assert property (@(posedge i_clk) !i_rst_n || !o_stopped || (!o_busy && !o_kload_busy));
`endif

endmodule
