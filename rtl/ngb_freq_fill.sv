// Frequency map and fill-in
module ngb_freq_fill
  import ngb_pkg::*;
  import ngb_freq_pkg::*;
(
    input  logic                               i_clk,
    input  logic                               i_rst_n,
    input  logic                               i_clear,
    input  logic          [    SIZE_WIDTH-1:0] i_height,
    input  logic          [FREQ_BIN_WIDTH-1:0] i_default_bin,
    // Foreground bits from the scan
    input  logic                               i_foreground_valid,
    input  logic          [ BLOCK_Y_WIDTH-1:0] i_foreground_row,
    input  logic          [ BLOCK_X_WIDTH-1:0] i_foreground_col,
    input  logic                               i_foreground,
    // Pass 2 results
    input  logic                               i_result_valid,
    input  block_result_t                      i_result,
    // Fill-in iterations
    input  logic                               i_iterate,
    output logic                               o_iterate_done,
    // Final bin of one block
    input  logic          [ BLOCK_Y_WIDTH-1:0] i_read_row,
    input  logic          [ BLOCK_X_WIDTH-1:0] i_read_col,
    output logic          [FREQ_BIN_WIDTH-1:0] o_read_bin
);

  localparam int ITERATIONS = 4;
  localparam int ITERATION_WIDTH = 2;
  localparam int NEIGHBOUR_COUNT_WIDTH = 4;
  localparam int NEIGHBOUR_SUM_WIDTH = 6;
  localparam int ROUND_WIDTH = NEIGHBOUR_SUM_WIDTH + 2;
  localparam int BIN_COUNT = 1 << FREQ_BIN_WIDTH;
  localparam int BLOCK_SHIFT = $clog2(BLOCK_SIZE);

  typedef struct packed {
    logic                      foreground;
    logic                      valid;
    logic [FREQ_BIN_WIDTH-1:0] bin;
  } cell_t;

  typedef cell_t [MAX_BLOCKS_X-1:0] map_row_t;

  // Map of the frame in flops, one shift-register stage per block row
  map_row_t [   MAX_BLOCKS_Y-1:0] map_r;

  // Iteration state
  logic                           running_r;
  logic     [ITERATION_WIDTH-1:0] iteration_r;
  logic     [  BLOCK_Y_WIDTH-1:0] row_r;
  logic                           done_r;
  logic     [  BLOCK_Y_WIDTH-1:0] last_row;
  logic                           iteration_end;
  logic                           prime;

  assign last_row = i_height[SIZE_WIDTH-1:BLOCK_SHIFT] - 1'b1;

  // Ignore pixel bits of the height
  logic unused_height;
  assign unused_height = ^i_height[BLOCK_SHIFT-1:0];

  assign iteration_end = running_r && row_r == last_row;
  assign prime = i_iterate || (iteration_end && iteration_r != ITERATION_WIDTH'(ITERATIONS - 1));

  // Mark the rows of the frame and the rows from its last row on
  logic [MAX_BLOCKS_Y-1:0] row_in_frame;
  logic [MAX_BLOCKS_Y-1:0] row_from_last;

  always_comb begin
    for (int row = 0; row < MAX_BLOCKS_Y; row++) begin
      row_in_frame[row]  = BLOCK_Y_WIDTH'(row) <= last_row;
      row_from_last[row] = BLOCK_Y_WIDTH'(row) >= last_row;
    end
  end

  // The fill rotates the frame rows by one row per cycle, so map row 0 always
  // holds the row being updated and map row 1 the row below it. Only the row
  // above needs a copy, because its new value has already left for the tail.
  map_row_t above_r;
  map_row_t current_row;
  map_row_t below_row;

  assign current_row = map_r[0];
  assign below_row   = row_r == last_row ? '0 : map_r[1];

  always_ff @(posedge i_clk) begin
    if (prime) begin
      above_r <= '0;
    end else if (running_r) begin
      above_r <= current_row;
    end
  end

  // Round the neighbour mean without a divider
  function automatic logic [FREQ_BIN_WIDTH-1:0] rounded_mean(
      input logic [NEIGHBOUR_SUM_WIDTH-1:0] sum, input logic [NEIGHBOUR_COUNT_WIDTH-1:0] count);
    logic [FREQ_BIN_WIDTH-1:0] bin;
    bin = '0;
    for (int candidate = 1; candidate < BIN_COUNT; candidate++) begin
      if (ROUND_WIDTH'({sum, 1'b0}) >= ROUND_WIDTH'(2 * candidate - 1) * ROUND_WIDTH'(count)) begin
        bin = bin + 1'b1;
      end
    end
    return bin;
  endfunction

  // Update one row from the rows as they were at the start of the iteration
  map_row_t new_row;

  always_comb begin
    for (int col = 0; col < MAX_BLOCKS_X; col++) begin
      cell_t [7:0] neighbours;
      logic [NEIGHBOUR_COUNT_WIDTH-1:0] count;
      logic [NEIGHBOUR_SUM_WIDTH-1:0] sum;
      neighbours = '0;
      neighbours[0] = above_r[col];
      neighbours[1] = below_row[col];
      if (col > 0) begin
        neighbours[2] = above_r[col-1];
        neighbours[3] = current_row[col-1];
        neighbours[4] = below_row[col-1];
      end
      if (col < MAX_BLOCKS_X - 1) begin
        neighbours[5] = above_r[col+1];
        neighbours[6] = current_row[col+1];
        neighbours[7] = below_row[col+1];
      end
      count = '0;
      sum   = '0;
      for (int neighbour = 0; neighbour < 8; neighbour++) begin
        if (neighbours[neighbour].valid) begin
          count = count + 1'b1;
          sum   = sum + NEIGHBOUR_SUM_WIDTH'(neighbours[neighbour].bin);
        end
      end
      new_row[col] = current_row[col];
      if (current_row[col].foreground && !current_row[col].valid && count != 0) begin
        new_row[col].valid = 1'b1;
        new_row[col].bin   = rounded_mean(sum, count);
      end
    end
  end

  // Step rows and iterations
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      running_r   <= 1'b0;
      done_r      <= 1'b0;
      iteration_r <= '0;
      row_r       <= '0;
    end else begin
      done_r <= 1'b0;
      if (i_iterate) begin
        running_r   <= 1'b1;
        iteration_r <= '0;
        row_r       <= '0;
      end else if (iteration_end) begin
        row_r       <= '0;
        iteration_r <= iteration_r + 1'b1;
        if (!prime) begin
          running_r <= 1'b0;
          done_r    <= 1'b1;
        end
      end else if (running_r) begin
        row_r <= row_r + 1'b1;
      end
    end
  end

  assign o_iterate_done = done_r;

  // Follow the final-bin reads row by row
  logic                     reading_r;
  logic [BLOCK_Y_WIDTH-1:0] head_row_r;
  logic                     read_next_row;
  logic                     read_advance;

  assign read_next_row = i_read_row != head_row_r;
  assign read_advance  = reading_r && read_next_row;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      reading_r  <= 1'b0;
      head_row_r <= '0;
    end else begin
      if (iteration_end && !prime) begin
        reading_r <= 1'b1;
      end
      if (read_advance) begin
        head_row_r <= head_row_r + 1'b1;
      end
    end
  end

  // Feed the new row in at the last frame row
  logic     shift;
  map_row_t shift_source[MAX_BLOCKS_Y];

  assign shift = running_r || read_advance;

  always_comb begin
    shift_source[MAX_BLOCKS_Y-1] = new_row;
    for (int row = 0; row < MAX_BLOCKS_Y - 1; row++) begin
      shift_source[row] = row_from_last[row] ? new_row : map_r[row+1];
    end
  end

  // Decode the scan writes by row and column
  logic [MAX_BLOCKS_Y-1:0] foreground_row_hit;
  logic [MAX_BLOCKS_X-1:0] foreground_col_hit;
  logic [MAX_BLOCKS_Y-1:0] result_row_hit;
  logic [MAX_BLOCKS_X-1:0] result_col_hit;

  always_comb begin
    for (int row = 0; row < MAX_BLOCKS_Y; row++) begin
      foreground_row_hit[row] = i_foreground_valid && i_foreground_row == BLOCK_Y_WIDTH'(row);
      result_row_hit[row]     = i_result_valid && i_result.block_row == BLOCK_Y_WIDTH'(row);
    end
    for (int col = 0; col < MAX_BLOCKS_X; col++) begin
      foreground_col_hit[col] = i_foreground_col == BLOCK_X_WIDTH'(col);
      result_col_hit[col]     = i_result.block_col == BLOCK_X_WIDTH'(col);
    end
  end

  // Shift the frame rows or write the scan results
  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      map_r <= '0;
    end else begin
      for (int row = 0; row < MAX_BLOCKS_Y; row++) begin
        if (shift) begin
          if (row_in_frame[row]) begin
            map_r[row] <= shift_source[row];
          end
        end else begin
          for (int col = 0; col < MAX_BLOCKS_X; col++) begin
            if (foreground_row_hit[row] && foreground_col_hit[col]) begin
              map_r[row][col].foreground <= i_foreground;
            end
            if (result_row_hit[row] && result_col_hit[col]) begin
              map_r[row][col].valid <= i_result.ok;
              map_r[row][col].bin   <= i_result.bin;
            end
          end
        end
      end
    end
  end

  // Give the final bin of a block from the head row or the row after it
  map_row_t read_row;
  cell_t    read_cell;

  assign read_row  = read_next_row ? map_r[1] : map_r[0];
  assign read_cell = read_row[i_read_col];

  always_comb begin
    if (!read_cell.foreground) begin
      o_read_bin = '0;
    end else if (!read_cell.valid) begin
      o_read_bin = i_default_bin;
    end else begin
      o_read_bin = read_cell.bin;
    end
  end

`ifndef SYNTHESIS
  // Check results only for foreground blocks
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_result_valid |-> map_r[i_result.block_row][i_result.block_col].foreground)
  else $error("ngb_freq_fill: result for a background block");

  // Check no map writes while the rows rotate
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   running_r || reading_r |-> !i_foreground_valid && !i_result_valid)
  else $error("ngb_freq_fill: map write during the fill-in");

  // Check rows inside the map
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   running_r |-> 32'(row_r) < MAX_BLOCKS_Y)
  else $error("ngb_freq_fill: row outside the map");

  // Check one fill-in per clear, so that the rows start in place
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   i_iterate |-> !running_r && !reading_r)
  else $error("ngb_freq_fill: fill-in started twice");

  // Check reads that stay on the head row or step to the next
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   reading_r |-> i_read_row == head_row_r || i_read_row == head_row_r + 1'b1)
  else $error("ngb_freq_fill: read out of row order");
`endif

endmodule
