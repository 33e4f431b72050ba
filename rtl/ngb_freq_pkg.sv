// Ridge frequency types
package ngb_freq_pkg;

  import ngb_pkg::*;

  // Signature
  localparam int SIGNATURE_LENGTH = 32;
  localparam int SIGNATURE_INDEX_WIDTH = 5;
  localparam int SIGNATURE_WIDTH = 12;
  localparam int SMOOTH_WIDTH = SIGNATURE_WIDTH + 2;
  localparam int PEAK_FIRST = 2;
  localparam int PEAK_LAST = 29;
  localparam int PEAK_COUNT_WIDTH = 4;
  localparam int SPAN_WIDTH = 5;

  // Sample walk over the 32 x 16 grid
  localparam int COORD_WIDTH = 19;
  localparam int TRIG_WIDTH = 10;
  localparam int QUAD_WIDTH = 2;
  localparam int ROW_STEP_WIDTH = 4;

  typedef logic signed [COORD_WIDTH-1:0] coord_t;
  typedef logic signed [TRIG_WIDTH-1:0] trig_t;

  typedef struct packed {
    coord_t x;
    coord_t y;
  } point_t;

  // C[k] and S[k] of the orientation bins
  localparam trig_t COS_TABLE[16] = '{
      10'sd256,
      10'sd251,
      10'sd237,
      10'sd213,
      10'sd181,
      10'sd142,
      10'sd98,
      10'sd50,
      10'sd0,
      -10'sd50,
      -10'sd98,
      -10'sd142,
      -10'sd181,
      -10'sd213,
      -10'sd237,
      -10'sd251
  };
  localparam trig_t SIN_TABLE[16] = '{
      10'sd0,
      10'sd50,
      10'sd98,
      10'sd142,
      10'sd181,
      10'sd213,
      10'sd237,
      10'sd251,
      10'sd256,
      10'sd251,
      10'sd237,
      10'sd213,
      10'sd181,
      10'sd142,
      10'sd98,
      10'sd50
  };

  // Gather tag, lane m adds to entry base + 4m, or all to base when along
  typedef struct packed {
    logic [BLOCK_Y_WIDTH-1:0]         block_row;
    logic [BLOCK_X_WIDTH-1:0]         block_col;
    logic                             last;
    logic                             along;
    logic [SIGNATURE_INDEX_WIDTH-1:0] base;
  } gather_tag_t;

  // Result of one block
  typedef struct packed {
    logic [BLOCK_Y_WIDTH-1:0]  block_row;
    logic [BLOCK_X_WIDTH-1:0]  block_col;
    logic                      ok;
    logic [FREQ_BIN_WIDTH-1:0] bin;
  } block_result_t;

endpackage
