// Block mask dilation and erosion step
module ngb_morph
  import ngb_pkg::*;
(
    input  logic [MAX_BLOCKS_Y-1:0][MAX_BLOCKS_X-1:0] i_mask,
    input  logic [ BLOCK_Y_WIDTH:0]                   i_block_rows,
    input  logic [ BLOCK_X_WIDTH:0]                   i_block_cols,
    input  logic                                      i_erode,
    output logic [MAX_BLOCKS_Y-1:0][MAX_BLOCKS_X-1:0] o_mask
);

  // Blocks inside the frame
  logic [MAX_BLOCKS_Y-1:0] row_inside;
  logic [MAX_BLOCKS_X-1:0] col_inside;
  for (genvar r = 0; r < MAX_BLOCKS_Y; r++) begin : g_row_inside
    assign row_inside[r] = (BLOCK_Y_WIDTH + 1)'(r) < i_block_rows;
  end
  for (genvar c = 0; c < MAX_BLOCKS_X; c++) begin : g_col_inside
    assign col_inside[c] = (BLOCK_X_WIDTH + 1)'(c) < i_block_cols;
  end

  // Combine each 3 x 3 neighbourhood, blocks outside the frame take no part
  for (genvar r = 0; r < MAX_BLOCKS_Y; r++) begin : g_row
    for (genvar c = 0; c < MAX_BLOCKS_X; c++) begin : g_col
      always_comb begin
        logic any_set;
        logic all_set;
        any_set = 1'b0;
        all_set = 1'b1;
        for (int dr = -1; dr <= 1; dr++) begin
          for (int dc = -1; dc <= 1; dc++) begin
            if (r + dr >= 0 && r + dr < MAX_BLOCKS_Y && c + dc >= 0 && c + dc < MAX_BLOCKS_X) begin
              if (row_inside[r+dr] && col_inside[c+dc]) begin
                any_set = any_set | i_mask[r+dr][c+dc];
                all_set = all_set & i_mask[r+dr][c+dc];
              end
            end
          end
        end
        o_mask[r][c] = row_inside[r] & col_inside[c] & (i_erode ? all_set : any_set);
      end
    end
  end

endmodule
