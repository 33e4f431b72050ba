// Gabor filter order harness simulation

// Runs pass 3 jobs through the order harness with a random block map, random
// block-map grants, a kernel bank model that loads in a random time and write
// credits returned after a random delay. Some jobs run in quad mode, and
// their odd credits return after a random delay too. Some jobs end with an
// abort or a reset in mid-traffic.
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
  logic                                                     quad;
  logic                                                     odd_valid;
  logic                                                     odd_credit_return;

  // Kernel bank state
  logic                                                     kernel_loading;
  logic                                                     kernel_loaded;
  int unsigned                                              load_wait;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ngb_formal_gabor #(
      .FRAME_WIDTH (FRAME_WIDTH),
      .FRAME_HEIGHT(FRAME_HEIGHT)
  ) u_harness (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_start            (start),
      .i_abort            (abort),
      .i_tile_data        (tile_data),
      .i_bmap_grant       (bmap_grant),
      .i_bmap_read_data   (bmap_read_data),
      .i_next_ready       (next_ready),
      .i_next_loaded      (next_loaded),
      .i_coefficients     (coefficients),
      .i_quad             (quad),
      .i_credit_return    (credit_return),
      .i_odd_credit_return(odd_credit_return),
      .i_assign_ready     (1'b0),
      .i_assign_file      ('0),
      .i_file_valid       ('0),
      .o_busy             (busy),
      .o_bmap_valid       (bmap_valid),
      .o_bmap_address     (bmap_address),
      .o_next_valid       (next_valid),
      .o_advance          (advance),
      .o_pixel_valid      (pixel_valid),
      .o_odd_valid        (odd_valid)
  );

  // Return odd credits after a random delay
  ngb_formal_gabor_odd_credit u_odd_credit (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_start            (start),
      .i_odd_valid        (odd_valid),
      .o_odd_credit_return(odd_credit_return)
  );

  // Frame buffer, block map and write master
  ngb_formal_gabor_traffic #(
      .NAME              ("gabor"),
      .BLOCKS            (BLOCKS),
      .WATCHDOG_CYCLES   (WATCHDOG_CYCLES),
      .CREDIT_PERCENT_MIN(10),
      .STOP_CYCLE_MIN    (20),
      .STOP_CYCLE_SPAN   (4000),
      .COUNT_LOAD_WAITS  (1'b0)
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
      .i_load_wait     (1'b0)
  );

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
      u_traffic.records[block] = random_below(32'hFFFF_FFFF);
      u_traffic.records[block][7] = random_below(100) < foreground_percent;
    end
  endtask

  // Run the jobs, each with a new block map
  initial begin
    int passed;
    int failed;
    random_seed(SEED);
    coefficients = '0;
    quad = 1'b0;
    u_traffic.leave_reset();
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
      u_traffic.run_job(ending, shape);
    end
    u_harness.u_checks.report(passed, failed);
    u_traffic.report(passed, failed);
    $finish;
  end

endmodule
