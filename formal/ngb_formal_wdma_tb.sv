// Write master harness simulation

// Runs jobs through the write master harness with a random filter, block map,
// write slave and sequencer. Every other job runs in quad mode with both filter
// lanes. Each job picks a new chosen byte inside an image, inside the map or
// just outside either, and some jobs end with an abort or a write error.
module ngb_formal_wdma_tb;
  import ngb_pkg::*;
  import ngb_formal_random_pkg::*;

  localparam int SEED = 3;
  localparam int JOBS = 32;
  localparam int FRAME_WIDTH = 64;
  localparam int FRAME_HEIGHT = 64;
  localparam int IMAGE_BYTES = FRAME_WIDTH * FRAME_HEIGHT;
  localparam int MAP_BYTES = 4 * (FRAME_WIDTH / BLOCK_SIZE) * (FRAME_HEIGHT / BLOCK_SIZE);
  localparam int WATCHDOG_CYCLES = 40000;

  logic                             clk;
  logic                             rst_n;
  logic                             start;
  logic                             map_start;
  logic                             abort;
  logic        [AXI_ADDR_WIDTH-1:0] image_base;
  logic        [AXI_ADDR_WIDTH-1:0] map_base;
  logic        [AXI_ADDR_WIDTH-1:0] odd_base;
  logic                             quad;
  logic        [AXI_ADDR_WIDTH-1:0] chosen_address;
  logic                             pixel_valid;
  logic        [   PIXEL_WIDTH-1:0] pixel;
  logic                             odd_valid;
  logic        [   PIXEL_WIDTH-1:0] odd_pixel;
  logic                             bmap_grant;
  logic        [  RECORD_WIDTH-1:0] bmap_read_data;
  logic                             awready;
  logic                             wready;
  logic        [               1:0] bresp;
  logic                             bvalid;
  int unsigned                      job_number;
  int unsigned                      pixel_percent;
  int unsigned                      ready_percent;
  int unsigned                      error_per_mille;
  logic                             pixel_want_r;
  logic                             odd_want_r;
  logic                             bvalid_want_r;
  logic                             grant_want_r;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  ngb_formal_wdma #(
      .FRAME_WIDTH (FRAME_WIDTH),
      .FRAME_HEIGHT(FRAME_HEIGHT)
  ) u_harness (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_start         (start),
      .i_map_start     (map_start),
      .i_abort         (abort),
      .i_image_base    (image_base),
      .i_map_base      (map_base),
      .i_odd_base      (odd_base),
      .i_quad          (quad),
      .i_chosen_address(chosen_address),
      .i_pixel_valid   (pixel_valid),
      .i_pixel         (pixel),
      .i_odd_valid     (odd_valid),
      .i_odd_pixel     (odd_pixel),
      .i_bmap_grant    (bmap_grant),
      .i_bmap_read_data(bmap_read_data),
      .i_awready       (awready),
      .i_wready        (wready),
      .i_bid           ('0),
      .i_bresp         (bresp),
      .i_bvalid        (bvalid)
  );

  // Filter: bytes of each lane in order while its credit allows, odd bytes in quad mode only
  assign pixel_valid = pixel_want_r && u_harness.job_r && !u_harness.aborted_r &&
      32'(u_harness.pixel_count_r[0]) != IMAGE_BYTES &&
      (u_harness.pixel_odd_r[0] || u_harness.credit_r[0] >= 2);
  assign odd_valid = odd_want_r && quad && u_harness.job_r && !u_harness.aborted_r &&
      32'(u_harness.pixel_count_r[1]) != IMAGE_BYTES &&
      (u_harness.pixel_odd_r[1] || u_harness.credit_r[1] >= 2);

  // Block map: grant from valid, a record depends on its index and the job
  assign bmap_grant = u_harness.bmap_valid && grant_want_r;

  // Write slave: a response only for a burst whose address and data are through
  assign bvalid = bvalid_want_r && (u_harness.responses_owed != '0);

  always @(posedge clk) begin
    pixel_want_r   <= random_below(100) < pixel_percent;
    pixel          <= 8'(random_below(256));
    odd_want_r     <= random_below(100) < pixel_percent;
    odd_pixel      <= 8'(random_below(256));
    bmap_read_data <= 32'(u_harness.bmap_request.address) * 32'h2545_F491 ^ (job_number << 24);
    awready        <= random_below(100) < ready_percent;
    wready         <= random_below(100) < ready_percent;
    bvalid_want_r  <= random_below(100) < 50;
    grant_want_r   <= random_below(100) < 60;
    bresp          <= (random_below(1000) < error_per_mille) ? 2'b10 : 2'b00;
  end

  // Pick a chosen byte inside an image, inside the map or just outside
  function automatic logic [AXI_ADDR_WIDTH-1:0] pick_chosen();
    case (random_below(
        10
    ))
      0, 1, 2: return image_base + random_below(IMAGE_BYTES);
      3, 4: return odd_base + random_below(IMAGE_BYTES);
      5, 6: return map_base + random_below(MAP_BYTES);
      7: return image_base - 1 - random_below(8) + (random_below(2) * (IMAGE_BYTES + 8));
      8: return odd_base - 1 - random_below(8) + (random_below(2) * (IMAGE_BYTES + 8));
      default: return map_base - 1 - random_below(8) + (random_below(2) * (MAP_BYTES + 8));
    endcase
  endfunction

  // Step to just after the next edge, where the design outputs have settled
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  // Run one job: start, feed, drain, wait for busy to fall
  task automatic run_job(input logic with_abort, input logic with_quad);
    int unsigned abort_cycle;
    int unsigned cycles;
    string       ending;
    quad       = with_quad;
    image_base = {20'(random_below(1 << 20)), 9'(random_below(512)), 3'b000};
    map_base   = image_base + IMAGE_BYTES + 8 * (1 + random_below(64));
    if (random_below(2) == 0) begin
      map_base = image_base - MAP_BYTES - 8 * random_below(64);
    end
    // Place the odd image above or below both, even without quad mode, where it is not written
    odd_base = image_base + 2 * IMAGE_BYTES + MAP_BYTES + 8 * (2 + random_below(64));
    if (random_below(2) == 0) begin
      odd_base = image_base - 2 * IMAGE_BYTES - MAP_BYTES - 8 * (2 + random_below(64));
    end
    chosen_address  = pick_chosen();
    pixel_percent   = 40 + random_below(61);
    ready_percent   = 30 + random_below(71);
    error_per_mille = (random_below(4) == 0) ? 20 : 0;
    abort_cycle     = 100 + random_below(IMAGE_BYTES);
    ending          = with_abort ? ", abort" : ((error_per_mille != 0) ? ", write errors" : "");
    $display("wdma harness: job %0d%s, image %h, odd %h, map %h, chosen %h%s", job_number,
             quad ? " quad" : "", image_base, odd_base, map_base, chosen_address, ending);
    start = 1'b1;
    step();
    start  = 1'b0;
    cycles = 0;
    while (u_harness.busy && !u_harness.filter_done && !(with_abort && cycles >= abort_cycle)) begin
      step();
      cycles++;
    end
    if (with_abort && u_harness.busy) begin
      abort = 1'b1;
      step();
      abort = 1'b0;
    end else if (u_harness.busy) begin
      repeat (random_below(20)) step();
      map_start = 1'b1;
      step();
      map_start = 1'b0;
    end
    while (u_harness.busy && cycles < WATCHDOG_CYCLES) begin
      step();
      cycles++;
    end
    if (u_harness.busy) begin
      $display("wdma harness: job %0d did not end within %0d cycles", job_number, WATCHDOG_CYCLES);
    end
    repeat (2) step();
    job_number++;
  endtask

  initial begin
    int passed;
    int failed;
    random_seed(SEED);
    job_number = 0;
    quad       = 1'b0;
    rst_n      = 1'b0;
    start      = 1'b0;
    map_start  = 1'b0;
    abort      = 1'b0;
    repeat (4) step();
    rst_n = 1'b1;
    step();
    for (int job = 0; job < JOBS; job++) begin
      run_job(random_below(5) == 0, job[0]);
    end
    u_harness.u_checks.report(passed, failed);
    $display("wdma harness: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
