// Write master harness simulation

// Runs jobs through the write master harness with a random filter, block map,
// write slave, thinning unit and sequencer. Every other job runs in quad mode
// with both filter lanes, and every other pair of jobs writes the two bit images.
// Each job picks a new chosen byte inside an image, a bit image, the map or just
// outside one, and some jobs end with an abort or a write error.
module ngb_formal_wdma_tb;
  import ngb_pkg::*;
  import ngb_formal_random_pkg::*;

  localparam int SEED = 3;
  localparam int JOBS = 32;
  localparam int FRAME_WIDTH = 64;
  localparam int FRAME_HEIGHT = 64;
  localparam int IMAGE_BYTES = FRAME_WIDTH * FRAME_HEIGHT;
  localparam int MAP_BYTES = 4 * (FRAME_WIDTH / BLOCK_SIZE) * (FRAME_HEIGHT / BLOCK_SIZE);
  localparam int BIT_IMAGE_BYTES = FRAME_HEIGHT * 8;
  localparam int WATCHDOG_CYCLES = 40000;

  logic                              clk;
  logic                              rst_n;
  logic                              start;
  logic                              map_start;
  logic                              abort;
  logic        [ AXI_ADDR_WIDTH-1:0] image_base;
  logic        [ AXI_ADDR_WIDTH-1:0] map_base;
  logic        [ AXI_ADDR_WIDTH-1:0] odd_base;
  logic                              quad;
  logic        [ AXI_ADDR_WIDTH-1:0] chosen_address;
  logic                              thin;
  logic        [ AXI_ADDR_WIDTH-1:0] bin_base;
  logic        [ AXI_ADDR_WIDTH-1:0] skel_base;
  logic                              bin_valid;
  logic        [THIN_WORD_WIDTH-1:0] bin_data;
  logic                              skel_valid;
  logic        [THIN_WORD_WIDTH-1:0] skel_data;
  logic                              bits_want_r;
  logic                              pixel_valid;
  logic        [    PIXEL_WIDTH-1:0] pixel;
  logic                              odd_valid;
  logic        [    PIXEL_WIDTH-1:0] odd_pixel;
  logic                              bmap_grant;
  logic        [   RECORD_WIDTH-1:0] bmap_read_data;
  logic                              awready;
  logic                              wready;
  logic        [                1:0] bresp;
  logic                              bvalid;
  int unsigned                       job_number;
  int unsigned                       pixel_percent;
  int unsigned                       ready_percent;
  int unsigned                       error_per_mille;
  logic                              pixel_want_r;
  logic                              odd_want_r;
  logic                              bvalid_want_r;
  logic                              grant_want_r;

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
      .i_thin          (thin),
      .i_bin_base      (bin_base),
      .i_skel_base     (skel_base),
      .i_chosen_address(chosen_address),
      .i_pixel_valid   (pixel_valid),
      .i_pixel         (pixel),
      .i_odd_valid     (odd_valid),
      .i_odd_pixel     (odd_pixel),
      .i_bin_valid     (bin_valid),
      .i_bin_data      (bin_data),
      .i_skel_valid    (skel_valid),
      .i_skel_data     (skel_data),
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

  // Thinning unit: binary words, then skeleton words, each held until taken, a word depends on
  // its index, its image and the job
  always @(posedge clk) begin
    if (!rst_n || start) begin
      bin_valid  <= 1'b0;
      skel_valid <= 1'b0;
    end else if (abort || u_harness.aborted_r || u_harness.u_wdma.stopping_r) begin
      bin_valid  <= 1'b0;
      skel_valid <= 1'b0;
    end else if (!(bin_valid && !u_harness.bin_ready) && !(skel_valid && !u_harness.skel_ready)) begin
      int unsigned taken[2];
      taken[0] = 32'(u_harness.bit_count_r[0]) + 32'(bin_valid && u_harness.bin_ready);
      taken[1] = 32'(u_harness.bit_count_r[1]) + 32'(skel_valid && u_harness.skel_ready);
      bin_valid  <= 1'b0;
      skel_valid <= 1'b0;
      if (thin && u_harness.job_r && bits_want_r) begin
        if (taken[0] < FRAME_HEIGHT) begin
          bin_valid <= 1'b1;
          bin_data  <= {32'(taken[0]) * 32'h9E37_79B1, job_number ^ 32'hB17};
        end else if (taken[1] < FRAME_HEIGHT) begin
          skel_valid <= 1'b1;
          skel_data  <= {32'(taken[1]) * 32'h85EB_CA6B, job_number ^ 32'h5E1};
        end
      end
    end
  end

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
    bits_want_r    <= random_below(100) < pixel_percent;
    bresp          <= (random_below(1000) < error_per_mille) ? 2'b10 : 2'b00;
  end

  // Pick a chosen byte inside an image, inside the map or just outside
  function automatic logic [AXI_ADDR_WIDTH-1:0] pick_chosen();
    case (random_below(
        15
    ))
      0, 1, 2: return image_base + random_below(IMAGE_BYTES);
      3, 4: return odd_base + random_below(IMAGE_BYTES);
      5, 6: return map_base + random_below(MAP_BYTES);
      7: return image_base - 1 - random_below(8) + (random_below(2) * (IMAGE_BYTES + 8));
      8: return odd_base - 1 - random_below(8) + (random_below(2) * (IMAGE_BYTES + 8));
      9: return map_base - 1 - random_below(8) + (random_below(2) * (MAP_BYTES + 8));
      10, 11: return bin_base + random_below(BIT_IMAGE_BYTES);
      12, 13: return skel_base + random_below(BIT_IMAGE_BYTES);
      default: return skel_base - 1 - random_below(8) + (random_below(2) * (BIT_IMAGE_BYTES + 8));
    endcase
  endfunction

  // Step to just after the next edge, where the design outputs have settled
  task automatic step();
    @(posedge clk);
    #1;
  endtask

  // Run one job: start, feed, drain, wait for busy to fall
  task automatic run_job(input logic with_abort, input logic with_quad, input logic with_thin);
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
    // Place the bit images above or below the rest, even without thinning, where they are not written
    thin      = with_thin;
    bin_base  = image_base + 4 * IMAGE_BYTES + 8 * random_below(64);
    skel_base = bin_base + BIT_IMAGE_BYTES + 8 * random_below(600);
    if (random_below(2) == 0) begin
      bin_base  = image_base - 4 * IMAGE_BYTES - 8 * random_below(64);
      skel_base = bin_base - BIT_IMAGE_BYTES - 8 * random_below(600);
    end
    chosen_address  = pick_chosen();
    pixel_percent   = 40 + random_below(61);
    ready_percent   = 30 + random_below(71);
    error_per_mille = (random_below(4) == 0) ? 20 : 0;
    abort_cycle     = 100 + random_below(IMAGE_BYTES);
    ending          = with_abort ? ", abort" : ((error_per_mille != 0) ? ", write errors" : "");
    $display("wdma harness: job %0d%s%s, image %h, odd %h, map %h, bits %h %h, chosen %h%s",
             job_number, quad ? " quad" : "", thin ? " thin" : "", image_base, odd_base, map_base,
             bin_base, skel_base, chosen_address, ending);
    start = 1'b1;
    step();
    start  = 1'b0;
    cycles = 0;
    while (u_harness.busy && !(u_harness.filter_done &&
                               (!thin || 32'(u_harness.bit_count_r[1]) == FRAME_HEIGHT)) &&
           !(with_abort && cycles >= abort_cycle)) begin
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
    thin       = 1'b0;
    bin_base   = '0;
    skel_base  = '0;
    rst_n      = 1'b0;
    start      = 1'b0;
    map_start  = 1'b0;
    abort      = 1'b0;
    repeat (4) step();
    rst_n = 1'b1;
    step();
    for (int job = 0; job < JOBS; job++) begin
      run_job(random_below(5) == 0, job[0], job[1]);
    end
    u_harness.u_checks.report(passed, failed);
    $display("wdma harness: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
