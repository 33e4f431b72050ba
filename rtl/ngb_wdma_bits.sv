// Bit-image write buffer
module ngb_wdma_bits
  import ngb_pkg::*;
#(
    parameter int BUFFER_WORDS    = 32,
    parameter int MAX_BURST_BEATS = 16,
    parameter int BURST_WIDTH     = $clog2(MAX_BURST_BEATS + 1)
) (
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    input  logic                       i_busy,
    input  logic                       i_stopping,
    // Job fields, stable while busy
    input  logic                       i_thin,
    input  logic [     SIZE_WIDTH-1:0] i_width,
    input  logic [     SIZE_WIDTH-1:0] i_height,
    input  logic [ AXI_ADDR_WIDTH-1:0] i_bin_base,
    input  logic [ AXI_ADDR_WIDTH-1:0] i_skel_base,
    // Bit images from the thinning unit
    input  logic                       i_bin_valid,
    input  logic [THIN_WORD_WIDTH-1:0] i_bin_data,
    output logic                       o_bin_ready,
    input  logic                       i_skel_valid,
    input  logic [THIN_WORD_WIDTH-1:0] i_skel_data,
    output logic                       o_skel_ready,
    // Next burst
    output logic                       o_burst_ready,
    output logic [ AXI_ADDR_WIDTH-1:0] o_burst_address,
    output logic [    BURST_WIDTH-1:0] o_burst_beats,
    output logic                       o_plan_done,
    input  logic                       i_issue,
    // Write data
    input  logic                       i_beat_sent,
    output logic [ AXI_DATA_WIDTH-1:0] o_head
);

  localparam int BEAT_BYTES = AXI_DATA_WIDTH / 8;
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int PAGE_BEATS = 4096 / BEAT_BYTES;
  localparam int PAGE_WIDTH = $clog2(PAGE_BEATS + 1);
  localparam int WORD_SHIFT = $clog2(THIN_WORD_WIDTH);
  localparam int ROW_WORDS_WIDTH = $clog2(THIN_ROW_WORDS + 1);
  localparam int IMAGE_BEAT_WIDTH = $clog2(MAX_FRAME_HEIGHT * THIN_ROW_WORDS + 1);
  localparam int POINTER_WIDTH = $clog2(BUFFER_WORDS);
  localparam int COUNT_WIDTH = POINTER_WIDTH + 1;
  // Each read pointer is kept in one copy per slice of the beat
  localparam int READ_SLICES = 4;
  localparam int SLICE_WIDTH = AXI_DATA_WIDTH / READ_SLICES;

  typedef logic [IMAGE_BEAT_WIDTH-1:0] image_beats_t;
  typedef logic [POINTER_WIDTH-1:0] pointer_t;
  typedef logic [COUNT_WIDTH-1:0] count_t;

  // The binary image is written first, then the skeleton
  typedef enum logic {
    IMAGE_BINARY   = 1'b0,
    IMAGE_SKELETON = 1'b1
  } bit_image_e;

  // Buffer and input position
  logic         [ AXI_DATA_WIDTH-1:0] buffer_r           [BUFFER_WORDS];
  pointer_t                           write_pointer_r;
  pointer_t                           read_copies        [ READ_SLICES];
  count_t                             stored_words_r;
  count_t                             ready_words_r;
  bit_image_e                         input_image_r;
  image_beats_t                       input_words_left_r;
  logic                               input_done_r;
  // Burst planner
  bit_image_e                         plan_image_r;
  logic         [ AXI_ADDR_WIDTH-1:0] plan_address_r;
  image_beats_t                       plan_beats_left_r;
  logic                               plan_done_r;

  // Combinational signals
  logic         [ROW_WORDS_WIDTH-1:0] row_words;
  image_beats_t                       image_beats;
  logic                               accept;
  logic                               take;
  logic         [ AXI_DATA_WIDTH-1:0] take_data;
  logic         [     PAGE_WIDTH-1:0] page_beats;
  logic         [    BURST_WIDTH-1:0] burst_beats;

  // Size each image, ceil(W / 64) words a row
  assign row_words = ROW_WORDS_WIDTH'(i_width[SIZE_WIDTH-1:WORD_SHIFT]) +
      ROW_WORDS_WIDTH'(i_width[WORD_SHIFT-1:0] != '0);
  assign image_beats = IMAGE_BEAT_WIDTH'(i_height * row_words);

  // Take words of the stream in turn while there is room
  assign accept = i_busy && !i_stopping && !input_done_r && (32'(stored_words_r) != BUFFER_WORDS);
  assign o_bin_ready = accept && (input_image_r == IMAGE_BINARY);
  assign o_skel_ready = accept && (input_image_r == IMAGE_SKELETON);
  assign take = (o_bin_ready && i_bin_valid) || (o_skel_ready && i_skel_valid);
  assign take_data = (input_image_r == IMAGE_SKELETON) ? i_skel_data : i_bin_data;

  always_ff @(posedge i_clk) begin
    if (take) begin
      buffer_r[write_pointer_r] <= take_data;
    end
  end

  // Follow the image and word of the next input
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      input_image_r <= IMAGE_BINARY;
      input_done_r  <= 1'b1;
    end else if (!i_busy) begin
      input_image_r      <= IMAGE_BINARY;
      input_words_left_r <= image_beats;
      input_done_r       <= !i_thin;
    end else if (take) begin
      input_words_left_r <= input_words_left_r - 1'b1;
      if (input_words_left_r == IMAGE_BEAT_WIDTH'(1)) begin
        if (input_image_r == IMAGE_BINARY) begin
          input_image_r      <= IMAGE_SKELETON;
          input_words_left_r <= image_beats;
        end else begin
          input_done_r <= 1'b1;
        end
      end
    end
  end

  // Count stored words and words not yet given to a burst
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !i_busy) begin
      write_pointer_r <= '0;
      stored_words_r  <= '0;
      ready_words_r   <= '0;
    end else begin
      if (take) begin
        write_pointer_r <= write_pointer_r + 1'b1;
      end
      stored_words_r <= stored_words_r + count_t'(take) - count_t'(i_beat_sent);
      ready_words_r  <= ready_words_r + count_t'(take) - (i_issue ? count_t'(o_burst_beats) : '0);
    end
  end

  // Copy the read pointer, one flop set per slice of the beat
  // One pointer would drive the read mux of all 64 bits. The keep attribute stops synthesis
  // from merging the identical copies back.
  for (genvar slice = 0; slice < READ_SLICES; slice++) begin : g_read_slice
    pointer_t read_pointer_r;

    (* keep *)
    always_ff @(posedge i_clk) begin
      if (!i_rst_n || !i_busy) begin
        read_pointer_r <= '0;
      end else if (i_beat_sent) begin
        read_pointer_r <= read_pointer_r + 1'b1;
      end
    end

    assign read_copies[slice] = read_pointer_r;
    assign o_head[slice*SLICE_WIDTH+:SLICE_WIDTH] =
        buffer_r[read_pointer_r][slice*SLICE_WIDTH+:SLICE_WIDTH];
  end

  // Limit a burst by the 4 KB page, the burst size and the image end
  always_comb begin
    page_beats  = PAGE_WIDTH'(PAGE_BEATS) - PAGE_WIDTH'(plan_address_r[11:BEAT_SHIFT]);
    burst_beats = BURST_WIDTH'(MAX_BURST_BEATS);
    if (plan_beats_left_r < image_beats_t'(burst_beats)) begin
      burst_beats = BURST_WIDTH'(plan_beats_left_r);
    end
    if (page_beats < PAGE_WIDTH'(burst_beats)) begin
      burst_beats = BURST_WIDTH'(page_beats);
    end
  end

  assign o_burst_ready   = !plan_done_r && (ready_words_r >= count_t'(burst_beats));
  assign o_burst_address = plan_address_r;
  assign o_burst_beats   = burst_beats;
  assign o_plan_done     = plan_done_r;

  // Plan the binary image, then the skeleton
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plan_image_r <= IMAGE_BINARY;
      plan_done_r  <= 1'b1;
    end else if (!i_busy) begin
      plan_image_r      <= IMAGE_BINARY;
      plan_address_r    <= i_bin_base;
      plan_beats_left_r <= image_beats;
      plan_done_r       <= !i_thin;
    end else if (i_issue) begin
      plan_address_r    <= plan_address_r + (AXI_ADDR_WIDTH'(burst_beats) << BEAT_SHIFT);
      plan_beats_left_r <= plan_beats_left_r - image_beats_t'(burst_beats);
      if (plan_beats_left_r == image_beats_t'(burst_beats)) begin
        if (plan_image_r == IMAGE_BINARY) begin
          plan_image_r      <= IMAGE_SKELETON;
          plan_address_r    <= i_skel_base;
          plan_beats_left_r <= image_beats;
        end else begin
          plan_done_r <= 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Check every read pointer copy equals the first
  for (genvar slice = 1; slice < READ_SLICES; slice++) begin : g_check_read_copies
    assert property (@(posedge i_clk) disable iff (!i_rst_n) read_copies[slice] == read_copies[0])
    else $error("ngb_wdma_bits: read pointer copies disagree");
  end

  // Check the buffer never overflows or underflows
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   take |-> (32'(stored_words_r) < BUFFER_WORDS))
  else $error("ngb_wdma_bits: buffer overflow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_beat_sent |-> stored_words_r != '0)
  else $error("ngb_wdma_bits: buffer underflow");

  // Check words given to bursts are stored
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   ready_words_r <= stored_words_r && 32'(stored_words_r) <= BUFFER_WORDS)
  else $error("ngb_wdma_bits: buffer counts out of range");

  // Check a burst is issued only with all its beats buffered
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_issue |-> (o_burst_ready && ready_words_r >= count_t'(o_burst_beats)))
  else $error("ngb_wdma_bits: burst issued before its beats are buffered");

  // Check a planned burst stays inside its 4 KB page and is never empty
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_burst_ready |-> (o_burst_beats != '0 &&
                                      32'(o_burst_beats) <= MAX_BURST_BEATS &&
                                      32'(plan_address_r[11:BEAT_SHIFT]) + 32'(o_burst_beats) <=
                                      PAGE_BEATS))
  else $error("ngb_wdma_bits: burst empty, too long or across 4 KB");

  // Check the streams take turns and stop with the job
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_bin_ready && o_skel_ready))
  else $error("ngb_wdma_bits: ready on both streams");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_stopping || !i_busy) |-> (!o_bin_ready && !o_skel_ready))
  else $error("ngb_wdma_bits: ready while stopped or idle");

  // Check no word is taken or planned without thinning
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_busy && !i_thin) |-> (input_done_r && plan_done_r && stored_words_r == '0))
  else $error("ngb_wdma_bits: bit-image traffic without thinning");

  // Check the planner never runs ahead of the input
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_busy && !input_done_r) |-> !plan_done_r)
  else $error("ngb_wdma_bits: planning done before the last word");

  // Check the thinning unit holds a word until it is taken, unless the job stops
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_bin_valid && o_bin_ready == 1'b0 && i_busy && !i_stopping &&
                    input_image_r == IMAGE_BINARY && !input_done_r) |=>
                   (i_stopping || (i_bin_valid && $stable(
      i_bin_data
  ))))
  else $error("ngb_wdma_bits: binary word dropped before taken");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   (i_skel_valid && o_skel_ready == 1'b0 && i_busy && !i_stopping &&
                    input_image_r == IMAGE_SKELETON && !input_done_r) |=>
                   (i_stopping || (i_skel_valid && $stable(
      i_skel_data
  ))))
  else $error("ngb_wdma_bits: skeleton word dropped before taken");
`endif

endmodule
