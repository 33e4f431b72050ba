// Binarizer and row packer of pass 3
module ngb_thin_pack
  import ngb_pkg::*;
(
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_start,
    input  logic                          i_abort,
    input  logic [        SIZE_WIDTH-1:0] i_width,
    input  logic [        SIZE_WIDTH-1:0] i_height,
    input  logic [       PIXEL_WIDTH-1:0] i_threshold,
    input  logic                          i_polarity,
    // Even byte lane
    input  logic                          i_pixel_valid,
    input  logic [       PIXEL_WIDTH-1:0] i_pixel,
    input  logic                          i_pixel_foreground,
    // Store writes
    output logic                          o_write,
    output logic [$clog2(THIN_BANKS)-1:0] o_write_bank,
    output logic [   THIN_ADDR_WIDTH-1:0] o_write_address,
    output logic [   THIN_WORD_WIDTH-1:0] o_write_data,
    output logic                          o_busy
);

  localparam int BANK_WIDTH = $clog2(THIN_BANKS);
  localparam int BIT_WIDTH = $clog2(THIN_WORD_WIDTH);
  localparam int STRIP_WIDTH = THIN_ADDR_WIDTH - THIN_WORD_INDEX_WIDTH;

  logic                       active_r;
  logic [      COL_WIDTH-1:0] col_r;
  logic [     BANK_WIDTH-1:0] row_r;
  logic [    STRIP_WIDTH-1:0] strip_r;
  logic [THIN_WORD_WIDTH-1:0] word_r          [THIN_BANKS];
  logic                       write_r;
  logic [     BANK_WIDTH-1:0] write_bank_r;
  logic [THIN_ADDR_WIDTH-1:0] write_address_r;
  logic [THIN_WORD_WIDTH-1:0] write_data_r;

  logic                       take;
  logic                       ridge;
  logic [THIN_WORD_WIDTH-1:0] word_nxt;
  logic                       row_end;
  logic                       word_end;
  logic                       frame_end;

  // Binarize the byte
  assign take = active_r && i_pixel_valid;
  assign ridge = i_pixel_foreground && (i_polarity ? (i_pixel > i_threshold) :
                                                     (i_pixel < i_threshold));

  // Add the bit to its row's word
  assign word_nxt = word_r[row_r] | (THIN_WORD_WIDTH'(ridge) << col_r[BIT_WIDTH-1:0]);
  assign row_end = (SIZE_WIDTH'(col_r) == i_width - 1'b1);
  assign word_end = row_end || (col_r[BIT_WIDTH-1:0] == '1);
  assign frame_end = row_end && (row_r == BANK_WIDTH'(THIN_BANKS - 1)) &&
      (SIZE_WIDTH'(strip_r) == SIZE_WIDTH'(i_height[SIZE_WIDTH-1:1] - 1'b1));

  // Follow column, row and strip of the next byte
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      active_r <= 1'b0;
      col_r    <= '0;
      row_r    <= '0;
      strip_r  <= '0;
    end else if (i_start) begin
      active_r <= 1'b1;
      col_r    <= '0;
      row_r    <= '0;
      strip_r  <= '0;
    end else if (take) begin
      row_r <= row_r + 1'b1;
      if (row_r == BANK_WIDTH'(THIN_BANKS - 1)) begin
        if (row_end) begin
          col_r   <= '0;
          strip_r <= strip_r + 1'b1;
        end else begin
          col_r <= col_r + 1'b1;
        end
      end
      if (frame_end) begin
        active_r <= 1'b0;
      end
    end
  end

  // Collect bits, starting each word from zero so bits past the row end stay 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      for (int bank = 0; bank < THIN_BANKS; bank++) begin
        word_r[bank] <= '0;
      end
    end else if (take) begin
      word_r[row_r] <= word_end ? '0 : word_nxt;
    end
  end

  // Register a full word for the store
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      write_r <= 1'b0;
    end else begin
      write_r <= take && word_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (take && word_end) begin
      write_bank_r    <= row_r;
      write_address_r <= {strip_r, col_r[COL_WIDTH-1:BIT_WIDTH]};
      write_data_r    <= word_nxt;
    end
  end

  // Drop the queued word in the abort cycle
  assign o_write         = write_r && !i_abort;
  assign o_write_bank    = write_bank_r;
  assign o_write_address = write_address_r;
  assign o_write_data    = write_data_r;
  assign o_busy          = active_r || write_r;

  // Heights are even
  logic unused_height;
  assign unused_height = i_height[0];

`ifndef SYNTHESIS
  // Check the write address
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_write |-> 32'(o_write_address) < THIN_BANK_DEPTH)
  else $error("ngb_thin_pack: write address %0d out of range", o_write_address);

  // Check the column stays in the row
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   active_r |-> SIZE_WIDTH'(col_r) < i_width)
  else $error("ngb_thin_pack: column past the row end");

  // Check no start while a word is still queued
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !write_r)
  else $error("ngb_thin_pack: start while a word is queued");
`endif

endmodule
