// Single-port RAM model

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

  logic [WIDTH-1:0] memory_r[DEPTH];
  logic [WIDTH-1:0] rdata_r;

  // Write selected bits
  always_ff @(posedge i_clk) begin
    if (i_enable && i_write) begin
      memory_r[i_addr] <= (memory_r[i_addr] & ~i_wmask) | (i_wdata & i_wmask);
    end
  end

  // Read into output register
  always_ff @(posedge i_clk) begin
    if (i_enable && !i_write) begin
      rdata_r <= memory_r[i_addr];
    end
  end

  assign o_rdata = rdata_r;

`ifndef SYNTHESIS
  // Check access
  assert property (@(posedge i_clk) i_enable |-> 32'(i_addr) < DEPTH)
  else $error("ngb_sram_sp: address %0d out of range %0d", i_addr, DEPTH);

  assert property (@(posedge i_clk) i_enable |-> !$isunknown({i_write, i_addr}))
  else $error("ngb_sram_sp: unknown write or address while enabled");

  assert property (@(posedge i_clk) i_enable && i_write |-> !$isunknown(i_wmask))
  else $error("ngb_sram_sp: unknown write mask");
`endif

endmodule
