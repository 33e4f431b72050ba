// Frequency sequencer
module ngb_freq_sequencer
  import ngb_pkg::*;
(
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_start,
    input  logic                                 i_abort,
    input  logic          [      SIZE_WIDTH-1:0] i_width,
    input  logic          [      SIZE_WIDTH-1:0] i_height,
    output logic                                 o_busy,
    output logic                                 o_fill_in,
    output logic                                 o_clear,
    // Next foreground block
    output logic                                 o_block_valid,
    output logic          [   BLOCK_Y_WIDTH-1:0] o_block_row,
    output logic          [   BLOCK_X_WIDTH-1:0] o_block_col,
    output logic          [ORIENT_BIN_WIDTH-1:0] o_block_bin,
    input  logic                                 i_block_ready,
    input  logic                                 i_walk_idle,
    // Gather requests and responses
    input  logic                                 i_gather_request_valid,
    input  logic                                 i_gather_request_ready,
    input  logic                                 i_gather_response_valid,
    output logic                                 o_response_valid,
    input  logic                                 i_peaks_idle,
    // Foreground bits of the scan
    output logic                                 o_foreground_valid,
    output logic          [   BLOCK_Y_WIDTH-1:0] o_foreground_row,
    output logic          [   BLOCK_X_WIDTH-1:0] o_foreground_col,
    output logic                                 o_foreground,
    // Fill-in and final bins
    output logic                                 o_iterate,
    input  logic                                 i_iterate_done,
    output logic          [   BLOCK_Y_WIDTH-1:0] o_read_row,
    output logic          [   BLOCK_X_WIDTH-1:0] o_read_col,
    input  logic          [  FREQ_BIN_WIDTH-1:0] i_read_bin,
    // Block map
    output logic                                 o_bmap_valid,
    output bmap_request_t                        o_bmap_request,
    input  logic                                 i_bmap_grant,
    input  logic                                 i_bmap_read_valid,
    input  logic          [    RECORD_WIDTH-1:0] i_bmap_read_data
);

  localparam int BLOCK_SHIFT = $clog2(BLOCK_SIZE);
  localparam int FREQUENCY_SHIFT = 4;
  localparam int IN_FLIGHT_WIDTH = 3;

  typedef enum logic [1:0] {
    STATE_IDLE,
    STATE_SCAN,
    STATE_ITERATE,
    STATE_WRITE
  } state_e;

  typedef struct packed {
    logic [BLOCK_INDEX_WIDTH-1:0] index;
    logic [BLOCK_Y_WIDTH-1:0]     row;
    logic [BLOCK_X_WIDTH-1:0]     col;
  } block_position_t;

  // Frame size in blocks
  logic [BLOCK_X_WIDTH-1:0] last_block_col;
  logic [BLOCK_Y_WIDTH-1:0] last_block_row;
  logic                     clear;

  assign last_block_col = BLOCK_X_WIDTH'(i_width[SIZE_WIDTH-1:BLOCK_SHIFT] - 1'b1);
  assign last_block_row = i_height[SIZE_WIDTH-1:BLOCK_SHIFT] - 1'b1;
  assign clear          = i_start || i_abort;
  assign o_clear        = clear;

  // Step a raster position
  function automatic block_position_t next_position(input block_position_t position,
                                                    input logic [BLOCK_X_WIDTH-1:0] last_col);
    next_position.index = position.index + 1'b1;
    if (position.col == last_col) begin
      next_position.col = '0;
      next_position.row = position.row + 1'b1;
    end else begin
      next_position.col = position.col + 1'b1;
      next_position.row = position.row;
    end
  endfunction

  function automatic logic is_last_position(
      input logic [BLOCK_Y_WIDTH-1:0] row, input logic [BLOCK_X_WIDTH-1:0] col,
      input logic [BLOCK_X_WIDTH-1:0] last_col, input logic [BLOCK_Y_WIDTH-1:0] last_row);
    return col == last_col && row == last_row;
  endfunction

  // Control state
  state_e state_r;
  logic   busy_r;
  logic   fill_in_r;
  logic   pass_done;
  logic   write_done;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      state_r   <= STATE_IDLE;
      busy_r    <= 1'b0;
      fill_in_r <= 1'b0;
    end else if (i_start) begin
      state_r   <= STATE_SCAN;
      busy_r    <= 1'b1;
      fill_in_r <= 1'b0;
    end else begin
      case (state_r)
        STATE_SCAN: begin
          if (pass_done) begin
            state_r   <= STATE_ITERATE;
            fill_in_r <= 1'b1;
          end
        end
        STATE_ITERATE: begin
          if (i_iterate_done) begin
            state_r <= STATE_WRITE;
          end
        end
        STATE_WRITE: begin
          if (write_done) begin
            state_r   <= STATE_IDLE;
            busy_r    <= 1'b0;
            fill_in_r <= 1'b0;
          end
        end
        default: begin
          state_r <= STATE_IDLE;
        end
      endcase
    end
  end

  assign o_busy    = busy_r;
  assign o_fill_in = fill_in_r;

  // Scan the records for foreground blocks
  logic                                   scan_more_r;
  block_position_t                        scan_next_r;
  logic                                   scan_request_r;
  block_position_t                        scan_request_position_r;
  logic                                   scan_in_flight_r;
  logic            [   BLOCK_Y_WIDTH-1:0] scan_in_flight_row_r;
  logic            [   BLOCK_X_WIDTH-1:0] scan_in_flight_col_r;
  logic                                   found_valid_r;
  logic            [   BLOCK_Y_WIDTH-1:0] found_row_r;
  logic            [   BLOCK_X_WIDTH-1:0] found_col_r;
  logic            [ORIENT_BIN_WIDTH-1:0] found_bin_r;
  block_record_t                          record;
  logic                                   record_valid;
  logic                                   scan_issue;
  logic                                   scan_granted;

  assign record = block_record_t'(i_bmap_read_data);
  assign record_valid = scan_in_flight_r && i_bmap_read_valid;
  assign scan_granted = scan_request_r && i_bmap_grant;
  assign scan_issue   = state_r == STATE_SCAN && scan_more_r && !scan_request_r &&
      !found_valid_r && (!scan_in_flight_r || (record_valid && !record.foreground));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_abort) begin
      scan_more_r      <= 1'b0;
      scan_request_r   <= 1'b0;
      scan_in_flight_r <= 1'b0;
      found_valid_r    <= 1'b0;
    end else if (i_start) begin
      scan_more_r      <= 1'b1;
      scan_request_r   <= 1'b0;
      scan_in_flight_r <= 1'b0;
      found_valid_r    <= 1'b0;
    end else begin
      if (scan_issue) begin
        scan_request_r <= 1'b1;
        scan_more_r <= !is_last_position(
            scan_next_r.row, scan_next_r.col, last_block_col, last_block_row
        );
      end else if (scan_granted) begin
        scan_request_r <= 1'b0;
      end
      if (scan_granted) begin
        scan_in_flight_r <= 1'b1;
      end else if (record_valid) begin
        scan_in_flight_r <= 1'b0;
      end
      if (record_valid && record.foreground) begin
        found_valid_r <= 1'b1;
      end else if (i_block_ready) begin
        found_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      scan_next_r <= '0;
    end else if (scan_issue) begin
      scan_next_r             <= next_position(scan_next_r, last_block_col);
      scan_request_position_r <= scan_next_r;
    end
    if (scan_granted) begin
      scan_in_flight_row_r <= scan_request_position_r.row;
      scan_in_flight_col_r <= scan_request_position_r.col;
    end
    if (record_valid && record.foreground) begin
      found_row_r <= scan_in_flight_row_r;
      found_col_r <= scan_in_flight_col_r;
      found_bin_r <= record.orientation;
    end
  end

  assign o_block_valid      = found_valid_r;
  assign o_block_row        = found_row_r;
  assign o_block_col        = found_col_r;
  assign o_block_bin        = found_bin_r;
  assign o_foreground_valid = record_valid;
  assign o_foreground_row   = scan_in_flight_row_r;
  assign o_foreground_col   = scan_in_flight_col_r;
  assign o_foreground       = record.foreground;

  // Count gather requests in flight
  logic [IN_FLIGHT_WIDTH-1:0] gather_in_flight_r;
  logic                       gather_accept;
  logic                       response_valid;

  assign gather_accept    = i_gather_request_valid && i_gather_request_ready;
  assign response_valid   = i_gather_response_valid && state_r == STATE_SCAN;
  assign o_response_valid = response_valid;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      gather_in_flight_r <= '0;
    end else begin
      gather_in_flight_r <= gather_in_flight_r + IN_FLIGHT_WIDTH'(gather_accept) -
          IN_FLIGHT_WIDTH'(response_valid);
    end
  end

  assign pass_done = !scan_more_r && !scan_request_r && !scan_in_flight_r && !found_valid_r &&
      i_walk_idle && gather_in_flight_r == '0 && i_peaks_idle;
  assign o_iterate = state_r == STATE_SCAN && pass_done;

  // Write final bins of every block
  logic                                    write_more_r;
  block_position_t                         write_next_r;
  logic                                    write_request_r;
  logic            [BLOCK_INDEX_WIDTH-1:0] write_index_r;
  logic            [   FREQ_BIN_WIDTH-1:0] write_bin_r;
  logic                                    write_load;

  assign write_load = write_more_r && (!write_request_r || i_bmap_grant);
  assign write_done = !write_more_r && write_request_r && i_bmap_grant;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || clear) begin
      write_more_r    <= 1'b0;
      write_request_r <= 1'b0;
    end else if (state_r == STATE_ITERATE && i_iterate_done) begin
      write_more_r <= 1'b1;
    end else if (write_load) begin
      write_request_r <= 1'b1;
      write_more_r <= !is_last_position(
          write_next_r.row, write_next_r.col, last_block_col, last_block_row
      );
    end else if (write_request_r && i_bmap_grant) begin
      write_request_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      write_next_r <= '0;
    end else if (write_load) begin
      write_next_r  <= next_position(write_next_r, last_block_col);
      write_index_r <= write_next_r.index;
      write_bin_r   <= i_read_bin;
    end
  end

  assign o_read_row = write_next_r.row;
  assign o_read_col = write_next_r.col;

  // Drive the block-map request
  always_comb begin
    o_bmap_request = '0;
    if (write_request_r) begin
      o_bmap_request.write      = 1'b1;
      o_bmap_request.address    = write_index_r;
      o_bmap_request.write_data = RECORD_WIDTH'(write_bin_r) << FREQUENCY_SHIFT;
      o_bmap_request.write_mask = MASK_FREQUENCY;
    end else begin
      o_bmap_request.address = scan_request_position_r.index;
    end
  end

  assign o_bmap_valid = scan_request_r || write_request_r;

  // Ignore the size and record fields this unit does not use
  logic unused_inputs;
  assign unused_inputs = ^{
    i_width[BLOCK_SHIFT-1:0],
    i_height[BLOCK_SHIFT-1:0],
    record.gain,
    record.mean,
    record.coherence,
    record.frequency
  };

`ifndef SYNTHESIS
  // Check block-map request held until granted
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_abort)
                   o_bmap_valid && !i_bmap_grant |=> o_bmap_valid && $stable(
      o_bmap_request
  ))
  else $error("ngb_freq_sequencer: block-map request changed before the grant");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(scan_request_r && write_request_r))
  else $error("ngb_freq_sequencer: scan and write requests together");

  // Check read data only for an issued read
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_bmap_read_valid && busy_r |-> scan_in_flight_r)
  else $error("ngb_freq_sequencer: block-map read data without a read");

  // Check gather responses in order and counted
  assert property (@(posedge i_clk) disable iff (!i_rst_n || clear)
                   response_valid |-> gather_in_flight_r != '0)
  else $error("ngb_freq_sequencer: gather response without request");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) gather_in_flight_r != '1)
  else $error("ngb_freq_sequencer: gather requests in flight overflow");

  // Check abort reaches idle in time
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_abort |=> !busy_r)
  else $error("ngb_freq_sequencer: busy after abort");
`endif

endmodule
