// RAM abstraction for proofs

// The proofs read this file instead of the RAM model. It stores nothing and
// leaves its read data undriven, which the proof flow turns into a free value
// on every cycle. A property proved with it holds for every RAM content.
module ngb_sram_sp #(
    parameter int DEPTH = 512,
    parameter int WIDTH = 32,
    localparam int ADDR_WIDTH = $clog2(DEPTH)
) (
    input  logic                  i_clk,
    input  logic                  i_enable,
    input  logic                  i_write,
    input  logic [ADDR_WIDTH-1:0] i_addr,
    input  logic [     WIDTH-1:0] i_wdata,
    input  logic [     WIDTH-1:0] i_wmask,
    output logic [     WIDTH-1:0] o_rdata
);

  logic [WIDTH-1:0] free_rdata;

  assign o_rdata = free_rdata;

  // Inputs the abstraction does not read
  logic unused_inputs;
  assign unused_inputs = ^{i_clk, i_enable, i_write, i_addr, i_wdata, i_wmask};

endmodule
