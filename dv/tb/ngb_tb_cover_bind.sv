// Ningbo-GFB engine coverage monitor
module ngb_tb_cover_bind
  import ngb_pkg::*;
(
    input logic                                    clk,
    input logic                                    rst_n,
    // Sequencer
    input phase_e                                  phase,
    input logic                                    abort_command,
    input logic                                    start_command,
    input logic                                    kload_command,
    input logic                                    busy,
    input logic                                    kload_busy,
    input logic                                    job_end,
    input logic                                    kload_end,
    input logic                                    status_pending,
    input logic                                    window_active,
    input logic                                    qacceptn,
    input logic                                    qdeny,
    // Gather port of the frequency unit
    input logic                                    gather_valid,
    input logic                                    gather_ready,
    input gather_sample_t [    GATHER_SAMPLES-1:0] gather_samples,
    // Kernel selection
    input logic                                    kbank_start,
    input logic                                    next_valid,
    input logic                                    next_ready,
    input logic           [KERNEL_INDEX_WIDTH-1:0] next_kernel,
    input logic           [   TRANSFORM_WIDTH-1:0] next_transform,
    input logic                                    next_loaded
);

  // Answers of the Q-channel, by what was going on in the decision cycle
  localparam int Q_ACCEPT_IDLE = 0;
  localparam int Q_DENY_START = 1;
  localparam int Q_DENY_BUSY = 2;
  localparam int Q_DENY_KLOAD = 3;
  localparam int Q_DENY_WINDOW = 4;
  localparam int Q_DENY_PENDING = 5;
  localparam int Q_DENY_END = 6;
  localparam int Q_ACCEPT_UNEXPLAINED = 7;
  localparam int Q_DENY_UNEXPLAINED = 8;

  // Kernel bank actions
  localparam int ACTION_SKIPPED = 0;
  localparam int ACTION_LOADED = 1;
  // A skipped request is ready within this many cycles, a load takes 11
  localparam int SKIP_CYCLES = 4;

  //---------------------------------------------------------------------------
  // Covergroups
  //---------------------------------------------------------------------------
  covergroup cover_kernel with function sample (int kernel, int transform, int action);
    cp_kernel: coverpoint kernel {bins kernel[] = {[0 : KERNEL_COUNT - 1]};}
    cp_transform: coverpoint transform {bins transform[] = {[0 : 7]};}
    cp_action: coverpoint action {bins skipped = {ACTION_SKIPPED}; bins loaded = {ACTION_LOADED};}
    x_kernel_action: cross cp_kernel, cp_action;
    x_transform_action: cross cp_transform, cp_action;
  endgroup

  covergroup cover_gather with function sample (int shared);
    cp_shared: coverpoint shared {
      bins samples_1 = {1}; bins samples_2 = {2}; bins samples_3 = {3}; bins samples_4 = {4};
    }
  endgroup

  covergroup cover_abort with function sample (int abort_phase);
    cp_phase: coverpoint abort_phase {
      bins idle = {PHASE_IDLE};
      bins check = {PHASE_CHECK};
      bins fill = {PHASE_FILL};
      bins pass1 = {PHASE_PASS1};
      bins field = {PHASE_FIELD};
      bins pass2 = {PHASE_PASS2};
      bins fill_in = {PHASE_FILLIN};
      bins pass3 = {PHASE_PASS3};
      bins drain = {PHASE_DRAIN};
      bins abort_drain = {PHASE_ABORT};
      bins kernel_load = {PHASE_KLOAD};
      bins pass4 = {PHASE_PASS4};
    }
  endgroup

  covergroup cover_qchannel with function sample (int answer);
    cp_answer: coverpoint answer {
      bins accept_idle = {Q_ACCEPT_IDLE};
      bins deny_start = {Q_DENY_START};
      bins deny_busy = {Q_DENY_BUSY};
      bins deny_kernel_load = {Q_DENY_KLOAD};
      bins deny_window = {Q_DENY_WINDOW};
      bins deny_pending = {Q_DENY_PENDING};
      bins deny_end = {Q_DENY_END};
    }
  endgroup

  // A Q-channel request denied with pass 4 running in its decision cycle
  covergroup cover_thin_qchannel with function sample (int decision_phase);
    cp_phase: coverpoint decision_phase {bins denied_pass4 = {PHASE_PASS4};}
  endgroup

  cover_kernel kernel_cover = new();
  cover_gather gather_cover = new();
  cover_abort abort_cover = new();
  cover_qchannel qchannel_cover = new();
  cover_thin_qchannel thin_qchannel_cover = new();

  //---------------------------------------------------------------------------
  // Sampling
  //---------------------------------------------------------------------------
  // The decision cycle's context, two edges before the answer shows
  logic context_start_r;
  logic context_end_r;
  logic context_busy_r;
  logic context_kload_r;
  logic context_window_r;
  logic context_pending_r;
  phase_e context_phase_r;
  logic qacceptn_r;
  logic qdeny_r;

  // Kernel request waiting for the shadow file, and the last request of the pass
  logic pending_r;
  int unsigned wait_r;
  int unsigned pending_kernel_r;
  int unsigned pending_transform_r;
  logic repeat_r;
  logic last_valid_r;
  logic [KERNEL_INDEX_WIDTH-1:0] last_kernel_r;
  logic [TRANSFORM_WIDTH-1:0] last_transform_r;

  // Largest number of samples of one request in a single bank
  function automatic int shared_samples();
    int most = 0;
    for (int i = 0; i < GATHER_SAMPLES; i++) begin
      int count = 0;
      for (int j = 0; j < GATHER_SAMPLES; j++)
      if (gather_samples[j].row[FBUF_BANK_WIDTH-1:0] == gather_samples[i].row[FBUF_BANK_WIDTH-1:0])
        count++;
      if (count > most) most = count;
    end
    return most;
  endfunction

  // Classify a Q-channel answer
  function automatic int q_answer(bit accepted);
    if (accepted)
      return context_start_r || context_end_r || context_busy_r || context_kload_r ||
          context_window_r || context_pending_r ? Q_ACCEPT_UNEXPLAINED : Q_ACCEPT_IDLE;
    if (context_start_r) return Q_DENY_START;
    if (context_end_r) return Q_DENY_END;
    if (context_busy_r) return Q_DENY_BUSY;
    if (context_kload_r) return Q_DENY_KLOAD;
    if (context_window_r) return Q_DENY_WINDOW;
    if (context_pending_r) return Q_DENY_PENDING;
    return Q_DENY_UNEXPLAINED;
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      last_valid_r <= 1'b0;
      pending_r <= 1'b0;
      qacceptn_r <= 1'b1;
      qdeny_r <= 1'b0;
      context_start_r <= 1'b0;
      context_end_r <= 1'b0;
      context_busy_r <= 1'b0;
      context_kload_r <= 1'b0;
      context_window_r <= 1'b0;
      context_pending_r <= 1'b0;
      context_phase_r <= PHASE_IDLE;
    end else begin
      // Sample the Q-channel answer
      if (qacceptn_r && !qacceptn) begin
        qchannel_cover.sample(q_answer(1'b1));
        if (q_answer(1'b1) == Q_ACCEPT_UNEXPLAINED)
          $display("cover monitor: Q-channel request accepted with activity in its decision cycle");
      end
      if (!qdeny_r && qdeny) begin
        qchannel_cover.sample(q_answer(1'b0));
        if (context_phase_r == PHASE_PASS4) thin_qchannel_cover.sample(context_phase_r);
        if (q_answer(1'b0) == Q_DENY_UNEXPLAINED)
          $display(
              "cover monitor: Q-channel request denied with no activity in its decision cycle"
          );
      end
      qacceptn_r <= qacceptn;
      qdeny_r <= qdeny;
      context_start_r <= start_command;
      context_end_r <= job_end || kload_end;
      context_busy_r <= busy;
      context_kload_r <= kload_busy || kload_command;
      context_window_r <= window_active;
      context_pending_r <= status_pending;
      context_phase_r <= phase;

      // Sample the phase of an ABORT command
      if (abort_command) abort_cover.sample(phase);

      // Sample gather requests
      if (gather_valid && gather_ready) gather_cover.sample(shared_samples());

      // Sample kernel requests by how soon the shadow file is ready
      if (pending_r && next_loaded) begin
        kernel_cover.sample(pending_kernel_r, pending_transform_r,
                            wait_r < SKIP_CYCLES ? ACTION_SKIPPED : ACTION_LOADED);
        if (repeat_r && wait_r >= SKIP_CYCLES)
          $display(
              "cover monitor: kernel %0d transform %0d loaded again although it is active",
              pending_kernel_r,
              pending_transform_r
          );
        if (!repeat_r && wait_r < SKIP_CYCLES)
          $display(
              "cover monitor: kernel %0d transform %0d skipped although it is not active",
              pending_kernel_r,
              pending_transform_r
          );
        pending_r <= 1'b0;
      end else if (pending_r) begin
        wait_r <= wait_r + 1;
      end
      if (kbank_start) begin
        last_valid_r <= 1'b0;
        pending_r <= 1'b0;
      end
      if (next_valid && next_ready) begin
        pending_r <= 1'b1;
        wait_r <= 0;
        pending_kernel_r <= next_kernel;
        pending_transform_r <= next_transform;
        repeat_r <= last_valid_r && next_kernel == last_kernel_r &&
            next_transform == last_transform_r;
        last_valid_r <= 1'b1;
        last_kernel_r <= next_kernel;
        last_transform_r <= next_transform;
      end
    end
  end

endmodule

// Bind the monitor into every engine
bind ngb_engine ngb_tb_cover_bind cover_monitor (
    .clk           (i_clk),
    .rst_n         (i_rst_n),
    .phase         (u_ctl.o_phase),
    .abort_command (u_csr.o_abort),
    .start_command (u_csr.o_start),
    .kload_command (u_csr.o_kload),
    .busy          (u_ctl.o_busy),
    .kload_busy    (u_ctl.o_kload_busy),
    .job_end       (u_ctl.o_job_done || u_ctl.o_job_error || u_ctl.o_job_aborted),
    .kload_end     (u_ctl.o_kload_done),
    .status_pending(u_csr.o_status_pending),
    .window_active (u_csr.o_window_active),
    .qacceptn      (u_ctl.o_qacceptn),
    .qdeny         (u_ctl.o_qdeny),
    .gather_valid  (u_freq.o_gather_valid),
    .gather_ready  (u_freq.i_gather_ready),
    .gather_samples(u_freq.o_gather_samples),
    .kbank_start   (u_kbank.i_start),
    .next_valid    (u_kbank.i_next_valid),
    .next_ready    (u_kbank.o_next_ready),
    .next_kernel   (u_kbank.i_next_kernel),
    .next_transform(u_kbank.i_next_transform),
    .next_loaded   (u_kbank.o_next_loaded)
);
