// Clock gate cell for Verilator

// Written from the statetable of sg13g2_lgcp_1 in the IHP Liberty. Yosys
// read_liberty does not model a statetable, and the PDK's Verilog model takes
// its inputs through the delayed signals of its specify block, which Verilator
// ignores.
module sg13g2_lgcp_1 (
    input  logic CLK,
    input  logic GATE,
    output logic GCLK
);

  logic gate_latched;

  // Hold enable while clock is high
  always_latch begin
    if (!CLK) begin
      gate_latched = GATE;
    end
  end

  assign GCLK = CLK & gate_latched;

endmodule
