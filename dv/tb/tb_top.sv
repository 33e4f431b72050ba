// Ningbo-GFB top-level testbench
module tb_top;
  import ngb_tb_tests_pkg::*;
  import ngb_tb_collide_tests_pkg::*;
  import ngb_tb_collide_blend_tests_pkg::*;
  import ngb_tb_blend_tests_pkg::*;
  import ngb_tb_quad_tests_pkg::*;
  import ngb_tb_quad_regs_tests_pkg::*;
  import ngb_tb_collide_quad_tests_pkg::*;
  import ngb_tb_quad_command_tests_pkg::*;
  import ngb_tb_quad_access_tests_pkg::*;
  import ngb_tb_thin_tests_pkg::*;
  import ngb_tb_thin_collide_tests_pkg::*;

  // Generate the clock and hold the pins
  ngb_tb_if bus ();

  // Connect the top of the build, whose ports differ in the frame input only
`ifdef NGB_STREAM
  `define NGB_TB_DUT ngb_top_stream
`else
  `define NGB_TB_DUT ngb_top_mem
`endif
  `NGB_TB_DUT dut (
      .i_clk     (bus.clk),
      .i_rst_n   (bus.rst_n),
      .i_psel    (bus.psel),
      .i_penable (bus.penable),
      .i_pwrite  (bus.pwrite),
      .i_paddr   (bus.paddr),
      .i_pwdata  (bus.pwdata),
      .i_pstrb   (bus.pstrb),
      .i_pprot   (bus.pprot),
      .o_prdata  (bus.prdata),
      .o_pready  (bus.pready),
      .o_pslverr (bus.pslverr),
      .o_awid    (bus.awid),
      .o_awaddr  (bus.awaddr),
      .o_awlen   (bus.awlen),
      .o_awsize  (bus.awsize),
      .o_awburst (bus.awburst),
      .o_awcache (bus.awcache),
      .o_awprot  (bus.awprot),
      .o_awvalid (bus.awvalid),
      .i_awready (bus.awready),
      .o_wdata   (bus.wdata),
      .o_wstrb   (bus.wstrb),
      .o_wlast   (bus.wlast),
      .o_wvalid  (bus.wvalid),
      .i_wready  (bus.wready),
      .i_bid     (bus.bid),
      .i_bresp   (bus.bresp),
      .i_bvalid  (bus.bvalid),
      .o_bready  (bus.bready),
      .o_irq     (bus.irq),
      .i_qreqn   (bus.qreqn),
      .o_qacceptn(bus.qacceptn),
      .o_qdeny   (bus.qdeny),
      .o_qactive (bus.qactive),
`ifdef NGB_STREAM
      .i_tdata   (bus.tdata),
      .i_tuser   (bus.tuser),
      .i_tlast   (bus.tlast),
      .i_tvalid  (bus.tvalid),
      .o_tready  (bus.tready)
`else
      .o_arid    (bus.arid),
      .o_araddr  (bus.araddr),
      .o_arlen   (bus.arlen),
      .o_arsize  (bus.arsize),
      .o_arburst (bus.arburst),
      .o_arcache (bus.arcache),
      .o_arprot  (bus.arprot),
      .o_arvalid (bus.arvalid),
      .i_arready (bus.arready),
      .i_rid     (bus.rid),
      .i_rdata   (bus.rdata),
      .i_rresp   (bus.rresp),
      .i_rlast   (bus.rlast),
      .i_rvalid  (bus.rvalid),
      .o_rready  (bus.rready)
`endif
  );
  `undef NGB_TB_DUT

`ifdef NGB_STREAM
  // Tie off the read channels of the other build
  assign bus.arid    = '0;
  assign bus.araddr  = '0;
  assign bus.arlen   = '0;
  assign bus.arsize  = '0;
  assign bus.arburst = '0;
  assign bus.arcache = '0;
  assign bus.arprot  = '0;
  assign bus.arvalid = 1'b0;
  assign bus.rready  = 1'b0;
`else
  // Tie off the stream of the other build
  assign bus.tready = 1'b0;
`endif

  // Collect coverage from the port traffic
  ngb_tb_cover cover_ports (.bus(bus));

  // Run the test named by +TEST
  initial begin
    ngb_tests tests;
    ngb_collide_tests collide_tests;
    ngb_collide_blend_tests collide_blend_tests;
    ngb_blend_tests blend_tests;
    ngb_quad_tests quad_tests;
    ngb_quad_regs_tests quad_regs_tests;
    ngb_collide_quad_tests collide_quad_tests;
    ngb_quad_command_tests quad_command_tests;
    ngb_quad_access_tests quad_access_tests;
    ngb_thin_tests thin_tests;
    ngb_thin_collide_tests thin_collide_tests;
    string name;
    if (!$value$plusargs("TEST=%s", name)) name = "";
    if (ngb_thin_collide_tests::owns(name)) begin
      thin_collide_tests = new(bus);
      thin_collide_tests.run();
    end else if (ngb_thin_tests::owns(name)) begin
      thin_tests = new(bus);
      thin_tests.run();
    end else if (ngb_quad_command_tests::owns(name)) begin
      quad_command_tests = new(bus);
      quad_command_tests.run();
    end else if (ngb_quad_access_tests::owns(name)) begin
      quad_access_tests = new(bus);
      quad_access_tests.run();
    end else if (ngb_collide_quad_tests::owns(name)) begin
      collide_quad_tests = new(bus);
      collide_quad_tests.run();
    end else if (ngb_quad_tests::owns(name)) begin
      quad_tests = new(bus);
      quad_tests.run();
    end else if (ngb_quad_regs_tests::owns(name)) begin
      quad_regs_tests = new(bus);
      quad_regs_tests.run();
    end else if (ngb_collide_blend_tests::owns(name)) begin
      collide_blend_tests = new(bus);
      collide_blend_tests.run();
    end else if (ngb_collide_tests::owns(name)) begin
      collide_tests = new(bus);
      collide_tests.run();
    end else if (ngb_blend_tests::owns(name)) begin
      blend_tests = new(bus);
      blend_tests.run();
    end else begin
      tests = new(bus);
      tests.run();
    end
  end

endmodule
