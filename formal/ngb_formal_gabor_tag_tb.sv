// Gabor filter tag harness simulation

// Runs blend-mode pass 3 jobs through the filter half of the tag proof with
// the real kernel bank on the pool ports, so that both halves of the pool
// contract are checked on one system. The block map is random with random
// bins, so half blocks name one to four kernels and the pool often waits for
// a load. Block-map grants and write credits come after random delays, and
// some jobs end with an abort or a reset in mid-traffic. Every other job on
// average runs in quad mode.
module ngb_formal_gabor_tag_tb;
  import ngb_pkg::*;
  import ngb_formal_random_pkg::*;

  localparam int SEED = 11;
  localparam int JOBS = 8;
  localparam int FRAME_WIDTH = 64;
  localparam int FRAME_HEIGHT = 64;
  localparam int BLOCKS = (FRAME_WIDTH / BLOCK_SIZE) * (FRAME_HEIGHT / BLOCK_SIZE);
  localparam int WATCHDOG_CYCLES = 100000;
  localparam int BIN_CHOICES = 4;

  logic                                                     clk;
  logic                                                     rst_n;
  logic                                                     start;
  logic                                                     abort;
  logic        [       FBUF_BANKS-1:0][FBUF_DATA_WIDTH-1:0] tile_data;
  logic                                                     bmap_grant;
  logic        [     RECORD_WIDTH-1:0]                      bmap_read_data;
  logic signed [       COEF_COUNT-1:0][     COEF_WIDTH-1:0] coefficients;
  logic                                                     assign_ready;
  logic        [ POOL_INDEX_WIDTH-1:0]                      assign_file;
  logic        [       POOL_FILES-1:0]                      file_valid;
  logic                                                     credit_return;
  logic                                                     quad;
  logic                                                     odd_valid;
  logic                                                     odd_credit_return;
  logic                                                     read_odd;
  logic                                                     busy;
  logic                                                     bmap_valid;
  logic        [BLOCK_INDEX_WIDTH-1:0]                      bmap_address;
  logic                                                     pixel_valid;
  logic                                                     assign_valid;
  kernel_tag_t                                              assign_tag;
  logic        [       POOL_FILES-1:0]                      release_files;
  logic        [ POOL_INDEX_WIDTH-1:0]                      read_file;
  logic                                                     load_valid;
  logic        [ KSRAM_ADDR_WIDTH-1:0]                      load_address;
  logic        [ KSRAM_DATA_WIDTH-1:0]                      load_data;

  // Outputs of the kernel bank the filter does not use in blend mode
  logic                                                     window_done;
  logic        [   APB_DATA_WIDTH-1:0]                      window_read_data;
  logic                                                     next_ready;
  logic                                                     next_loaded;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ngb_formal_gabor_tag #(
      .FRAME_WIDTH (FRAME_WIDTH),
      .FRAME_HEIGHT(FRAME_HEIGHT)
  ) u_harness (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_start            (start),
      .i_abort            (abort),
      .i_quad             (quad),
      .i_tile_data        (tile_data),
      .i_bmap_grant       (bmap_grant),
      .i_bmap_read_data   (bmap_read_data),
      .i_coefficients     (coefficients),
      .i_assign_ready     (assign_ready),
      .i_assign_file      (assign_file),
      .i_file_valid       (file_valid),
      .i_credit_return    (credit_return),
      .i_odd_credit_return(odd_credit_return),
      .o_busy             (busy),
      .o_bmap_valid       (bmap_valid),
      .o_bmap_address     (bmap_address),
      .o_pixel_valid      (pixel_valid),
      .o_odd_valid        (odd_valid),
      .o_assign_valid     (assign_valid),
      .o_assign_tag       (assign_tag),
      .o_release          (release_files),
      .o_read_file        (read_file),
      .o_read_odd         (read_odd)
  );

  // Return odd credits after a random delay
  ngb_formal_gabor_odd_credit u_odd_credit (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_start            (start),
      .i_odd_valid        (odd_valid),
      .o_odd_credit_return(odd_credit_return)
  );

  // Kernel bank in blend mode, its kernel SRAM filled before the first job
  ngb_kbank u_kbank (
      .i_clk                (clk),
      .i_rst_n              (rst_n),
      .i_start              (start),
      .i_abort              (abort),
      .i_blend              (1'b1),
      .i_quad               (quad),
      .i_load_valid         (load_valid),
      .i_load_address       (load_address),
      .i_load_data          (load_data),
      .i_window_valid       (1'b0),
      .i_window_write       (1'b0),
      .i_window_address     ('0),
      .i_window_write_data  ('0),
      .i_window_write_strobe('0),
      .o_window_done        (window_done),
      .o_window_read_data   (window_read_data),
      .i_next_valid         (1'b0),
      .i_next_kernel        ('0),
      .i_next_transform     ('0),
      .o_next_ready         (next_ready),
      .o_next_loaded        (next_loaded),
      .i_advance            (1'b0),
      .i_assign_valid       (assign_valid),
      .i_assign_tag         (assign_tag),
      .o_assign_ready       (assign_ready),
      .o_assign_file        (assign_file),
      .i_release            (release_files),
      .o_file_valid         (file_valid),
      .i_read_file          (read_file),
      .i_read_odd           (read_odd),
      .o_coefficients       (coefficients)
  );

  // Frame buffer, block map and write master
  ngb_formal_gabor_traffic #(
      .NAME              ("gabor_tag"),
      .BLOCKS            (BLOCKS),
      .WATCHDOG_CYCLES   (WATCHDOG_CYCLES),
      .CREDIT_PERCENT_MIN(50),
      .STOP_CYCLE_MIN    (200),
      .STOP_CYCLE_SPAN   (12000),
      .COUNT_LOAD_WAITS  (1'b1)
  ) u_traffic (
      .i_clk           (clk),
      .o_rst_n         (rst_n),
      .o_start         (start),
      .o_abort         (abort),
      .o_tile_data     (tile_data),
      .o_bmap_grant    (bmap_grant),
      .o_bmap_read_data(bmap_read_data),
      .o_credit_return (credit_return),
      .i_busy          (busy),
      .i_bmap_valid    (bmap_valid),
      .i_bmap_address  (bmap_address),
      .i_pixel_valid   (pixel_valid),
      .i_load_wait     (u_harness.load_wait)
  );

  // Step to just after the next edge, where the design outputs have settled
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  // Fill the kernel SRAM with random words, one per cycle
  task automatic load_kernels();
    for (int address = 0; address < KSRAM_DEPTH; address++) begin
      load_valid = 1'b1;
      load_address = KSRAM_ADDR_WIDTH'(address);
      load_data = {
        random_below(32'hFFFF_FFFF),
        random_below(32'hFFFF_FFFF),
        random_below(32'hFFFF_FFFF),
        random_below(32'hFFFF_FFFF)
      };
      step();
    end
    load_valid = 1'b0;
    step();
  endtask

  // Fill the block map with a random foreground share and bins from a few choices
  task automatic make_records(output string shape);
    int unsigned foreground_percent;
    foreground_percent = (random_below(3) == 0) ? 100 : 40 + random_below(61);
    shape = $sformatf("%0d%% foreground", foreground_percent);
    for (int block = 0; block < BLOCKS; block++) begin
      u_traffic.records[block] = random_below(32'hFFFF_FFFF);
      u_traffic.records[block][3:0] = 4'(3 * random_below(BIN_CHOICES));
      u_traffic.records[block][6:4] = 3'(random_below(BIN_CHOICES));
      u_traffic.records[block][7] = random_below(100) < foreground_percent;
    end
  endtask

  // Fill the kernel SRAM, then run the jobs, each with a new block map
  initial begin
    int passed;
    int failed;
    random_seed(SEED);
    load_valid = 1'b0;
    quad = 1'b0;
    u_traffic.leave_reset();
    $display("gabor_tag harness: filling the kernel SRAM");
    load_kernels();
    for (int job = 0; job < JOBS; job++) begin
      job_end_e ending;
      string    shape;
      case (random_below(
          6
      ))
        0: ending = END_ABORT;
        1: ending = END_RESET;
        default: ending = END_NORMAL;
      endcase
      make_records(shape);
      quad = random_below(2) == 0;
      if (quad) shape = {shape, ", quad mode"};
      // Let the harness take the mode bit before the start, as the kernel bank takes it at the start
      u_traffic.step();
      u_traffic.run_job(ending, shape);
    end
    u_harness.u_checks.report(passed, failed);
    u_traffic.report(passed, failed);
    $finish;
  end

endmodule
