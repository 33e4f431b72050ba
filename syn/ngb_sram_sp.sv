// Single-port RAM on IHP macros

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

  localparam int MACRO_WIDTH = 64;

  logic write_enable;
  logic read_enable;

  // Decode access
  assign write_enable = i_enable & i_write;
  assign read_enable  = i_enable & ~i_write;

  // Select macro by shape
  if (DEPTH == 800 && WIDTH == 64) begin : g_1024x64
    // Tie delay select high as the datasheet recommends
    RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
        .A_CLK      (i_clk),
        .A_MEN      (i_enable),
        .A_WEN      (write_enable),
        .A_REN      (read_enable),
        .A_ADDR     (i_addr),
        .A_DIN      (i_wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (o_rdata),
        .A_BM       (i_wmask),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else if (DEPTH == 800 && WIDTH == 2 * MACRO_WIDTH) begin : g_2x1024x64
    for (genvar slice = 0; slice < 2; slice++) begin : g_slice
      RM_IHPSG13_1P_1024x64_c2_bm_bist u_macro (
          .A_CLK      (i_clk),
          .A_MEN      (i_enable),
          .A_WEN      (write_enable),
          .A_REN      (read_enable),
          .A_ADDR     (i_addr),
          .A_DIN      (i_wdata[slice*MACRO_WIDTH+:MACRO_WIDTH]),
          .A_DLY      (1'b1),
          .A_DOUT     (o_rdata[slice*MACRO_WIDTH+:MACRO_WIDTH]),
          .A_BM       (i_wmask[slice*MACRO_WIDTH+:MACRO_WIDTH]),
          .A_BIST_CLK (1'b0),
          .A_BIST_EN  (1'b0),
          .A_BIST_MEN (1'b0),
          .A_BIST_WEN (1'b0),
          .A_BIST_REN (1'b0),
          .A_BIST_ADDR('0),
          .A_BIST_DIN ('0),
          .A_BIST_BM  ('0)
      );
    end
  end else if (DEPTH == 400 && WIDTH == 32) begin : g_512x32
    RM_IHPSG13_1P_512x32_c2_bm_bist u_macro (
        .A_CLK      (i_clk),
        .A_MEN      (i_enable),
        .A_WEN      (write_enable),
        .A_REN      (read_enable),
        .A_ADDR     (i_addr),
        .A_DIN      (i_wdata),
        .A_DLY      (1'b1),
        .A_DOUT     (o_rdata),
        .A_BM       (i_wmask),
        .A_BIST_CLK (1'b0),
        .A_BIST_EN  (1'b0),
        .A_BIST_MEN (1'b0),
        .A_BIST_WEN (1'b0),
        .A_BIST_REN (1'b0),
        .A_BIST_ADDR('0),
        .A_BIST_DIN ('0),
        .A_BIST_BM  ('0)
    );
  end else begin : g_unsupported
    $error("ngb_sram_sp: no macro for DEPTH %0d WIDTH %0d", DEPTH, WIDTH);
  end

endmodule
