// Gabor filter order harness simulation

// Runs pass 3 jobs through the order harness with a random block map, random
// block-map grants, a kernel bank model that loads in a random time and write
// credits returned after a random delay. Some jobs end with an abort or a
// reset in mid-traffic.
module ngb_formal_gabor_tb;
  import ngb_pkg::*;
  import ngb_formal_random_pkg::*;

  localparam int SEED = 5;
  localparam int JOBS = 16;
  localparam int FRAME_WIDTH = 64;
  localparam int FRAME_HEIGHT = 64;
  localparam int BLOCKS = (FRAME_WIDTH / BLOCK_SIZE) * (FRAME_HEIGHT / BLOCK_SIZE);
  localparam int WATCHDOG_CYCLES = 60000;
  localparam int LOAD_CYCLES_MAX = 14;

  typedef enum int {
    END_NORMAL,
    END_ABORT,
    END_RESET
  } job_end_e;

  logic                                                     clk;
  logic                                                     rst_n;
  logic                                                     start;
  logic                                                     abort;
  logic        [       FBUF_BANKS-1:0][FBUF_DATA_WIDTH-1:0] tile_data;
  logic                                                     bmap_grant;
  logic        [     RECORD_WIDTH-1:0]                      bmap_read_data;
  logic                                                     next_ready;
  logic                                                     next_loaded;
  logic signed [       COEF_COUNT-1:0][     COEF_WIDTH-1:0] coefficients;
  logic                                                     credit_return;
  logic                                                     busy;
  logic                                                     bmap_valid;
  logic        [BLOCK_INDEX_WIDTH-1:0]                      bmap_address;
  logic                                                     next_valid;
  logic                                                     advance;
  logic                                                     pixel_valid;

  // Environment state
  int unsigned                                              job_number;
  int unsigned                                              hung_jobs;
  int unsigned                                              grant_percent;
  int unsigned                                              credit_percent;
  logic        [     RECORD_WIDTH-1:0]                      records        [BLOCKS];
  logic                                                     grant_want_r;
  logic                                                     credit_want_r;
  int unsigned                                              bytes_owed;
  logic                                                     kernel_loading;
  logic                                                     kernel_loaded;
  int unsigned                                              load_wait;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ngb_formal_gabor #(
      .FRAME_WIDTH (FRAME_WIDTH),
      .FRAME_HEIGHT(FRAME_HEIGHT)
  ) u_harness (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_start         (start),
      .i_abort         (abort),
      .i_tile_data     (tile_data),
      .i_bmap_grant    (bmap_grant),
      .i_bmap_read_data(bmap_read_data),
      .i_next_ready    (next_ready),
      .i_next_loaded   (next_loaded),
      .i_coefficients  (coefficients),
      .i_credit_return (credit_return),
      .i_assign_ready  (1'b0),
      .i_assign_file   ('0),
      .i_file_valid    ('0),
      .o_busy          (busy),
      .o_bmap_valid    (bmap_valid),
      .o_bmap_address  (bmap_address),
      .o_next_valid    (next_valid),
      .o_advance       (advance),
      .o_pixel_valid   (pixel_valid)
  );

  // Block map: grant from valid, the record of the granted address next cycle
  assign bmap_grant = bmap_valid && grant_want_r;

  always @(posedge clk) begin
    grant_want_r  <= random_below(100) < grant_percent;
    credit_want_r <= random_below(100) < credit_percent;
    for (int bank = 0; bank < FBUF_BANKS; bank++) begin
      tile_data[bank] <= {random_below(32'hFFFF_FFFF), random_below(32'hFFFF_FFFF)};
    end
    if (bmap_grant) begin
      bmap_read_data <= records[int'(bmap_address)%BLOCKS];
    end
  end

  // Kernel bank: accept when idle, load in a random time, hold until advance
  assign next_ready  = rst_n && !kernel_loading && !kernel_loaded;
  assign next_loaded = kernel_loaded;

  always @(posedge clk) begin
    if (!rst_n || start) begin
      kernel_loading <= 1'b0;
      kernel_loaded  <= 1'b0;
      load_wait      <= 0;
    end else if (next_valid && next_ready) begin
      kernel_loading <= 1'b1;
      load_wait      <= random_below(LOAD_CYCLES_MAX);
    end else if (kernel_loading) begin
      if (load_wait == 0) begin
        kernel_loading <= 1'b0;
        kernel_loaded  <= 1'b1;
      end else begin
        load_wait <= load_wait - 1;
      end
    end else if (kernel_loaded && advance) begin
      kernel_loaded <= 1'b0;
    end
  end

  // Write master: return 8 bytes of credit once they have arrived
  always @(posedge clk) begin
    if (!rst_n || start) begin
      bytes_owed    <= 0;
      credit_return <= 1'b0;
    end else begin
      credit_return <= 1'b0;
      if (credit_want_r && bytes_owed >= CREDIT_RETURN_BYTES) begin
        credit_return <= 1'b1;
        bytes_owed    <= bytes_owed + 32'(pixel_valid) - CREDIT_RETURN_BYTES;
      end else begin
        bytes_owed <= bytes_owed + 32'(pixel_valid);
      end
    end
  end

  // Step to just after the next edge, where the design outputs have settled
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  // Fill the block map: all foreground, all background or a random mix
  task automatic make_records(output string shape);
    int unsigned foreground_percent;
    case (random_below(
        4
    ))
      0: begin
        foreground_percent = 100;
        shape = "all foreground";
      end
      1: begin
        foreground_percent = 0;
        shape = "all background";
      end
      default: begin
        foreground_percent = 20 + random_below(61);
        shape = $sformatf("%0d%% foreground", foreground_percent);
      end
    endcase
    for (int block = 0; block < BLOCKS; block++) begin
      records[block] = random_below(32'hFFFF_FFFF);
      records[block][7] = random_below(100) < foreground_percent;
    end
  endtask

  // Run one job: start, wait for the end, abort or reset on the way
  task automatic run_job(input job_end_e ending);
    int unsigned stop_cycle;
    int unsigned cycles;
    string       shape;
    make_records(shape);
    grant_percent  = 30 + random_below(71);
    credit_percent = 10 + random_below(91);
    stop_cycle     = 20 + random_below(4000);
    $display("gabor harness: job %0d, %s, grants %0d%%, credits %0d%%%s", job_number, shape,
             grant_percent, credit_percent, (ending == END_ABORT) ? $sformatf
             (", abort at cycle %0d", stop_cycle) : (ending == END_RESET) ? $sformatf
             (", reset at cycle %0d", stop_cycle) : "");
    start = 1'b1;
    step();
    start  = 1'b0;
    cycles = 0;
    while (busy && cycles < WATCHDOG_CYCLES &&
           !(ending != END_NORMAL && cycles >= stop_cycle)) begin
      step();
      cycles++;
    end
    if (ending == END_ABORT && busy) begin
      abort = 1'b1;
      step();
      abort = 1'b0;
    end else if (ending == END_RESET && busy) begin
      rst_n = 1'b0;
      repeat (1 + random_below(3)) step();
      rst_n = 1'b1;
    end
    if (busy) begin
      $display("gabor harness: job %0d did not end within %0d cycles", job_number, WATCHDOG_CYCLES);
      hung_jobs++;
      rst_n = 1'b0;
      step();
      rst_n = 1'b1;
    end else begin
      $display("gabor harness: job %0d ended after %0d cycles", job_number, cycles);
    end
    repeat (2 + random_below(6)) step();
    job_number++;
  endtask

  initial begin
    int passed;
    int failed;
    random_seed(SEED);
    job_number   = 0;
    hung_jobs    = 0;
    rst_n        = 1'b0;
    start        = 1'b0;
    abort        = 1'b0;
    coefficients = '0;
    repeat (4) step();
    rst_n = 1'b1;
    step();
    for (int job = 0; job < JOBS; job++) begin
      case (random_below(
          6
      ))
        0: run_job(END_ABORT);
        1: run_job(END_RESET);
        default: run_job(END_NORMAL);
      endcase
    end
    u_harness.u_checks.report(passed, failed);
    if (hung_jobs == 0) begin
      passed++;
      $display("  PASS every job ended");
    end else begin
      failed++;
      $display("  FAIL %0d jobs did not end", hung_jobs);
    end
    $display("gabor harness: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
