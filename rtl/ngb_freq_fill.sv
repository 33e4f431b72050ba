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

  // Map of the frame in flops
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

  // Hold three rows as they were at the start of the iteration
  map_row_t above_r;
  map_row_t current_r;
  map_row_t below_r;
  map_row_t ahead_row;

  assign iteration_end = running_r && row_r == last_row;
  assign prime = i_iterate || (iteration_end && iteration_r != ITERATION_WIDTH'(ITERATIONS - 1));

  // Read the row after the next one, which this iteration has not written yet
  always_comb begin
    logic [BLOCK_Y_WIDTH:0] ahead;
    ahead = {1'b0, row_r} + (BLOCK_Y_WIDTH + 1)'(2);
    ahead_row = '0;
    if (ahead <= {1'b0, last_row}) begin
      ahead_row = map_r[ahead[BLOCK_Y_WIDTH-1:0]];
    end
  end

  always_ff @(posedge i_clk) begin
    if (prime) begin
      above_r   <= '0;
      current_r <= map_r[0];
      below_r   <= map_r[1];
    end else if (running_r) begin
      above_r   <= current_r;
      current_r <= below_r;
      below_r   <= ahead_row;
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
      neighbours[1] = below_r[col];
      if (col > 0) begin
        neighbours[2] = above_r[col-1];
        neighbours[3] = current_r[col-1];
        neighbours[4] = below_r[col-1];
      end
      if (col < MAX_BLOCKS_X - 1) begin
        neighbours[5] = above_r[col+1];
        neighbours[6] = current_r[col+1];
        neighbours[7] = below_r[col+1];
      end
      count = '0;
      sum   = '0;
      for (int neighbour = 0; neighbour < 8; neighbour++) begin
        if (neighbours[neighbour].valid) begin
          count = count + 1'b1;
          sum   = sum + NEIGHBOUR_SUM_WIDTH'(neighbours[neighbour].bin);
        end
      end
      new_row[col] = current_r[col];
      if (current_r[col].foreground && !current_r[col].valid && count != 0) begin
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

  // Write the map
  always_ff @(posedge i_clk) begin
    if (i_clear) begin
      map_r <= '0;
    end else if (running_r) begin
      map_r[row_r] <= new_row;
    end else begin
      if (i_foreground_valid) begin
        map_r[i_foreground_row][i_foreground_col].foreground <= i_foreground;
      end
      if (i_result_valid) begin
        map_r[i_result.block_row][i_result.block_col].valid <= i_result.ok;
        map_r[i_result.block_row][i_result.block_col].bin   <= i_result.bin;
      end
    end
  end

  assign o_iterate_done = done_r;

  // Give the final bin of a block
  cell_t read_cell;

  always_comb begin
    read_cell = map_r[i_read_row][i_read_col];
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

  // Check no map writes while iterating
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   running_r |-> !i_foreground_valid && !i_result_valid)
  else $error("ngb_freq_fill: map write during the fill-in");

  // Check rows inside the map
  assert property (@(posedge i_clk) disable iff (!i_rst_n || i_clear)
                   running_r |-> 32'(row_r) < MAX_BLOCKS_Y)
  else $error("ngb_freq_fill: row outside the map");
`endif

endmodule
