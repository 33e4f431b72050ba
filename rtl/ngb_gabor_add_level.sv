// Pass 3 adder level
module ngb_gabor_add_level #(
    parameter  int COUNT = 2,
    parameter  int WIDTH = 8,
    localparam int SUMS  = (COUNT + 1) / 2
) (
    input  logic signed [COUNT-1:0][WIDTH-1:0] i_terms,
    output logic signed [ SUMS-1:0][  WIDTH:0] o_sums
);

  // Add neighbours in pairs, pass an odd last term
  for (genvar sum = 0; sum < SUMS; sum++) begin : g_sum
    if (2 * sum + 1 < COUNT) begin : g_pair
      assign o_sums[sum] = (WIDTH + 1)'($signed(
          i_terms[2*sum]
      )) + (WIDTH + 1)'($signed(
          i_terms[2*sum+1]
      ));
    end else begin : g_single
      assign o_sums[sum] = (WIDTH + 1)'($signed(i_terms[2*sum]));
    end
  end

endmodule
