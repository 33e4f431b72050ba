// Frame buffer
module ngb_fbuf
  import ngb_pkg::*;
(
    input  logic                                                       i_clk,
    input  logic                                                       i_rst_n,
    input  logic           [      SIZE_WIDTH-1:0]                      i_height,
    // Write port
    input  logic                                                       i_write_valid,
    input  logic           [       ROW_WIDTH-1:0]                      i_write_row,
    input  logic           [  COL_WORD_WIDTH-1:0]                      i_write_col_word,
    input  logic           [ FBUF_DATA_WIDTH-1:0]                      i_write_data,
    // Tile port
    input  logic                                                       i_tile_valid,
    input  tile_request_t                                              i_tile_request,
    output logic                                                       o_tile_valid,
    output logic           [      FBUF_BANKS-1:0][FBUF_DATA_WIDTH-1:0] o_tile_data,
    // Gather port
    input  logic                                                       i_gather_valid,
    input  gather_sample_t [  GATHER_SAMPLES-1:0]                      i_gather_samples,
    input  logic           [GATHER_TAG_WIDTH-1:0]                      i_gather_tag,
    output logic                                                       o_gather_ready,
    output logic                                                       o_gather_valid,
    output logic           [  GATHER_SAMPLES-1:0][    PIXEL_WIDTH-1:0] o_gather_pixels,
    output logic           [GATHER_TAG_WIDTH-1:0]                      o_gather_tag
);

  localparam int LANE_WIDTH = $clog2(PIXELS_PER_WORD);
  localparam int SIGNED_ROW_WIDTH = TILE_ROW_WIDTH + 1;

  typedef logic [FBUF_BANK_WIDTH-1:0] bank_t;
  typedef logic [FBUF_ADDR_WIDTH-1:0] address_t;
  typedef logic [FBUF_DATA_WIDTH-1:0] word_t;
  typedef logic [LANE_WIDTH-1:0] lane_t;
  typedef logic [ROW_WIDTH-1:0] row_t;
  typedef logic signed [SIGNED_ROW_WIDTH-1:0] signed_row_t;

  // Bank ports
  logic     [FBUF_BANKS-1:0] bank_enable;
  logic     [FBUF_BANKS-1:0] bank_write;
  address_t [FBUF_BANKS-1:0] bank_address;
  word_t    [FBUF_BANKS-1:0] bank_read_data;

  for (genvar bank = 0; bank < FBUF_BANKS; bank++) begin : g_bank
    ngb_sram_sp #(
        .DEPTH(FBUF_DEPTH),
        .WIDTH(FBUF_DATA_WIDTH)
    ) u_bank (
        .i_clk(i_clk),
        .i_enable(bank_enable[bank] && i_rst_n),
        .i_write(bank_write[bank]),
        .i_addr(bank_address[bank]),
        .i_wdata(i_write_data),
        .i_wmask({FBUF_DATA_WIDTH{1'b1}}),
        .o_rdata(bank_read_data[bank])
    );
  end

  // Clamp a signed row to the frame
  function automatic row_t clamp_row(input signed_row_t row, input signed_row_t limit);
    if (row < 0) begin
      return '0;
    end else if (row > limit) begin
      return row_t'(limit);
    end else begin
      return row_t'(row);
    end
  endfunction

  // Find rows of the tile
  signed_row_t                  last_row;
  signed_row_t                  tile_first;
  row_t                         tile_low;
  row_t                         tile_high;
  row_t        [FBUF_BANKS-1:0] tile_bank_row;
  logic        [FBUF_BANKS-1:0] tile_bank_read;
  bank_t       [FBUF_BANKS-1:0] tile_lane_bank;

  assign last_row   = signed_row_t'({1'b0, i_height}) - signed_row_t'(1);
  assign tile_first = signed_row_t'(i_tile_request.first_row);
  assign tile_low   = clamp_row(tile_first, last_row);
  assign tile_high  = clamp_row(tile_first + signed_row_t'(FBUF_BANKS - 1), last_row);

  always_comb begin
    for (int bank = 0; bank < FBUF_BANKS; bank++) begin
      bank_t offset;
      offset = bank_t'(bank) - tile_low[FBUF_BANK_WIDTH-1:0];
      tile_bank_row[bank] = tile_low + row_t'(offset);
      tile_bank_read[bank] = tile_bank_row[bank] <= tile_high;
    end
    for (int lane = 0; lane < FBUF_BANKS; lane++) begin
      tile_lane_bank[lane] = bank_t'(clamp_row(tile_first + signed_row_t'(lane), last_row));
    end
  end

  // Decode gather samples
  bank_t    [GATHER_SAMPLES-1:0] sample_bank;
  address_t [GATHER_SAMPLES-1:0] sample_address;
  lane_t    [GATHER_SAMPLES-1:0] sample_lane;

  always_comb begin
    for (int sample = 0; sample < GATHER_SAMPLES; sample ++) begin
      sample_bank[sample] = i_gather_samples[sample].row[FBUF_BANK_WIDTH-1:0];
      sample_address[sample] = {
        i_gather_samples[sample].row[ROW_WIDTH-1:FBUF_BANK_WIDTH],
        i_gather_samples[sample].col[COL_WIDTH-1:LANE_WIDTH]
      };
      sample_lane[sample] = i_gather_samples[sample].col[LANE_WIDTH-1:0];
    end
  end

  // Issue each sample whose bank leader reads the same word
  logic [GATHER_SAMPLES-1:0] served_r;
  logic [GATHER_SAMPLES-1:0] served_nxt;
  logic [GATHER_SAMPLES-1:0] pending;
  logic [GATHER_SAMPLES-1:0] issue;
  logic                      gather_accept;

  always_comb begin
    pending = ~served_r;
    for (int sample = 0; sample < GATHER_SAMPLES; sample ++) begin
      logic     leader_found;
      address_t leader_address;
      leader_found   = 1'b0;
      leader_address = sample_address[sample];
      for (int earlier = 0; earlier < sample; earlier++) begin
        if (!leader_found && pending[earlier] && sample_bank[earlier] == sample_bank[sample]) begin
          leader_found   = 1'b1;
          leader_address = sample_address[earlier];
        end
      end
      issue[sample] = pending[sample] && leader_address == sample_address[sample];
    end
  end

  assign o_gather_ready = (pending & ~issue) == '0;
  assign gather_accept  = i_gather_valid && o_gather_ready;

  // Forget served samples when the request leaves or drops
  always_comb begin
    if (!i_gather_valid || gather_accept) begin
      served_nxt = '0;
    end else begin
      served_nxt = served_r | issue;
    end
  end

  // Drive banks from the active port
  always_comb begin
    for (int bank = 0; bank < FBUF_BANKS; bank++) begin
      bank_enable[bank]  = 1'b0;
      bank_write[bank]   = 1'b0;
      bank_address[bank] = '0;
      if (i_write_valid) begin
        bank_enable[bank]  = i_write_row[FBUF_BANK_WIDTH-1:0] == bank_t'(bank);
        bank_write[bank]   = 1'b1;
        bank_address[bank] = {i_write_row[ROW_WIDTH-1:FBUF_BANK_WIDTH], i_write_col_word};
      end else if (i_tile_valid) begin
        bank_enable[bank] = tile_bank_read[bank];
        bank_address[bank] = {
          tile_bank_row[bank][ROW_WIDTH-1:FBUF_BANK_WIDTH], i_tile_request.col_word
        };
      end else if (i_gather_valid) begin
        for (int sample = GATHER_SAMPLES - 1; sample >= 0; sample --) begin
          if (issue[sample] && sample_bank[sample] == bank_t'(bank)) begin
            bank_enable[bank]  = 1'b1;
            bank_address[bank] = sample_address[sample];
          end
        end
      end
    end
  end

  // Register tile lane mapping
  logic                   tile_valid_r;
  bank_t [FBUF_BANKS-1:0] tile_lane_bank_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tile_valid_r <= 1'b0;
    end else begin
      tile_valid_r <= i_tile_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_tile_valid) begin
      tile_lane_bank_r <= tile_lane_bank;
    end
  end

  // Map banks back to lanes
  always_comb begin
    for (int lane = 0; lane < FBUF_BANKS; lane++) begin
      o_tile_data[lane] = bank_read_data[tile_lane_bank_r[lane]];
    end
  end

  assign o_tile_valid = tile_valid_r;

  // Register gather reads
  logic  [  GATHER_SAMPLES-1:0] read_r;
  bank_t [  GATHER_SAMPLES-1:0] read_bank_r;
  lane_t [  GATHER_SAMPLES-1:0] read_lane_r;
  logic                         read_last_r;
  logic  [GATHER_TAG_WIDTH-1:0] read_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      served_r    <= '0;
      read_r      <= '0;
      read_last_r <= 1'b0;
    end else begin
      served_r    <= served_nxt;
      read_r      <= i_gather_valid ? issue : '0;
      read_last_r <= gather_accept;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_gather_valid) begin
      read_bank_r <= sample_bank;
      read_lane_r <= sample_lane;
      read_tag_r  <= i_gather_tag;
    end
  end

  // Collect pixels over the read cycles of a request
  logic [GATHER_SAMPLES-1:0][PIXEL_WIDTH-1:0] held_pixels_r;
  logic [GATHER_SAMPLES-1:0][PIXEL_WIDTH-1:0] read_pixels;

  always_comb begin
    for (int sample = 0; sample < GATHER_SAMPLES; sample ++) begin
      word_t word;
      word = bank_read_data[read_bank_r[sample]];
      read_pixels[sample] = read_r[sample] ? word[read_lane_r[sample]*PIXEL_WIDTH+:PIXEL_WIDTH] :
          held_pixels_r[sample];
    end
  end

  always_ff @(posedge i_clk) begin
    held_pixels_r <= read_pixels;
  end

  // Register gather response
  logic                                         gather_valid_r;
  logic [  GATHER_SAMPLES-1:0][PIXEL_WIDTH-1:0] gather_pixels_r;
  logic [GATHER_TAG_WIDTH-1:0]                  gather_tag_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gather_valid_r <= 1'b0;
    end else begin
      gather_valid_r <= read_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_last_r) begin
      gather_pixels_r <= read_pixels;
      gather_tag_r    <= read_tag_r;
    end
  end

  assign o_gather_valid  = gather_valid_r;
  assign o_gather_pixels = gather_pixels_r;
  assign o_gather_tag    = gather_tag_r;

