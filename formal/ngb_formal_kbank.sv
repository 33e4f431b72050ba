// Kernel bank proof harness

// Every input of the kernel bank except the pool ports is a free input of this
// harness, the quad-mode bit and the half select among them. For the pool the harness plays the filter: it assigns tags, keeps
// the file given to each step in a slot, reads a file only after its valid bit
// was seen and releases it later, all at free times and with free tags. The
// proof reads it with FORMAL defined, which also enables the one-expression
// assertions inside the kernel bank. Verilator reads it without FORMAL and
// runs the same properties as concurrent assertions.
module ngb_formal_kbank
  import ngb_pkg::*;
#(
    parameter int SLOTS = 2,
    localparam int SLOT_INDEX_WIDTH = (SLOTS > 1) ? $clog2(SLOTS) : 1
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic                                 i_start,
    input logic                                 i_abort,
    input logic                                 i_blend,
    input logic                                 i_quad,
    input logic                                 i_read_odd,
    input logic                                 i_load_valid,
    input logic        [  KSRAM_ADDR_WIDTH-1:0] i_load_address,
    input logic        [  KSRAM_DATA_WIDTH-1:0] i_load_data,
    input logic                                 i_window_valid,
    input logic                                 i_window_write,
    input logic        [ WINDOW_WORD_WIDTH-1:0] i_window_address,
    input logic        [    APB_DATA_WIDTH-1:0] i_window_write_data,
    input logic        [                   3:0] i_window_write_strobe,
    input logic                                 i_next_valid,
    input logic        [KERNEL_INDEX_WIDTH-1:0] i_next_kernel,
    input logic        [   TRANSFORM_WIDTH-1:0] i_next_transform,
    input logic                                 i_advance,
    // Choices of the filter the harness plays
    input logic                                 i_assign_request,
    input kernel_tag_t                          i_assign_tag,
    input logic                                 i_release_request,
    input logic        [  SLOT_INDEX_WIDTH-1:0] i_release_slot,
    input logic                                 i_read_request,
    input logic        [  SLOT_INDEX_WIDTH-1:0] i_read_slot,
    input logic        [  POOL_INDEX_WIDTH-1:0] i_read_other
);

  localparam int COEFFICIENT_BITS = COEF_COUNT * COEF_WIDTH;

  logic                                               window_done;
  logic        [  APB_DATA_WIDTH-1:0]                 window_read_data;
  logic                                               next_ready;
  logic                                               next_loaded;
  logic                                               assign_valid;
  logic                                               assign_ready;
  logic        [POOL_INDEX_WIDTH-1:0]                 assign_file;
  logic        [      POOL_FILES-1:0]                 release_files;
  logic        [      POOL_FILES-1:0]                 file_valid;
  logic        [POOL_INDEX_WIDTH-1:0]                 read_file;
  logic signed [      COEF_COUNT-1:0][COEF_WIDTH-1:0] coefficients;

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
      .o_window_done        (window_done),
      .o_window_read_data   (window_read_data),
      .i_next_valid         (i_next_valid),
      .i_next_kernel        (i_next_kernel),
      .i_next_transform     (i_next_transform),
      .o_next_ready         (next_ready),
      .o_next_loaded        (next_loaded),
      .i_advance            (i_advance),
      .i_assign_valid       (assign_valid),
      .i_assign_tag         (i_assign_tag),
      .o_assign_ready       (assign_ready),
      .o_assign_file        (assign_file),
      .i_release            (release_files),
      .o_file_valid         (file_valid),
      .i_read_file          (read_file),
      .i_read_odd           (i_read_odd),
      .o_coefficients       (coefficients)
  );

  // Remember the previous two cycles
  logic                        previous_running_r;
  logic                        earlier_running_r;
  logic                        previous_plain_r;
  logic                        earlier_plain_r;
  logic                        previous_advance_r;
  logic                        previous_read_odd_r;
  logic                        earlier_read_odd_r;
  logic [COEFFICIENT_BITS-1:0] previous_coefficients_r;
  logic                        coefficients_changed;
  logic                        loader_reading;

  always_ff @(posedge i_clk) begin
    previous_running_r      <= i_rst_n;
    earlier_running_r       <= previous_running_r;
    previous_plain_r        <= !i_blend;
    earlier_plain_r         <= previous_plain_r;
    previous_advance_r      <= i_advance;
    previous_read_odd_r     <= i_read_odd;
    earlier_read_odd_r      <= previous_read_odd_r;
    previous_coefficients_r <= coefficients;
  end

  // In plain mode the active file changes only at the edge that ends an advance cycle, and the
  // half shown only when the half select changes. The select is registered, so the check starts
  // on the second cycle after reset or a mode change.
  logic plain_steady;

  assign plain_steady = previous_running_r && earlier_running_r && previous_plain_r &&
      earlier_plain_r && !previous_advance_r && (previous_read_odd_r == earlier_read_odd_r);
  assign coefficients_changed = plain_steady &&
      (COEFFICIENT_BITS'(coefficients) != previous_coefficients_r);
  assign loader_reading = u_kbank.loader_reading;

  // Track the job and its modes, the filter works only between start and abort
  logic job_running_r;
  logic job_blend_r;
  logic job_quad_r;
  logic blend_running;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      job_running_r <= 1'b0;
    end else if (i_start) begin
      job_running_r <= 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_blend_r <= 1'b0;
      job_quad_r  <= 1'b0;
    end else if (i_start) begin
      job_blend_r <= i_blend;
      job_quad_r  <= i_quad;
    end
  end

  assign blend_running = job_running_r && job_blend_r;

  // Steps of the filter, one file each
  logic        [           SLOTS-1:0]            slot_busy_r;
  logic        [           SLOTS-1:0]            slot_seen_r;
  kernel_tag_t                                   slot_tag_r       [     SLOTS];
  logic        [POOL_INDEX_WIDTH-1:0]            slot_file_r      [     SLOTS];
  logic        [           SLOTS-1:0]            slot_readable;
  logic        [      POOL_FILES-1:0]            reader_files;
  logic        [SLOT_INDEX_WIDTH-1:0]            free_slot;
  logic                                          release_now;
  logic                                          read_now;
  kernel_tag_t                                   written_tag_r    [POOL_FILES];
  kernel_tag_t                                   written_odd_tag_r[POOL_FILES];

  // A step may read its file once it has seen the file's valid bit
  logic        [      POOL_FILES-1:0][SLOTS-1:0] slot_holds;

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
    assign slot_readable[slot] = slot_busy_r[slot] &&
        (slot_seen_r[slot] || file_valid[slot_file_r[slot]]);
    for (genvar file = 0; file < POOL_FILES; file++) begin : g_file
      assign slot_holds[file][slot] = slot_busy_r[slot] &&
          (slot_file_r[slot] == POOL_INDEX_WIDTH'(file));
    end
  end

  for (genvar file = 0; file < POOL_FILES; file++) begin : g_reader
    assign reader_files[file] = (slot_holds[file] & slot_readable) != '0;
  end

  // Pick the lowest free slot for an assignment
  always_comb begin
    free_slot = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (!slot_busy_r[slot]) begin
        free_slot = SLOT_INDEX_WIDTH'(slot);
      end
    end
  end

  assign assign_valid = i_assign_request && blend_running && !(&slot_busy_r);
  assign release_now = i_release_request && blend_running && (32'(i_release_slot) < SLOTS) &&
      slot_busy_r[i_release_slot];
  assign read_now = i_read_request && blend_running && (32'(i_read_slot) < SLOTS) &&
      slot_readable[i_read_slot];
  assign release_files = release_now ? (POOL_FILES'(1) << slot_file_r[i_release_slot]) : '0;
  assign read_file = read_now ? slot_file_r[i_read_slot] : i_read_other;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start || i_abort) begin
      slot_busy_r <= '0;
      slot_seen_r <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (release_now && (i_release_slot == SLOT_INDEX_WIDTH'(slot))) begin
          slot_busy_r[slot] <= 1'b0;
          slot_seen_r[slot] <= 1'b0;
        end else if (slot_readable[slot]) begin
          slot_seen_r[slot] <= 1'b1;
        end
      end
      if (assign_valid && assign_ready) begin
        slot_busy_r[free_slot] <= 1'b1;
        slot_seen_r[free_slot] <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (assign_valid && assign_ready) begin
      slot_tag_r[free_slot]  <= i_assign_tag;
      slot_file_r[free_slot] <= assign_file;
    end
  end

  // Note the tag of the load that last wrote each half of each file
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

  // Properties of the pool, over both halves of a file
  logic [POOL_FILES-1:0] file_written;
  logic                  reader_file_written;
  logic                  wrong_tag_read;
  logic                  wrong_odd_tag_read;

  assign file_written = u_kbank.file_write_even | u_kbank.file_write_odd;
  assign reader_file_written = job_running_r && ((file_written & reader_files) != '0);
  assign wrong_tag_read = read_now &&
      ((u_kbank.file_tag_r[read_file] != slot_tag_r[i_read_slot]) ||
       (written_tag_r[read_file] != slot_tag_r[i_read_slot]));
  assign wrong_odd_tag_read = read_now && job_quad_r &&
      (written_odd_tag_r[read_file] != slot_tag_r[i_read_slot]);

  // Outputs the properties do not read
  logic unused_outputs;
  assign unused_outputs = ^{window_done, window_read_data, next_ready, next_loaded};

`ifdef FORMAL
  // Start in reset
  ngb_formal_reset u_reset (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n)
  );

  // Drive the bank as the sequencer does: start and abort apart, the mode bit changed only with
  // one of them, and every read inside the pool
  logic previous_blend_r;
  logic previous_quad_r;

  always_ff @(posedge i_clk) begin
    previous_blend_r <= i_blend;
    previous_quad_r  <= i_quad;
  end

  always_comb begin
    assume (!(i_start && i_abort));
    assume (i_read_other < POOL_INDEX_WIDTH'(POOL_FILES));
    if (previous_running_r && i_rst_n && !i_start && !i_abort) begin
      assume (i_blend == previous_blend_r);
      assume (i_quad == previous_quad_r);
    end
    if (job_running_r && !i_start && !i_abort) begin
      assume (i_blend == job_blend_r);
      assume (i_quad == job_quad_r);
    end
  end

  // Prove the active coefficients hold between advances in plain mode. The
  // bounded task of the deliberate test bugs leaves it out, so that the file
  // contents drop out of the search.
`ifndef NGB_FORMAL_NO_COEFFICIENTS
  assert property (@(posedge i_clk) !i_rst_n || !coefficients_changed);
`endif

  // Prove no write to a file that a step may read, and that every read finds the assigned tag
  assert property (@(posedge i_clk) !i_rst_n || !reader_file_written);
  assert property (@(posedge i_clk) !i_rst_n || !wrong_tag_read);
  assert property (@(posedge i_clk) !i_rst_n || !wrong_odd_tag_read);

  // Strengthen the induction, the word counters stay in step while loading
  assert property (@(posedge i_clk) !i_rst_n || !u_kbank.word_valid_r ||
                   (u_kbank.word_index_r + 1'b1 == u_kbank.read_word_r));
  assert property (@(posedge i_clk) !i_rst_n || !loader_reading ||
                   (u_kbank.read_word_r <= u_kbank.load_words));

  // Helper invariants, computed apart because the proof reads no array inside a property
  logic [POOL_FILES-1:0] count_matches;
  logic [POOL_FILES-1:0] valid_tag_matches;
  logic [     SLOTS-1:0] slot_tag_matches;
  logic [     SLOTS-1:0] slot_reads_loaded;
  logic                  loading_tag_matches;

  for (genvar file = 0; file < POOL_FILES; file++) begin : g_file_invariant
    assign count_matches[file] = u_kbank.file_count_r[file] == $countones(slot_holds[file]);
    assign valid_tag_matches[file] = !blend_running || !file_valid[file] ||
        ((written_tag_r[file] == u_kbank.file_tag_r[file]) &&
         (!job_quad_r || (written_odd_tag_r[file] == u_kbank.file_tag_r[file])));
  end

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_invariant
    assign slot_tag_matches[slot] = !slot_busy_r[slot] ||
        ((slot_file_r[slot] < POOL_INDEX_WIDTH'(POOL_FILES)) &&
         (u_kbank.file_tag_r[slot_file_r[slot]] == slot_tag_r[slot]));
    assign slot_reads_loaded[slot] = !job_running_r || !slot_readable[slot] ||
        (!u_kbank.file_loading[slot_file_r[slot]] &&
         (written_tag_r[slot_file_r[slot]] == slot_tag_r[slot]) &&
         (!job_quad_r || (written_odd_tag_r[slot_file_r[slot]] == slot_tag_r[slot])));
  end

  assign loading_tag_matches = !loader_reading || !u_kbank.load_blend_r ||
      (u_kbank.file_tag_r[u_kbank.load_target_r] ==
       {u_kbank.load_kernel_r, u_kbank.load_transform_r});

  // Strengthen the induction, each count equals the steps that hold its file, and a valid file
  // holds the tag of the load that wrote it
  assert property (@(posedge i_clk) !i_rst_n || (&count_matches));
  assert property (@(posedge i_clk) !i_rst_n || (&valid_tag_matches));

  // Strengthen the induction, a step keeps its tag and reads a file that is not loading
  assert property (@(posedge i_clk) !i_rst_n || ((slot_seen_r & ~slot_busy_r) == '0));
  assert property (@(posedge i_clk) !i_rst_n || job_running_r || (slot_busy_r == '0));
  assert property (@(posedge i_clk) !i_rst_n || (&slot_tag_matches));
  assert property (@(posedge i_clk) !i_rst_n || (&slot_reads_loaded));

  // Strengthen the induction, a load keeps the mode it started in
  assert property (@(posedge i_clk) !i_rst_n || !loader_reading ||
                   (u_kbank.load_blend_r == previous_blend_r));
  assert property (@(posedge i_clk) !i_rst_n || !loader_reading ||
                   (u_kbank.load_quad_r == previous_quad_r));
  assert property (@(posedge i_clk) !i_rst_n || !next_loaded ||
                   (!u_kbank.load_blend_r && !previous_blend_r));

  // Strengthen the induction, a plain job leaves the pool empty, a blend job loads only into it
  assert property (@(posedge i_clk) !i_rst_n || !job_running_r || job_blend_r ||
                   ((file_valid == '0) && (slot_busy_r == '0) &&
                    (!loader_reading || !u_kbank.load_blend_r)));
  assert property (@(posedge i_clk) !i_rst_n || !blend_running ||
                   (!next_loaded && (!loader_reading || u_kbank.load_blend_r)));
  assert property (@(posedge i_clk) !i_rst_n || loading_tag_matches);
  assert property (@(posedge i_clk) !i_rst_n || !job_running_r || (job_quad_r == previous_quad_r));
  assert property (@(posedge i_clk) !i_rst_n || !loader_reading || !u_kbank.load_blend_r ||
                   (u_kbank.load_quad_r == job_quad_r));

  // Strengthen the induction, a running load has written its tag into the even half once its
  // even words are in. A half is written in one cycle on its last word, so the odd half is
  // written as the load ends, which the next helper states.
  localparam int LOAD_WORD_WIDTH = $clog2(2 * KERNEL_WORDS + 1);

  logic [LOAD_WORD_WIDTH-1:0] words_written;
  logic                       load_even_tag_differs;

  assign words_written = u_kbank.read_word_r - LOAD_WORD_WIDTH'(u_kbank.word_valid_r);
  assign load_even_tag_differs = loader_reading && u_kbank.load_blend_r &&
      (words_written >= LOAD_WORD_WIDTH'(KERNEL_WORDS)) &&
      (written_tag_r[u_kbank.load_target_r] != {u_kbank.load_kernel_r, u_kbank.load_transform_r});

  assert property (@(posedge i_clk) !i_rst_n || !load_even_tag_differs);

  // Strengthen the induction, a load ends on the edge that writes its last half
  logic load_end_unwritten;

  assign load_end_unwritten = u_kbank.load_done && !i_start && !i_abort &&
      !(u_kbank.load_quad_r ? u_kbank.file_write_odd[u_kbank.load_target_r] :
        u_kbank.file_write_even[u_kbank.load_target_r]);

  assert property (@(posedge i_clk) !i_rst_n || !load_end_unwritten);
  assert property (@(posedge i_clk) !i_rst_n || !loader_reading ||
                   (u_kbank.load_target_r < POOL_INDEX_WIDTH'(POOL_FILES)));
`else
  // The one-expression form serves the proof only
  logic unused_proof_signals;
  assign unused_proof_signals = ^{
    coefficients_changed, reader_file_written, wrong_tag_read, wrong_odd_tag_read
  };

  // Count property failures and the cycles that exercise each property
  `include "ngb_formal_checks.svh"
  `NGB_FORMAL_CHECK_COUNTER(9)

  initial begin
    u_checks.name[0] = "coefficients stable without advance";
    u_checks.name[1] = "active file never written";
    u_checks.name[2] = "load targets the shadow file";
    u_checks.name[3] = "coefficient word only while loading";
    u_checks.name[4] = "load takes a file with a zero count";
    u_checks.name[5] = "no write to a file a step may read";
    u_checks.name[6] = "read file carries the assigned tag";
    u_checks.name[7] = "loaded file written by a load of its tag";
    u_checks.name[8] = "odd half written by a load of its tag";
  end

  // Mark the cycles in which each antecedent holds
  logic plain_reading;
  logic take_load;

  assign plain_reading = loader_reading && !u_kbank.load_blend_r;
  assign take_load = u_kbank.take_load;
  assign check_triggered[0] = plain_steady;
  assign check_triggered[1] = u_kbank.word_valid_r && !u_kbank.load_blend_r;
  assign check_triggered[2] = plain_reading;
  assign check_triggered[3] = u_kbank.word_valid_r;
  assign check_triggered[4] = take_load;
  assign check_triggered[5] = job_running_r && (reader_files != '0);
  assign check_triggered[6] = read_now;
  assign check_triggered[7] = read_now;
  assign check_triggered[8] = read_now && job_quad_r;

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   plain_steady |-> (COEFFICIENT_BITS'(coefficients) == previous_coefficients_r))
  else begin
    u_checks.count_failure(0);
    $display("ngb_formal_kbank: active coefficients changed without advance");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   u_kbank.word_valid_r && !u_kbank.load_blend_r |->
                   (u_kbank.load_target_r != POOL_INDEX_WIDTH'(u_kbank.active_r)))
  else begin
    u_checks.count_failure(1);
    $display("ngb_formal_kbank: loader wrote the active file");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   plain_reading |-> (u_kbank.load_target_r != POOL_INDEX_WIDTH'(u_kbank.active_r)))
  else begin
    u_checks.count_failure(2);
    $display("ngb_formal_kbank: load targets the active file");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) u_kbank.word_valid_r |-> loader_reading)
  else begin
    u_checks.count_failure(3);
    $display("ngb_formal_kbank: coefficient word outside a load");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   take_load |-> (u_kbank.file_count_r[u_kbank.free_file] == '0))
  else begin
    u_checks.count_failure(4);
    $display("ngb_formal_kbank: load took a file with a non-zero count");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   job_running_r |-> ((file_written & reader_files) == '0))
  else begin
    u_checks.count_failure(5);
    $display("ngb_formal_kbank: loader wrote a file that a step may read");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   read_now |-> (u_kbank.file_tag_r[read_file] == slot_tag_r[i_read_slot]))
  else begin
    u_checks.count_failure(6);
    $display("ngb_formal_kbank: read file does not carry the assigned tag");
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   read_now |-> (written_tag_r[read_file] == slot_tag_r[i_read_slot]))
  else begin
    u_checks.count_failure(7);
    $display("ngb_formal_kbank: read file was written by a load of another tag");
  end
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   read_now && job_quad_r |->
                   (written_odd_tag_r[read_file] == slot_tag_r[i_read_slot]))
  else begin
    u_checks.count_failure(8);
    $display("ngb_formal_kbank: odd half of the read file was written by a load of another tag");
  end
`endif

endmodule
