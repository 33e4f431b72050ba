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
  localparam int ROTATE_LEVELS = FBUF_BANK_WIDTH;
  // The frame height is a multiple of the bank count, so row H - 1 always sits in the last bank.
  localparam int LAST_BANK = FBUF_BANKS - 1;

  typedef logic [FBUF_BANK_WIDTH-1:0] bank_t;
  typedef logic [FBUF_ADDR_WIDTH-1:0] address_t;
  typedef logic [FBUF_DATA_WIDTH-1:0] word_t;
  typedef logic [LANE_WIDTH-1:0] lane_t;
  typedef logic [ROW_WIDTH-1:0] row_t;
  typedef logic signed [SIGNED_ROW_WIDTH-1:0] signed_row_t;
  typedef logic [ROTATE_LEVELS-1:0] shift_t;
  typedef logic [FBUF_BANKS-1:0] lanes_t;
  typedef logic [PIXEL_WIDTH-1:0] pixel_t;
  typedef pixel_t [PIXELS_PER_WORD-1:0] word_pixels_t;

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
  shift_t                       tile_shift;
  lanes_t                       tile_top;
  lanes_t                       tile_bottom;

  assign last_row   = signed_row_t'({1'b0, i_height}) - signed_row_t'(1);
  assign tile_first = signed_row_t'(i_tile_request.first_row);
  assign tile_low   = clamp_row(tile_first, last_row);
  assign tile_high  = clamp_row(tile_first + signed_row_t'(FBUF_BANKS - 1), last_row);
  assign tile_shift = shift_t'(i_tile_request.first_row);

  // Each bank reads its row of the clamped span, so bank 0 reads row 0 whenever a lane lies above
  // the frame and the last bank reads row H - 1 whenever a lane lies below it.
  always_comb begin
    for (int bank = 0; bank < FBUF_BANKS; bank++) begin
      bank_t offset;
      offset = bank_t'(bank) - tile_low[FBUF_BANK_WIDTH-1:0];
      tile_bank_row[bank] = tile_low + row_t'(offset);
      tile_bank_read[bank] = tile_bank_row[bank] <= tile_high;
    end
  end

  // Mark lanes outside the frame
  always_comb begin
    for (int lane = 0; lane < FBUF_BANKS; lane++) begin
      signed_row_t lane_row;
      lane_row          = tile_first + signed_row_t'(lane);
      tile_top[lane]    = lane_row < 0;
      tile_bottom[lane] = lane_row > last_row;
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

  // Carry the rotation and edge masks with the read
  logic   tile_read_valid_r;
  shift_t tile_read_shift_r;
  lanes_t tile_read_top_r;
  lanes_t tile_read_bottom_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tile_read_valid_r <= 1'b0;
    end else begin
      tile_read_valid_r <= i_tile_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_tile_valid) begin
      tile_read_shift_r  <= tile_shift;
      tile_read_top_r    <= tile_top;
      tile_read_bottom_r <= tile_bottom;
    end
  end

  // Register the bank words of a tile read in the cycle the macros present them, so an access of
  // any port in that cycle cannot change them.
  logic                    tile_word_valid_r;
  word_t  [FBUF_BANKS-1:0] bank_word_r;
  shift_t                  tile_word_shift_r;
  lanes_t                  tile_word_top_r;
  lanes_t                  tile_word_bottom_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tile_word_valid_r <= 1'b0;
    end else begin
      tile_word_valid_r <= tile_read_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (tile_read_valid_r) begin
      bank_word_r        <= bank_read_data;
      tile_word_shift_r  <= tile_read_shift_r;
      tile_word_top_r    <= tile_read_top_r;
      tile_word_bottom_r <= tile_read_bottom_r;
    end
  end

  // Rotate lane i to bank (first row + i) mod 16, one 2:1 level per shift bit
  word_t [FBUF_BANKS-1:0] rotated_words;

  always_comb begin
    rotated_words = bank_word_r;
    for (int level = 0; level < ROTATE_LEVELS; level++) begin
      word_t [FBUF_BANKS-1:0] level_words;
      level_words = rotated_words;
      for (int lane = 0; lane < FBUF_BANKS; lane++) begin
        if (tile_word_shift_r[level]) begin
          rotated_words[lane] = level_words[bank_t'(lane+(1<<level))];
        end
      end
    end
  end

  // Replicate edge rows into lanes outside the frame
  always_comb begin
    for (int lane = 0; lane < FBUF_BANKS; lane++) begin
      if (tile_word_top_r[lane]) begin
        o_tile_data[lane] = bank_word_r[0];
      end else if (tile_word_bottom_r[lane]) begin
        o_tile_data[lane] = bank_word_r[LAST_BANK];
      end else begin
        o_tile_data[lane] = rotated_words[lane];
      end
    end
  end

  assign o_tile_valid = tile_word_valid_r;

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

  // Select each sample's pixel next to each bank
  pixel_t [FBUF_BANKS-1:0][GATHER_SAMPLES-1:0] bank_pixel;

  always_comb begin
    for (int bank = 0; bank < FBUF_BANKS; bank++) begin
      word_pixels_t word_pixels;
      word_pixels = word_pixels_t'(bank_read_data[bank]);
      for (int sample = 0; sample < GATHER_SAMPLES; sample ++) begin
        bank_pixel[bank][sample] = word_pixels[read_lane_r[sample]];
      end
    end
  end

  // Collect pixels over the read cycles of a request
  pixel_t [GATHER_SAMPLES-1:0] held_pixels_r;
  pixel_t [GATHER_SAMPLES-1:0] read_pixels;

  always_comb begin
    for (int sample = 0; sample < GATHER_SAMPLES; sample ++) begin
      read_pixels[sample] = read_r[sample] ? bank_pixel[read_bank_r[sample]][sample] :
          held_pixels_r[sample];
    end
  end

  always_ff @(posedge i_clk) begin
    held_pixels_r <= read_pixels;
  end

  // Register gather response
  logic                          gather_valid_r;
  pixel_t [  GATHER_SAMPLES-1:0] gather_pixels_r;
  logic   [GATHER_TAG_WIDTH-1:0] gather_tag_r;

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

  // Check tile response timing
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_tile_valid |-> ##TILE_LATENCY o_tile_valid)
  else $error("ngb_fbuf: tile response missing");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_tile_valid |-> $past(
      i_tile_valid, TILE_LATENCY
  ))
  else $error("ngb_fbuf: tile response without request");

  // Check frame height fits the edge bank
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_tile_valid |-> i_height[FBUF_BANK_WIDTH-1:0] == '0)
  else $error("ngb_fbuf: tile read with a height not a multiple of %0d", FBUF_BANKS);

  // Check edge banks read edge rows
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_tile_valid && tile_top != '0 |-> tile_bank_read[0] && tile_bank_row[0] == '0)
  else $error("ngb_fbuf: bank 0 does not read row 0 for a tile above the frame");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_tile_valid && tile_bottom != '0
                   |-> tile_bank_read[LAST_BANK] && tile_bank_row[LAST_BANK] == row_t'(last_row))
  else $error("ngb_fbuf: last bank does not read row H - 1 for a tile below the frame");

  // Check each lane inside the frame finds its row in the rotated bank
  logic [FBUF_BANKS-1:0] lane_row_read;

  always_comb begin
    for (int lane = 0; lane < FBUF_BANKS; lane++) begin
      signed_row_t lane_row;
      bank_t       lane_bank;
      lane_row = tile_first + signed_row_t'(lane);
      lane_bank = bank_t'(lane) + bank_t'(tile_shift);
      lane_row_read[lane] = tile_top[lane] || tile_bottom[lane] ||
          (tile_bank_read[lane_bank] && signed_row_t'(tile_bank_row[lane_bank]) == lane_row);
    end
  end

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_tile_valid |-> &lane_row_read)
  else $error("ngb_fbuf: tile lane row not read by its bank");

  // Check edge masks on every response
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_tile_valid |-> (tile_word_top_r & tile_word_bottom_r) == '0)
  else $error("ngb_fbuf: tile lane both above and below the frame");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_tile_valid |-> (tile_word_top_r & (tile_word_top_r + lanes_t'(1))) == '0)
  else $error("ngb_fbuf: tile top mask not a run from lane 0");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_tile_valid |-> (~tile_word_bottom_r & (~tile_word_bottom_r + lanes_t'(1))) == '0)
  else $error("ngb_fbuf: tile bottom mask not a run to the last lane");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_tile_valid |-> tile_word_top_r == $past(
      tile_top, TILE_LATENCY
  ) && tile_word_bottom_r == $past(
      tile_bottom, TILE_LATENCY
  ))
  else $error("ngb_fbuf: tile edge masks lost on the way");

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
