// Binarization and thinning unit
module ngb_thin
  import ngb_pkg::*;
(
    input  logic                                   i_clk,
    input  logic                                   i_rst_n,
    input  job_config_t                            i_config,
    // Pass 3 binarizer tap on the even byte lane
    input  logic                                   i_pass3_start,
    input  logic                                   i_pixel_valid,
    input  logic        [         PIXEL_WIDTH-1:0] i_pixel,
    input  logic                                   i_pixel_foreground,
    // Pass 4
    input  logic                                   i_start,
    input  logic                                   i_abort,
    output logic                                   o_busy,
    output logic                                   o_status_valid,
    output logic        [THIN_ITERATION_WIDTH-1:0] o_iterations,
    output logic                                   o_converged,
    // Word streams to the write master
    output logic                                   o_bin_valid,
    output logic        [     THIN_WORD_WIDTH-1:0] o_bin_data,
    input  logic                                   i_bin_ready,
    output logic                                   o_skel_valid,
    output logic        [     THIN_WORD_WIDTH-1:0] o_skel_data,
    input  logic                                   i_skel_ready
);

  localparam int BANK_WIDTH = $clog2(THIN_BANKS);

  // Control state
  logic                                            pass3_r;
  logic                                            start_pending_r;

  // Binarizer writes
  logic                                            pack_write;
  logic [     BANK_WIDTH-1:0]                      pack_write_bank;
  logic [THIN_ADDR_WIDTH-1:0]                      pack_write_address;
  logic [THIN_WORD_WIDTH-1:0]                      pack_write_data;
  logic                                            pack_busy;

  // Pass engine accesses
  logic                                            pass_start;
  logic                                            pass_read;
  logic [     BANK_WIDTH-1:0]                      pass_read_bank;
  logic [THIN_ADDR_WIDTH-1:0]                      pass_read_address;
  logic                                            pass_write;
  logic [     BANK_WIDTH-1:0]                      pass_write_bank;
  logic [THIN_ADDR_WIDTH-1:0]                      pass_write_address;
  logic [THIN_WORD_WIDTH-1:0]                      pass_write_data;
  logic                                            pass_busy;
  logic                                            pass_done;

  // Bank ports
  logic [     THIN_BANKS-1:0]                      read_request;
  logic [     THIN_BANKS-1:0]                      write_request;
  logic [     THIN_BANKS-1:0]                      pack_request;
  logic [     THIN_BANKS-1:0]                      bank_enable;
  logic [     THIN_BANKS-1:0][THIN_ADDR_WIDTH-1:0] bank_address;
  logic [     THIN_BANKS-1:0][THIN_WORD_WIDTH-1:0] bank_write_data;
  logic [     THIN_BANKS-1:0][THIN_WORD_WIDTH-1:0] bank_read_data;
  logic                                            bank_conflict;

  // Binarize and pack pass 3
  ngb_thin_pack u_pack (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_start           (i_pass3_start),
      .i_abort           (i_abort),
      .i_width           (i_config.width),
      .i_height          (i_config.height),
      .i_threshold       (i_config.thin_threshold),
      .i_polarity        (i_config.thin_polarity),
      .i_pixel_valid     (i_pixel_valid),
      .i_pixel           (i_pixel),
      .i_pixel_foreground(i_pixel_foreground),
      .o_write           (pack_write),
      .o_write_bank      (pack_write_bank),
      .o_write_address   (pack_write_address),
      .o_write_data      (pack_write_data),
      .o_busy            (pack_busy)
  );

  // Follow pass 3 until its last word is written
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      pass3_r <= 1'b0;
    end else if (i_pass3_start) begin
      pass3_r <= 1'b1;
    end else if (!pack_busy) begin
      pass3_r <= 1'b0;
    end
  end

  // Hold the start until the binarizer has written its last word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      start_pending_r <= 1'b0;
    end else if (i_start) begin
      start_pending_r <= 1'b1;
    end else if (pass_start) begin
      start_pending_r <= 1'b0;
    end
  end

  assign pass_start = start_pending_r && !pack_busy && !pass_busy;

  // Run the thinning passes
  ngb_thin_pass u_pass (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_start         (pass_start),
      .i_abort         (i_abort),
      .i_width         (i_config.width),
      .i_height        (i_config.height),
      .i_max_iterations(i_config.thin_max_iterations),
      .o_read          (pass_read),
      .o_read_bank     (pass_read_bank),
      .o_read_address  (pass_read_address),
      .i_read_data     (bank_read_data),
      .o_write         (pass_write),
      .o_write_bank    (pass_write_bank),
      .o_write_address (pass_write_address),
      .o_write_data    (pass_write_data),
      .o_busy          (pass_busy),
      .o_done          (pass_done),
      .o_iterations    (o_iterations),
      .o_converged     (o_converged),
      .o_bin_valid     (o_bin_valid),
      .o_bin_data      (o_bin_data),
      .i_bin_ready     (i_bin_ready),
      .o_skel_valid    (o_skel_valid),
      .o_skel_data     (o_skel_data),
      .i_skel_ready    (i_skel_ready)
  );

  // Route each bank to its user
  always_comb begin
    for (int bank = 0; bank < THIN_BANKS; bank++) begin
      pack_request[bank] = pack_write && (pack_write_bank == BANK_WIDTH'(bank));
      read_request[bank] = pass_read && (pass_read_bank == BANK_WIDTH'(bank));
      write_request[bank] = pack_request[bank] ||
          (pass_write && (pass_write_bank == BANK_WIDTH'(bank)));
      // Keep the banks idle in reset, when the flops behind the requests are not yet set
      bank_enable[bank] = i_rst_n && (read_request[bank] || write_request[bank]);
      if (pack_request[bank]) begin
        bank_address[bank]    = pack_write_address;
        bank_write_data[bank] = pack_write_data;
      end else if (write_request[bank]) begin
        bank_address[bank]    = pass_write_address;
        bank_write_data[bank] = pass_write_data;
      end else begin
        bank_address[bank]    = pass_read_address;
        bank_write_data[bank] = pass_write_data;
      end
    end
  end

  // Store, one bank per row parity
  for (genvar bank = 0; bank < THIN_BANKS; bank++) begin : g_bank
    ngb_sram_sp #(
        .DEPTH(THIN_BANK_DEPTH),
        .WIDTH(THIN_WORD_WIDTH)
    ) u_sram (
        .i_clk(i_clk),
        .i_enable(bank_enable[bank]),
        .i_write(write_request[bank]),
        .i_addr(bank_address[bank]),
        .i_wdata(bank_write_data[bank]),
        .i_wmask('1),
        .o_rdata(bank_read_data[bank])
    );
  end

  // Flag a bank that is read and written in one cycle
  assign bank_conflict  = (read_request & write_request) != '0;

  assign o_busy         = start_pending_r || pass_busy;
  assign o_status_valid = pass_done;

  // Configuration fields the unit does not read
  logic unused_config;
  assign unused_config = ^{i_config.thin, i_config.bin_base, i_config.skel_base, i_config.quad,
                           i_config.blend, i_config.variance_threshold,
                           i_config.coherence_threshold, i_config.target_deviation,
                           i_config.default_frequency, i_config.output_shift,
                           i_config.output_offset, i_config.fill_value, i_config.odd_shift,
                           i_config.frame_base, i_config.image_base, i_config.map_base,
                           i_config.odd_base};

`ifndef SYNTHESIS
  // Bank conflict: no cycle reads and writes the same bank
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bank_conflict)
  else $error("ngb_thin: bank conflict, read and write on one bank in one cycle");

  // Check the binarizer and the pass engine never write together
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(pack_write && pass_write))
  else $error("ngb_thin: binarizer and pass engine write together");

  // Check writes to the store only in pass 3 and pass 4
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (pack_write |-> pass3_r) and (pass_write |-> (o_busy && !pass3_r)))
  else $error("ngb_thin: store written outside pass 3 and pass 4");

  // Check store addresses in range
  for (genvar bank = 0; bank < THIN_BANKS; bank++) begin : g_check_bank
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     bank_enable[bank] |-> 32'(bank_address[bank]) < THIN_BANK_DEPTH)
    else $error("ngb_thin: bank %0d address %0d out of range", bank, bank_address[bank]);
  end

  // Check both streams hold valid and data until ready, an abort only empties them
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_bin_valid && !i_bin_ready && !i_abort) |=> (o_bin_valid && $stable(
      o_bin_data
  )))
  else $error("ngb_thin: binary image word changed before ready");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (o_skel_valid && !i_skel_ready && !i_abort) |=> (o_skel_valid && $stable(
      o_skel_data
  )))
  else $error("ngb_thin: skeleton word changed before ready");

  // Check idle outputs
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   !o_busy |-> (!o_bin_valid && !o_skel_valid && !o_status_valid && !pass_write))
  else $error("ngb_thin: output active while idle");

  // Check busy falls one cycle after an abort
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |=> !o_busy)
  else $error("ngb_thin: busy after abort");
`endif

endmodule
