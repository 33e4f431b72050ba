// Kernel bank tag proof harness

// The bank half of the tag proof. Every input of the kernel bank is a free
// input of this harness, the pool ports included. The filter's side of the
// pool is bound only by the filter rules of ngb_formal_pool_contract, which
// the filter half proves. It assigns only in a running blend job and releases
// only a counted file. Any number of column steps may hold files, up to the
// bank's limit of seven per file. The proof shows the bank rules of the
// contract, and that a counted file whose valid bit has been seen is not
// written in either half and holds the tag of its last assignment, both in the
// file's tag register and in the tag of the load that last wrote each half it
// uses, the odd half in a quad job. Verilator reads this
// file without FORMAL and runs the same properties as concurrent assertions.
module ngb_formal_kbank_tag
  import ngb_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_start,
    input  logic                                 i_abort,
    input  logic                                 i_blend,
    input  logic                                 i_quad,
    input  logic                                 i_read_odd,
    input  logic                                 i_load_valid,
    input  logic        [  KSRAM_ADDR_WIDTH-1:0] i_load_address,
    input  logic        [  KSRAM_DATA_WIDTH-1:0] i_load_data,
    input  logic                                 i_window_valid,
    input  logic                                 i_window_write,
    input  logic        [ WINDOW_WORD_WIDTH-1:0] i_window_address,
    input  logic        [    APB_DATA_WIDTH-1:0] i_window_write_data,
    input  logic        [                   3:0] i_window_write_strobe,
    input  logic                                 i_next_valid,
    input  logic        [KERNEL_INDEX_WIDTH-1:0] i_next_kernel,
    input  logic        [   TRANSFORM_WIDTH-1:0] i_next_transform,
    input  logic                                 i_advance,
    // Pool ports of the filter
    input  logic                                 i_assign_valid,
    input  kernel_tag_t                          i_assign_tag,
    input  logic        [        POOL_FILES-1:0] i_release,
    input  logic        [  POOL_INDEX_WIDTH-1:0] i_read_file,
    // Seen by the Verilator testbench
    output logic                                 o_window_done,
    output logic                                 o_next_ready,
    output logic                                 o_next_loaded,
    output logic                                 o_assign_ready,
    output logic        [  POOL_INDEX_WIDTH-1:0] o_assign_file,
    output logic        [        POOL_FILES-1:0] o_counted,
    output logic                                 o_loader_reading
);

  localparam int COUNT_WIDTH = 4;

  logic        [APB_DATA_WIDTH-1:0]                 window_read_data;
  logic        [    POOL_FILES-1:0]                 file_valid;
  logic signed [    COEF_COUNT-1:0][COEF_WIDTH-1:0] coefficients;

  ngb_kbank u_kbank (
      .i_clk                (i_clk),
      .i_rst_n              (i_rst_n),
      .i_start              (i_start),
      .i_abort              (i_abort),
      .i_blend              (i_blend),
      .i_quad               (i_quad),
      .i_load_valid         (i_load_valid),
      .i_load_address       (i_load_address),
      .i_load_data          (i_load_data),
      .i_window_valid       (i_window_valid),
      .i_window_write       (i_window_write),
      .i_window_address     (i_window_address),
      .i_window_write_data  (i_window_write_data),
      .i_window_write_strobe(i_window_write_strobe),
      .o_window_done        (o_window_done),
      .o_window_read_data   (window_read_data),
      .i_next_valid         (i_next_valid),
      .i_next_kernel        (i_next_kernel),
      .i_next_transform     (i_next_transform),
      .o_next_ready         (o_next_ready),
      .o_next_loaded        (o_next_loaded),
      .i_advance            (i_advance),
      .i_assign_valid       (i_assign_valid),
      .i_assign_tag         (i_assign_tag),
      .o_assign_ready       (o_assign_ready),
      .o_assign_file        (o_assign_file),
      .i_release            (i_release),
      .o_file_valid         (file_valid),
      .i_read_file          (i_read_file),
      .i_read_odd           (i_read_odd),
      .o_coefficients       (coefficients)
  );

  // Read the pool ports through the contract
  logic        [POOL_FILES-1:0][COUNT_WIDTH-1:0] count;
  kernel_tag_t [POOL_FILES-1:0]                  tag;
  logic        [POOL_FILES-1:0]                  loaded;
  logic                                          job_blend;
  logic                                          answer_unasked;
  logic                                          answer_outside;
  logic                                          answer_retagged;
  logic                                          answer_full;
  logic                                          assign_outside_job;
  logic                                          release_uncounted;
  logic                                          read_unloaded;
  logic                                          read_outside;

  ngb_formal_pool_contract #(
      .COUNT_WIDTH(COUNT_WIDTH)
  ) u_contract (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_start             (i_start),
      .i_abort             (i_abort),
      .i_blend             (i_blend),
      .i_assign_valid      (i_assign_valid),
      .i_assign_tag        (i_assign_tag),
      .i_assign_ready      (o_assign_ready),
      .i_assign_file       (o_assign_file),
      .i_release           (i_release),
      .i_file_valid        (file_valid),
      .i_read_file         (i_read_file),
      .i_read_used         (1'b0),
      .o_count             (count),
      .o_tag               (tag),
      .o_loaded            (loaded),
      .o_job_blend         (job_blend),
      .o_answer_unasked    (answer_unasked),
      .o_answer_outside    (answer_outside),
      .o_answer_retagged   (answer_retagged),
      .o_answer_full       (answer_full),
      .o_assign_outside_job(assign_outside_job),
      .o_release_uncounted (release_uncounted),
      .o_read_unloaded     (read_unloaded),
      .o_read_outside      (read_outside)
  );

  // Note the quad-mode bit of the job
  logic job_quad_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_quad_r <= 1'b0;
    end else if (i_start) begin
      job_quad_r <= i_quad;
    end
  end

  // Note the tag of the load that last wrote each half of each file
  kernel_tag_t [POOL_FILES-1:0] written_tag_r;
  kernel_tag_t [POOL_FILES-1:0] written_odd_tag_r;

  always_ff @(posedge i_clk) begin
    for (int file = 0; file < POOL_FILES; file++) begin
      if (u_kbank.file_write_even[file]) begin
        written_tag_r[file] <= {u_kbank.load_kernel_r, u_kbank.load_transform_r};
      end
      if (u_kbank.file_write_odd[file]) begin
        written_odd_tag_r[file] <= {u_kbank.load_kernel_r, u_kbank.load_transform_r};
      end
    end
  end

  // A counted file whose valid bit was seen is held, its tag is the last assigned one
  logic [POOL_FILES-1:0] held;
  logic [POOL_FILES-1:0] held_written;
  logic [POOL_FILES-1:0] held_retagged;
  logic [POOL_FILES-1:0] odd_retagged;

  for (genvar file = 0; file < POOL_FILES; file++) begin : g_held
    assign o_counted[file] = count[file] != '0;
    assign held[file] = o_counted[file] && loaded[file];
    assign held_written[file] = held[file] &&
        (u_kbank.file_write_even[file] || u_kbank.file_write_odd[file]);
    assign odd_retagged[file] = job_quad_r && (written_odd_tag_r[file] != tag[file]);
    assign held_retagged[file] = held[file] && ((u_kbank.file_tag_r[file] != tag[file]) ||
                                                (written_tag_r[file] != tag[file]) ||
                                                odd_retagged[file]);
  end

  assign o_loader_reading = u_kbank.loader_reading;

  // Outputs the properties do not read
  logic unused_signals;
  assign unused_signals = ^{
    window_read_data, coefficients, read_unloaded, read_outside, i_read_odd
  };

`ifdef FORMAL
  // Start in reset
  ngb_formal_reset u_reset (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  // Keep start and abort apart, change the mode bit only with one of them
  logic previous_running_r;
  logic previous_blend_r;
  logic previous_quad_r;

  always_ff @(posedge i_clk) begin
    previous_running_r <= i_rst_n;
    previous_blend_r   <= i_blend;
    previous_quad_r    <= i_quad;
  end

  always_comb begin
    assume (!(i_start && i_abort));
    if (previous_running_r && i_rst_n && !i_start && !i_abort) begin
      assume (i_blend == previous_blend_r);
      assume (i_quad == previous_quad_r);
    end
  end

  // Assume the filter rules, which the filter half proves
  always_comb begin
    if (i_rst_n) begin
      assume (!assign_outside_job);
      assume (!release_uncounted);
    end
  end

  // Prove the bank rules, which the filter half assumes
  assert property (@(posedge i_clk) !i_rst_n || !answer_unasked);
  assert property (@(posedge i_clk) !i_rst_n || !answer_outside);
  assert property (@(posedge i_clk) !i_rst_n || !answer_retagged);
  assert property (@(posedge i_clk) !i_rst_n || !answer_full);

  // Prove a held file is not written and holds its assigned tag
  assert property (@(posedge i_clk) !i_rst_n || (held_written == '0));
  assert property (@(posedge i_clk) !i_rst_n || (held_retagged == '0));

  // Helper invariants, one bit per file each, true when one fails
  logic [POOL_FILES-1:0] count_differs;
  logic [POOL_FILES-1:0] tag_differs;
  logic [POOL_FILES-1:0] count_outside_job;
  logic [POOL_FILES-1:0] valid_written_other;
  logic [POOL_FILES-1:0] loaded_unsettled;
  logic                  loading_tag_differs;
  logic                  job_mode_differs;

  for (genvar file = 0; file < POOL_FILES; file++) begin : g_helper
    assign count_differs[file] = count[file] != COUNT_WIDTH'(u_kbank.file_count_r[file]);
    assign tag_differs[file] = tag[file] != u_kbank.file_tag_r[file];
    assign count_outside_job[file] = (count[file] != '0) && !(job_blend && previous_blend_r);
    assign valid_written_other[file] = job_blend && file_valid[file] &&
        ((written_tag_r[file] != u_kbank.file_tag_r[file]) ||
         (job_quad_r && (written_odd_tag_r[file] != u_kbank.file_tag_r[file])));
    assign loaded_unsettled[file] = u_contract.loaded_r[file] &&
        (u_kbank.file_loading[file] || (written_tag_r[file] != u_kbank.file_tag_r[file]) ||
         (job_quad_r && (written_odd_tag_r[file] != u_kbank.file_tag_r[file])));
  end

  assign job_mode_differs = u_contract.job_running_r &&
      (u_contract.job_blend_r != previous_blend_r);
  assign loading_tag_differs = o_loader_reading && u_kbank.load_blend_r &&
      (u_kbank.file_tag_r[u_kbank.load_target_r] !=
       {u_kbank.load_kernel_r, u_kbank.load_transform_r});

  // Strengthen the induction, the contract's counts and tags are the bank's own
  assert property (@(posedge i_clk) !i_rst_n || (count_differs == '0));
  assert property (@(posedge i_clk) !i_rst_n || (tag_differs == '0));

  // Strengthen the induction, counts only in a blend job, and a valid or held
  // file was last written by a load of its tag
  assert property (@(posedge i_clk) !i_rst_n || (count_outside_job == '0));
  assert property (@(posedge i_clk) !i_rst_n || (valid_written_other == '0));
  assert property (@(posedge i_clk) !i_rst_n || (loaded_unsettled == '0));
  assert property (@(posedge i_clk) !i_rst_n || !loading_tag_differs);

  // Strengthen the induction, a running load has written its tag into the even half once its
  // even words are in. A half is written in one cycle on its last word, so the odd half is
  // written as the load ends, which the next helper states.
  localparam int LOAD_WORD_WIDTH = $clog2(2 * KERNEL_WORDS + 1);

  logic [LOAD_WORD_WIDTH-1:0] words_written;
  logic                       load_even_tag_differs;

  assign words_written = u_kbank.read_word_r - LOAD_WORD_WIDTH'(u_kbank.word_valid_r);
  assign load_even_tag_differs = o_loader_reading && u_kbank.load_blend_r &&
      (words_written >= LOAD_WORD_WIDTH'(KERNEL_WORDS)) &&
      (written_tag_r[u_kbank.load_target_r] != {u_kbank.load_kernel_r, u_kbank.load_transform_r});

  assert property (@(posedge i_clk) !i_rst_n || !load_even_tag_differs);

  // Strengthen the induction, a load ends on the edge that writes its last half
  logic load_end_unwritten;

  assign load_end_unwritten = u_kbank.load_done && !i_start && !i_abort &&
      !(u_kbank.load_quad_r ? u_kbank.file_write_odd[u_kbank.load_target_r] :
        u_kbank.file_write_even[u_kbank.load_target_r]);

  assert property (@(posedge i_clk) !i_rst_n || !load_end_unwritten);
  assert property (@(posedge i_clk) !i_rst_n || !job_mode_differs);

  // Strengthen the induction, the word counters stay in step while loading
  assert property (@(posedge i_clk) !i_rst_n || !u_kbank.word_valid_r ||
                   (u_kbank.word_index_r + 1'b1 == u_kbank.read_word_r));
  assert property (@(posedge i_clk) !i_rst_n || !o_loader_reading ||
                   (u_kbank.read_word_r <= u_kbank.load_words));

  // Strengthen the induction, a load keeps the mode it started in, and a blend
  // job loads only into the pool
  assert property (@(posedge i_clk) !i_rst_n || !o_loader_reading ||
                   (u_kbank.load_blend_r == previous_blend_r));
  assert property (@(posedge i_clk) !i_rst_n || !o_loader_reading || !u_kbank.load_blend_r ||
                   (u_kbank.load_quad_r == job_quad_r));
  assert property (@(posedge i_clk) !i_rst_n || !u_contract.job_running_r ||
                   (job_quad_r == previous_quad_r));
  assert property (@(posedge i_clk) !i_rst_n || !o_next_loaded ||
                   (!u_kbank.load_blend_r && !previous_blend_r));
  assert property (@(posedge i_clk) !i_rst_n || !o_loader_reading ||
                   (u_kbank.load_target_r < POOL_INDEX_WIDTH'(POOL_FILES)));

  // Show an answer while a file is held, and a file claimed seven times
  cover property (@(posedge i_clk) i_rst_n && (held != '0) && o_assign_ready);
  cover property (@(posedge i_clk) i_rst_n && (count[0] == COUNT_WIDTH'(7)));
`else
  // The one-expression form serves the proof only
  logic unused_proof_signals;
  assign unused_proof_signals = ^{job_blend};

  // Count property failures and the cycles that exercise each property
  `include "ngb_formal_checks.svh"
  `NGB_FORMAL_CHECK_COUNTER(6)

  initial begin
    u_checks.name[0] = "answer only a request of a blend job";
    u_checks.name[1] = "answer with a pool file";
    u_checks.name[2] = "counted file only for its own tag";
    u_checks.name[3] = "no answer with a full file";
    u_checks.name[4] = "held file not written";
    u_checks.name[5] = "held file keeps its assigned tag";
  end

  // Mark the cycles in which each antecedent holds
  assign check_triggered[0] = o_assign_ready;
  assign check_triggered[1] = o_assign_ready;
  assign check_triggered[2] = o_assign_ready && (u_contract.assign_count != '0);
  assign check_triggered[3] = i_assign_valid && (count != '0);
  assign check_triggered[4] = (held != '0) && u_kbank.word_valid_r;
  assign check_triggered[5] = held != '0;

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_assign_ready |-> i_assign_valid && i_blend && !i_start && !i_abort)
  else begin
    u_checks.count_failure(0);
    $display("ngb_formal_kbank_tag: assignment answered without a request of a blend job");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_assign_ready |-> (o_assign_file < POOL_INDEX_WIDTH'(POOL_FILES)))
  else begin
    u_checks.count_failure(1);
    $display("ngb_formal_kbank_tag: assignment answered with file %0d", o_assign_file);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_assign_ready && (u_contract.assign_count != '0) |->
                   (i_assign_tag == u_contract.assign_file_tag))
  else begin
    u_checks.count_failure(2);
    $display("ngb_formal_kbank_tag: counted file %0d given for another tag", o_assign_file);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_assign_ready |-> (u_contract.assign_count < COUNT_WIDTH'(7)))
  else begin
    u_checks.count_failure(3);
    $display("ngb_formal_kbank_tag: full file %0d given", o_assign_file);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_written == '0)
  else begin
    u_checks.count_failure(4);
    $display("ngb_formal_kbank_tag: held files %b written", held_written);
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) held_retagged == '0)
  else begin
    u_checks.count_failure(5);
    $display("ngb_formal_kbank_tag: held files %b carry another tag", held_retagged);
  end
`endif

endmodule