`ifndef SYNTHESIS
  // Count gather requests in flight
  int unsigned gather_in_flight_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      gather_in_flight_r <= 0;
    end else begin
      gather_in_flight_r <= gather_in_flight_r + 32'(gather_accept) - 32'(o_gather_valid);
    end
  end

  // Check one port per cycle
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {i_write_valid, i_tile_valid, i_gather_valid}
  ))
  else $error("ngb_fbuf: two ports active in one cycle");

  // Check gather request held while waiting
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_gather_valid && !o_gather_ready ##1 i_gather_valid
                   |-> $stable(
      i_gather_samples
  ) && $stable(
      i_gather_tag
  ))
  else $error("ngb_fbuf: gather request changed while waiting");

  // Check responses match accepted requests
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_gather_valid |-> gather_in_flight_r > 0)
  else $error("ngb_fbuf: gather response without request");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) gather_in_flight_r <= 2)
  else $error("ngb_fbuf: gather response lost");

  // Check each bank reads one word per cycle
  logic bank_clash;

  always_comb begin
    bank_clash = 1'b0;
    for (int first = 0; first < GATHER_SAMPLES; first++) begin
      for (int second = first + 1; second < GATHER_SAMPLES; second++) begin
        if (i_gather_valid && issue[first] && issue[second] &&
            sample_bank[first] == sample_bank[second] &&
            sample_address[first] != sample_address[second]) begin
          bank_clash = 1'b1;
        end
      end
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !bank_clash)
  else $error("ngb_fbuf: bank read twice in one cycle");

  // Check progress on every gather cycle
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_gather_valid |-> issue != '0)
  else $error("ngb_fbuf: gather cycle without a read");

  // Check gather samples inside the frame
  for (genvar sample = 0; sample < GATHER_SAMPLES; sample ++) begin : g_sample_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_gather_valid |-> i_gather_samples[sample].row < i_height)
    else $error("ngb_fbuf: gather row outside the frame");
  end
`endif

endmodule
