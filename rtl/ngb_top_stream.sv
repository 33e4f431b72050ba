// Ningbo-GFB sensor-attached top
module ngb_top_stream
  import ngb_pkg::*;
(
    input  logic                       i_clk,
    input  logic                       i_rst_n,
    // APB4 slave
    input  logic                       i_psel,
    input  logic                       i_penable,
    input  logic                       i_pwrite,
    input  logic [ APB_ADDR_WIDTH-1:0] i_paddr,
    input  logic [ APB_DATA_WIDTH-1:0] i_pwdata,
    input  logic [                3:0] i_pstrb,
    input  logic [                2:0] i_pprot,
    output logic [ APB_DATA_WIDTH-1:0] o_prdata,
    output logic                       o_pready,
    output logic                       o_pslverr,
    // AXI4 write master
    output logic [   AXI_ID_WIDTH-1:0] o_awid,
    output logic [ AXI_ADDR_WIDTH-1:0] o_awaddr,
    output logic [  AXI_LEN_WIDTH-1:0] o_awlen,
    output logic [                2:0] o_awsize,
    output logic [                1:0] o_awburst,
    output logic [                3:0] o_awcache,
    output logic [                2:0] o_awprot,
    output logic                       o_awvalid,
    input  logic                       i_awready,
    output logic [ AXI_DATA_WIDTH-1:0] o_wdata,
    output logic [ AXI_STRB_WIDTH-1:0] o_wstrb,
    output logic                       o_wlast,
    output logic                       o_wvalid,
    input  logic                       i_wready,
    input  logic [   AXI_ID_WIDTH-1:0] i_bid,
    input  logic [                1:0] i_bresp,
    input  logic                       i_bvalid,
    output logic                       o_bready,
    // Interrupt and Q-channel
    output logic                       o_irq,
    input  logic                       i_qreqn,
    output logic                       o_qacceptn,
    output logic                       o_qdeny,
    output logic                       o_qactive,
    // AXI4-Stream slave
    input  logic [AXIS_DATA_WIDTH-1:0] i_tdata,
    input  logic                       i_tuser,
    input  logic                       i_tlast,
    input  logic                       i_tvalid,
    output logic                       o_tready
);

  // Front-end connection
  logic                                 fill_clk;
  logic                                 fill_start;
  logic                                 fill_kload_start;
  logic                                 fill_kload_odd;
  logic                                 fill_abort;
  job_config_t                          fill_config;
  logic          [  AXI_ADDR_WIDTH-1:0] kernel_base;
  logic                                 fill_busy;
  logic                                 fill_error_valid;
  error_report_t                        fill_error;
  logic                                 fbuf_write_valid;
  logic          [       ROW_WIDTH-1:0] fbuf_write_row;
  logic          [  COL_WORD_WIDTH-1:0] fbuf_write_col_word;
  logic          [ FBUF_DATA_WIDTH-1:0] fbuf_write_data;
  logic                                 kernel_write_valid;
  logic          [KSRAM_ADDR_WIDTH-1:0] kernel_write_address;
  logic          [KSRAM_DATA_WIDTH-1:0] kernel_write_data;
  logic                                 pready;
  logic                                 awvalid;
  logic                                 wvalid;
  logic                                 bready;
  logic                                 irq;
  logic                                 tready;

  // Hold every handshake output low in reset
  assign o_pready  = pready & i_rst_n;
  assign o_awvalid = awvalid & i_rst_n;
  assign o_wvalid  = wvalid & i_rst_n;
  assign o_bready  = bready & i_rst_n;
  assign o_irq     = irq & i_rst_n;
  assign o_tready  = tready & i_rst_n;

  ngb_engine #(
      .SENSOR_BUILD(1'b1)
  ) u_engine (
      .i_clk                 (i_clk),
      .i_rst_n               (i_rst_n),
      .i_psel                (i_psel),
      .i_penable             (i_penable),
      .i_pwrite              (i_pwrite),
      .i_paddr               (i_paddr),
      .i_pwdata              (i_pwdata),
      .i_pstrb               (i_pstrb),
      .o_prdata              (o_prdata),
      .o_pready              (pready),
      .o_pslverr             (o_pslverr),
      .o_awid                (o_awid),
      .o_awaddr              (o_awaddr),
      .o_awlen               (o_awlen),
      .o_awsize              (o_awsize),
      .o_awburst             (o_awburst),
      .o_awcache             (o_awcache),
      .o_awprot              (o_awprot),
      .o_awvalid             (awvalid),
      .i_awready             (i_awready),
      .o_wdata               (o_wdata),
      .o_wstrb               (o_wstrb),
      .o_wlast               (o_wlast),
      .o_wvalid              (wvalid),
      .i_wready              (i_wready),
      .i_bid                 (i_bid),
      .i_bresp               (i_bresp),
      .i_bvalid              (i_bvalid),
      .o_bready              (bready),
      .o_irq                 (irq),
      .i_qreqn               (i_qreqn),
      .o_qacceptn            (o_qacceptn),
      .o_qdeny               (o_qdeny),
      .o_qactive             (o_qactive),
      .o_fill_clk            (fill_clk),
      .o_fill_start          (fill_start),
      .o_fill_kload_start    (fill_kload_start),
      .o_fill_kload_odd      (fill_kload_odd),
      .o_fill_abort          (fill_abort),
      .o_fill_config         (fill_config),
      .o_kernel_base         (kernel_base),
      .i_fill_busy           (fill_busy),
      .i_fill_error_valid    (fill_error_valid),
      .i_fill_error          (fill_error),
      .i_fbuf_write_valid    (fbuf_write_valid),
      .i_fbuf_write_row      (fbuf_write_row),
      .i_fbuf_write_col_word (fbuf_write_col_word),
      .i_fbuf_write_data     (fbuf_write_data),
      .i_kernel_write_valid  (kernel_write_valid),
      .i_kernel_write_address(kernel_write_address),
      .i_kernel_write_data   (kernel_write_data)
  );

  ngb_fill_stream u_fill (
      .i_clk                 (fill_clk),
      .i_rst_n               (i_rst_n),
      .i_start               (fill_start),
      .i_kload_start         (fill_kload_start),
      .i_kload_odd           (fill_kload_odd),
      .i_abort               (fill_abort),
      .i_config              (fill_config),
      .i_kernel_base         (kernel_base),
      .o_busy                (fill_busy),
      .o_error_valid         (fill_error_valid),
      .o_error               (fill_error),
      .o_fbuf_write_valid    (fbuf_write_valid),
      .o_fbuf_write_row      (fbuf_write_row),
      .o_fbuf_write_col_word (fbuf_write_col_word),
      .o_fbuf_write_data     (fbuf_write_data),
      .o_kernel_write_valid  (kernel_write_valid),
      .o_kernel_write_address(kernel_write_address),
      .o_kernel_write_data   (kernel_write_data),
      .i_tdata               (i_tdata),
      .i_tuser               (i_tuser),
      .i_tlast               (i_tlast),
      .i_tvalid              (i_tvalid),
      .o_tready              (tready)
  );

endmodule
