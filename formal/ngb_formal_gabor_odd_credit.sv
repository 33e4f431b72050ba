// Gabor filter harness odd credits

// The Verilator testbenches of the Gabor order and tag harnesses play the
// write master's odd lane with this module. It counts the odd bytes of a job
// and, once 8 of them have arrived, returns their credit in a random third of
// the cycles, so that the return comes after a random delay.
module ngb_formal_gabor_odd_credit
  import ngb_pkg::*;
  import ngb_formal_random_pkg::*;
(
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_start,
    input  logic i_odd_valid,
    output logic o_odd_credit_return
);

  // Odd lane state
  int unsigned odd_bytes;
  int unsigned odd_credits_due;

  // Return 8 bytes of odd credit in a random share of the cycles once they have arrived
  always @(posedge i_clk) begin
    bit returning;
    returning = (odd_credits_due != 0) && (random_below(3) == 0);
    if (!i_rst_n || i_start) begin
      odd_bytes           <= 0;
      odd_credits_due     <= 0;
      o_odd_credit_return <= 1'b0;
    end else begin
      o_odd_credit_return <= returning;
      odd_credits_due <= odd_credits_due +
          ((i_odd_valid && (odd_bytes % CREDIT_RETURN_BYTES == CREDIT_RETURN_BYTES - 1)) ? 1 : 0) -
          (returning ? 1 : 0);
      if (i_odd_valid) begin
        odd_bytes <= odd_bytes + 1;
      end
    end
  end

endmodule
