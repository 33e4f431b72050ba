// Kernel bank harness simulation

// Drives the kernel bank harness with random but legal traffic: kernel loads
// and window accesses between jobs, kernel requests and advances during plain
// jobs, tag assignments, reads and releases during blend jobs, and some aborts.
module ngb_formal_kbank_tb;
  import ngb_pkg::*;
  import ngb_formal_random_pkg::*;

  localparam int SEED = 7;
  localparam int JOBS = 12;
  localparam int JOB_CYCLES = 400;
  localparam int IDLE_CYCLES = 120;
  localparam int KERNEL_CHOICES = 3;
  localparam int SLOTS = 4;
  localparam int SLOT_INDEX_WIDTH = $clog2(SLOTS);

  logic                                 clk;
  logic                                 rst_n;
  logic                                 start;
  logic                                 load_valid;
  logic        [  KSRAM_ADDR_WIDTH-1:0] load_address;
  logic        [  KSRAM_DATA_WIDTH-1:0] load_data;
  logic                                 window_valid;
  logic                                 window_write;
  logic        [ WINDOW_WORD_WIDTH-1:0] window_address;
  logic        [    APB_DATA_WIDTH-1:0] window_write_data;
  logic        [                   3:0] window_write_strobe;
  logic                                 next_valid;
  logic        [KERNEL_INDEX_WIDTH-1:0] next_kernel;
  logic        [   TRANSFORM_WIDTH-1:0] next_transform;
  logic                                 advance;
  logic                                 abort;
  logic                                 blend;
  logic                                 quad;
  logic                                 read_odd;
  logic                                 assign_request;
  kernel_tag_t                          assign_tag;
  logic                                 release_request;
  logic        [  SLOT_INDEX_WIDTH-1:0] release_slot;
  logic                                 read_request;
  logic        [  SLOT_INDEX_WIDTH-1:0] read_slot;
  logic        [  POOL_INDEX_WIDTH-1:0] read_other;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ngb_formal_kbank #(
      .SLOTS(SLOTS)
  ) u_harness (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_start              (start),
      .i_abort              (abort),
      .i_blend              (blend),
      .i_quad               (quad),
      .i_read_odd           (read_odd),
      .i_load_valid         (load_valid),
      .i_load_address       (load_address),
      .i_load_data          (load_data),
      .i_window_valid       (window_valid),
      .i_window_write       (window_write),
      .i_window_address     (window_address),
      .i_window_write_data  (window_write_data),
      .i_window_write_strobe(window_write_strobe),
      .i_next_valid         (next_valid),
      .i_next_kernel        (next_kernel),
      .i_next_transform     (next_transform),
      .i_advance            (advance),
      .i_assign_request     (assign_request),
      .i_assign_tag         (assign_tag),
      .i_release_request    (release_request),
      .i_release_slot       (release_slot),
      .i_read_request       (read_request),
      .i_read_slot          (read_slot),
      .i_read_other         (read_other)
  );

  function automatic logic [KSRAM_DATA_WIDTH-1:0] random_word();
    return {
      random_below(32'hFFFF_FFFF),
      random_below(32'hFFFF_FFFF),
      random_below(32'hFFFF_FFFF),
      random_below(32'hFFFF_FFFF)
    };
  endfunction

  task automatic clear_inputs();
    start           <= 1'b0;
    abort           <= 1'b0;
    load_valid      <= 1'b0;
    window_valid    <= 1'b0;
    next_valid      <= 1'b0;
    advance         <= 1'b0;
    assign_request  <= 1'b0;
    release_request <= 1'b0;
    read_request    <= 1'b0;
    read_odd        <= 1'b0;
  endtask

  // Play the filter of a blend job, the harness keeps the steps legal
  task automatic drive_pool();
    assign_request <= random_below(3) == 0;
    assign_tag <= '{
        kernel: KERNEL_INDEX_WIDTH'(random_below(2 * KERNEL_CHOICES)),
        transform: TRANSFORM_WIDTH'(random_below(2))
    };
    release_request <= random_below(5) == 0;
    release_slot <= SLOT_INDEX_WIDTH'(random_below(SLOTS));
    read_request <= random_below(2) == 0;
    read_slot <= SLOT_INDEX_WIDTH'(random_below(SLOTS));
    read_other <= POOL_INDEX_WIDTH'(random_below(POOL_FILES));
  endtask

  // Load kernel words and access the window between jobs
  task automatic run_idle();
    for (int step = 0; step < IDLE_CYCLES; step++) begin
      @(posedge clk);
      clear_inputs();
      if (random_below(4) == 0) begin
        load_valid   <= 1'b1;
        load_address <= KSRAM_ADDR_WIDTH'(random_below(KSRAM_DEPTH));
        load_data    <= random_word();
      end else if (random_below(8) == 0) begin
        window_valid        <= 1'b1;
        window_write        <= 1'(random_below(2));
        window_address      <= WINDOW_WORD_WIDTH'(random_below(4 * KSRAM_DEPTH));
        window_write_data   <= random_below(32'hFFFF_FFFF);
        window_write_strobe <= 4'(random_below(16));
        @(posedge clk);
        window_valid <= 1'b0;
        while (!u_harness.window_done) @(posedge clk);
      end
    end
    @(posedge clk);
    clear_inputs();
  endtask

  // Request kernels and advance like the filter during pass 3, or play the pool in blend mode
  task automatic run_job(input bit mode, input bit quad_mode, input int abort_step);
    @(posedge clk);
    start <= 1'b1;
    blend <= mode;
    quad  <= quad_mode;
    @(posedge clk);
    start <= 1'b0;
    for (int step = 0; step < JOB_CYCLES; step++) begin
      @(posedge clk);
      advance  <= 1'b0;
      read_odd <= quad_mode && random_below(2) == 0;
      if (step == abort_step) begin
        clear_inputs();
        abort <= 1'b1;
        @(posedge clk);
        abort <= 1'b0;
        break;
      end
      if (mode) begin
        drive_pool();
      end else if (next_valid && u_harness.next_ready) begin
        next_valid <= 1'b0;
      end else if (!next_valid && u_harness.next_ready && random_below(3) == 0) begin
        next_valid     <= 1'b1;
        next_kernel    <= KERNEL_INDEX_WIDTH'(random_below(KERNEL_CHOICES));
        next_transform <= TRANSFORM_WIDTH'(random_below(2));
      end
      if (u_harness.next_loaded && !advance && random_below(6) == 0) begin
        advance <= 1'b1;
      end
    end
    // Let a started load finish, no kernel write may meet it
    @(posedge clk);
    clear_inputs();
    while (u_harness.loader_reading) @(posedge clk);
  endtask

  initial begin
    int passed;
    int failed;
    random_seed(SEED);
    rst_n = 1'b0;
    blend = 1'b0;
    quad = 1'b0;
    read_odd = 1'b0;
    clear_inputs();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    $display("kbank harness: %0d jobs with loads and window accesses between them", JOBS);
    for (int job = 0; job < JOBS; job++) begin
      bit mode;
      bit quad_mode;
      int abort_step;
      mode = job % 2 == 1;
      quad_mode = job % 4 >= 2;
      abort_step = (job % 3 == 2) ? int'(random_below(JOB_CYCLES)) : JOB_CYCLES;
      $display("kbank harness: job %0d, %0s mode%0s%0s", job, mode ? "blend" : "plain",
               quad_mode ? " with QUAD" : "", abort_step < JOB_CYCLES ? ", aborted" : "");
      run_idle();
      run_job(mode, quad_mode, abort_step);
    end
    repeat (4) @(posedge clk);
    u_harness.u_checks.report(passed, failed);
    $display("kbank harness: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
