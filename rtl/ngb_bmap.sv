// Block map store
module ngb_bmap
  import ngb_pkg::*;
(
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  phase_e                           i_phase,
    input  logic          [BMAP_CLIENTS-1:0] i_valid,
    input  bmap_request_t [BMAP_CLIENTS-1:0] i_request,
    output logic          [BMAP_CLIENTS-1:0] o_grant,
    output logic          [BMAP_CLIENTS-1:0] o_read_valid,
    output logic          [RECORD_WIDTH-1:0] o_read_data
);

  // Grant by phase and fixed priority
  always_comb begin
    o_grant = '0;
    case (i_phase)
      PHASE_PASS1, PHASE_FIELD: begin
        if (i_valid[BMAP_ORIENT]) begin
          o_grant[BMAP_ORIENT] = 1'b1;
        end else if (i_valid[BMAP_SEGM]) begin
          o_grant[BMAP_SEGM] = 1'b1;
        end
      end
      PHASE_PASS2, PHASE_FILLIN: o_grant[BMAP_FREQ] = i_valid[BMAP_FREQ];
      PHASE_PASS3: o_grant[BMAP_GABOR] = i_valid[BMAP_GABOR];
      PHASE_DRAIN: o_grant[BMAP_WDMA] = i_valid[BMAP_WDMA];
      default: o_grant = '0;
    endcase
  end

  // Select the granted request
  bmap_request_t granted;
  logic          access;

  always_comb begin
    granted = '0;
    for (int client = 0; client < BMAP_CLIENTS; client++) begin
      if (o_grant[client]) begin
        granted = i_request[client];
      end
    end
  end

  assign access = o_grant != '0;

  ngb_sram_sp #(
      .DEPTH(BMAP_DEPTH),
      .WIDTH(RECORD_WIDTH)
  ) u_records (
      .i_clk   (i_clk),
      .i_enable(access && i_rst_n),
      .i_write (granted.write),
      .i_addr  (granted.address),
      .i_wdata (granted.write_data),
      .i_wmask (granted.write_mask),
      .o_rdata (o_read_data)
  );

  // Flag read data for its client
  logic [BMAP_CLIENTS-1:0] read_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_valid_r <= '0;
    end else begin
      read_valid_r <= granted.write ? '0 : o_grant;
    end
  end

  assign o_read_valid = read_valid_r;

`ifndef SYNTHESIS
  // Check grants
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(o_grant))
  else $error("ngb_bmap: more than one grant");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) (o_grant & ~i_valid) == '0)
  else $error("ngb_bmap: grant without request");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   access |-> 32'(granted.address) < BMAP_DEPTH)
  else $error("ngb_bmap: address %0d out of range", granted.address);

  // Check each request held until granted
  for (genvar client = 0; client < BMAP_CLIENTS; client++) begin : g_client_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
                     i_valid[client] && !o_grant[client] ##1
                     i_phase != PHASE_ABORT && i_phase != PHASE_IDLE
                     |-> i_valid[client] && $stable(
        i_request[client]
    ))
    else $error("ngb_bmap: client %0d dropped or changed its request before the grant", client);
  end
`endif

endmodule
