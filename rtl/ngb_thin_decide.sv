// Thinning decision of one word
module ngb_thin_decide
  import ngb_pkg::*;
(
    input  logic                       i_subiteration,
    input  logic [THIN_WORD_WIDTH+1:0] i_above,
    input  logic [THIN_WORD_WIDTH+1:0] i_center,
    input  logic [THIN_WORD_WIDTH+1:0] i_below,
    output logic [THIN_WORD_WIDTH-1:0] o_remove
);

  localparam int NEIGHBOURS = 8;
  localparam int COUNT_WIDTH = 4;

  for (genvar k = 0; k < THIN_WORD_WIDTH; k++) begin : g_pixel
    // Neighbours P2 to P9, clockwise from north
    logic [NEIGHBOURS-1:0] neighbour;
    logic [NEIGHBOURS-1:0] rising;
    logic [COUNT_WIDTH-1:0] ridge_count;
    logic [COUNT_WIDTH-1:0] step_count;
    logic north;
    logic east;
    logic south;
    logic west;
    logic keep_first;
    logic keep_second;

    assign north = i_above[k+1];
    assign east = i_center[k+2];
    assign south = i_below[k+1];
    assign west = i_center[k];
    assign neighbour = {
      i_above[k], west, i_below[k], south, i_below[k+2], east, i_above[k+2], north
    };

    // Find 0 to 1 steps around the ring
    assign rising = neighbour & ~{neighbour[NEIGHBOURS-2:0], neighbour[NEIGHBOURS-1]};

    // Count ridge neighbours and steps
    always_comb begin
      ridge_count = '0;
      step_count  = '0;
      for (int index = 0; index < NEIGHBOURS; index++) begin
        ridge_count = ridge_count + COUNT_WIDTH'(neighbour[index]);
        step_count  = step_count + COUNT_WIDTH'(rising[index]);
      end
    end

    // Apply the subiteration's products
    assign keep_first = (north && east && south) || (east && south && west);
    assign keep_second = (north && east && west) || (north && south && west);

    assign o_remove[k] = i_center[k+1] && ridge_count >= COUNT_WIDTH'(2) &&
        ridge_count <= COUNT_WIDTH'(6) && step_count == COUNT_WIDTH'(1) &&
        !(i_subiteration ? keep_second : keep_first);
  end

endmodule
