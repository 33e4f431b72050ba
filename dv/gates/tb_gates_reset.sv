// Gate-level reset check from X

`timescale 1ns / 10ps

// Pick the build under test
`ifdef NGB_STREAM
`define NGB_GATES_TOP ngb_top_stream
`else
`define NGB_GATES_TOP ngb_top_mem
`endif

module tb_gates_reset;
  import ngb_pkg::*;

  localparam int HALF_PERIOD = 5;
  // Specification minimum for a low reset
  localparam int RESET_CYCLES = 4;
  localparam int CHECK_CYCLES = 64;
  localparam int PROGRESS_CYCLES = 16;
`ifdef NGB_STREAM
  localparam string TOP_NAME = "ngb_top_stream";
`else
  localparam string TOP_NAME = "ngb_top_mem";
`endif

  logic                       clk;
  logic                       rst_n;
  logic                       payload_x;

  // APB4
  logic                       psel;
  logic                       penable;
  logic                       pwrite;
  logic [ APB_ADDR_WIDTH-1:0] paddr;
  logic [ APB_DATA_WIDTH-1:0] pwdata;
  logic [                3:0] pstrb;
  logic [                2:0] pprot;
  wire  [ APB_DATA_WIDTH-1:0] prdata;
  wire                        pready;
  wire                        pslverr;

  // AXI4 write
  wire  [   AXI_ID_WIDTH-1:0] awid;
  wire  [ AXI_ADDR_WIDTH-1:0] awaddr;
  wire  [  AXI_LEN_WIDTH-1:0] awlen;
  wire  [                2:0] awsize;
  wire  [                1:0] awburst;
  wire  [                3:0] awcache;
  wire  [                2:0] awprot;
  wire                        awvalid;
  logic                       awready;
  wire  [ AXI_DATA_WIDTH-1:0] wdata;
  wire  [ AXI_STRB_WIDTH-1:0] wstrb;
  wire                        wlast;
  wire                        wvalid;
  logic                       wready;
  logic [   AXI_ID_WIDTH-1:0] bid;
  logic [                1:0] bresp;
  logic                       bvalid;
  wire                        bready;

  // AXI4 read
  wire  [   AXI_ID_WIDTH-1:0] arid;
  wire  [ AXI_ADDR_WIDTH-1:0] araddr;
  wire  [  AXI_LEN_WIDTH-1:0] arlen;
  wire  [                2:0] arsize;
  wire  [                1:0] arburst;
  wire  [                3:0] arcache;
  wire  [                2:0] arprot;
  wire                        arvalid;
  logic                       arready;
  logic [   AXI_ID_WIDTH-1:0] rid;
  logic [ AXI_DATA_WIDTH-1:0] rdata;
  logic [                1:0] rresp;
  logic                       rlast;
  logic                       rvalid;
  wire                        rready;

  // AXI4-Stream
  logic [AXIS_DATA_WIDTH-1:0] tdata;
  logic                       tuser;
  logic                       tlast;
  logic                       tvalid;
  wire                        tready;

  // Interrupt and Q-channel
  wire                        irq;
  logic                       qreqn;
  wire                        qacceptn;
  wire                        qdeny;
  wire                        qactive;

  // Widest data output
  localparam int DATA_BITS = AXI_DATA_WIDTH;

  int errors;
  int cycle;

  // Generate the clock
  initial clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  // Connect the ports of both builds, then those of one build
  `NGB_GATES_TOP dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_psel    (psel),
      .i_penable (penable),
      .i_pwrite  (pwrite),
      .i_paddr   (paddr),
      .i_pwdata  (pwdata),
      .i_pstrb   (pstrb),
      .i_pprot   (pprot),
      .o_prdata  (prdata),
      .o_pready  (pready),
      .o_pslverr (pslverr),
      .o_awid    (awid),
      .o_awaddr  (awaddr),
      .o_awlen   (awlen),
      .o_awsize  (awsize),
      .o_awburst (awburst),
      .o_awcache (awcache),
      .o_awprot  (awprot),
      .o_awvalid (awvalid),
      .i_awready (awready),
      .o_wdata   (wdata),
      .o_wstrb   (wstrb),
      .o_wlast   (wlast),
      .o_wvalid  (wvalid),
      .i_wready  (wready),
      .i_bid     (bid),
      .i_bresp   (bresp),
      .i_bvalid  (bvalid),
      .o_bready  (bready),
      .o_irq     (irq),
      .i_qreqn   (qreqn),
      .o_qacceptn(qacceptn),
      .o_qdeny   (qdeny),
      .o_qactive (qactive),
`ifdef NGB_STREAM
      .i_tdata   (tdata),
      .i_tuser   (tuser),
      .i_tlast   (tlast),
      .i_tvalid  (tvalid),
      .o_tready  (tready)
`else
      .o_arid    (arid),
      .o_araddr  (araddr),
      .o_arlen   (arlen),
      .o_arsize  (arsize),
      .o_arburst (arburst),
      .o_arcache (arcache),
      .o_arprot  (arprot),
      .o_arvalid (arvalid),
      .i_arready (arready),
      .i_rid     (rid),
      .i_rdata   (rdata),
      .i_rresp   (rresp),
      .i_rlast   (rlast),
      .i_rvalid  (rvalid),
      .o_rready  (rready)
`endif
  );

`ifdef NGB_STREAM
  // Tie off the read channels of the other build
  assign arid    = '0;
  assign araddr  = '0;
  assign arlen   = '0;
  assign arsize  = '0;
  assign arburst = '0;
  assign arcache = '0;
  assign arprot  = '0;
  assign arvalid = 1'b0;
  assign rready  = 1'b0;
`else
  // Tie off the stream of the other build
  assign tready = 1'b0;
`endif

  // Drive idle inputs, payload zero or unknown
  task automatic drive_idle();
    psel    = 1'b0;
    penable = 1'b0;
    awready = 1'b0;
    wready  = 1'b0;
    bvalid  = 1'b0;
    arready = 1'b0;
    rvalid  = 1'b0;
    tvalid  = 1'b0;
    qreqn   = 1'b1;
    if (payload_x) begin
      pwrite = 'x;
      paddr  = 'x;
      pwdata = 'x;
      pstrb  = 'x;
      pprot  = 'x;
      bid    = 'x;
      bresp  = 'x;
      rid    = 'x;
      rdata  = 'x;
      rresp  = 'x;
      rlast  = 'x;
      tdata  = 'x;
      tuser  = 'x;
      tlast  = 'x;
    end else begin
      pwrite = '0;
      paddr  = '0;
      pwdata = '0;
      pstrb  = '0;
      pprot  = '0;
      bid    = '0;
      bresp  = '0;
      rid    = '0;
      rdata  = '0;
      rresp  = '0;
      rlast  = '0;
      tdata  = '0;
      tuser  = '0;
      tlast  = '0;
    end
  endtask

  // Fail one output that is unknown or not the expected value
  task automatic check_bit(input string name, input logic value, input logic expected,
                           input bit compare);
    if ($isunknown(value)) begin
      errors++;
      $display("FAIL %s cycle %0d: %s is %b", TOP_NAME, cycle, name, value);
    end else if (compare && value !== expected) begin
      errors++;
      $display("FAIL %s cycle %0d: %s is %b, expected %b", TOP_NAME, cycle, name, value, expected);
    end
  endtask

  // Check the outputs that reset holds low
  task automatic check_reset_low();
    check_bit("o_pready", pready, 1'b0, 1);
    check_bit("o_awvalid", awvalid, 1'b0, 1);
    check_bit("o_wvalid", wvalid, 1'b0, 1);
    check_bit("o_bready", bready, 1'b0, 1);
    check_bit("o_irq", irq, 1'b0, 1);
`ifdef NGB_STREAM
    check_bit("o_tready", tready, 1'b0, 1);
`else
    check_bit("o_arvalid", arvalid, 1'b0, 1);
    check_bit("o_rready", rready, 1'b0, 1);
`endif
  endtask

  // Check every control output is known
  task automatic check_known();
    check_bit("o_awvalid", awvalid, 1'b0, 0);
    check_bit("o_wvalid", wvalid, 1'b0, 0);
    check_bit("o_bready", bready, 1'b0, 0);
`ifdef NGB_STREAM
    check_bit("o_tready", tready, 1'b0, 0);
`else
    check_bit("o_arvalid", arvalid, 1'b0, 0);
    check_bit("o_rready", rready, 1'b0, 0);
`endif
    check_bit("o_pready", pready, 1'b0, 0);
    check_bit("o_pslverr", pslverr, 1'b0, 0);
    check_bit("o_irq", irq, 1'b0, 0);
    check_bit("o_qacceptn", qacceptn, 1'b0, 0);
    check_bit("o_qdeny", qdeny, 1'b0, 0);
    check_bit("o_qactive", qactive, 1'b0, 0);
  endtask

  // Count unknown bits of one data output
  function automatic int unknown_bits(input logic [DATA_BITS-1:0] value, input int width);
    int count;
    count = 0;
    for (int index = 0; index < width; index++) count += $isunknown(value[index]);
    return count;
  endfunction

  // Print one data output with unknown bits
  function automatic int report_output(input string name, input int count);
    if (count > 0) $display("%s: %s has %0d unknown bits (not checked)", TOP_NAME, name, count);
    return count;
  endfunction

  // List the data outputs with unknown bits
  task automatic report_data_outputs();
    int total;
    total = 0;
    total += report_output("o_prdata", unknown_bits(prdata, APB_DATA_WIDTH));
    total += report_output("o_awid", unknown_bits(awid, AXI_ID_WIDTH));
    total += report_output("o_awaddr", unknown_bits(awaddr, AXI_ADDR_WIDTH));
    total += report_output("o_awlen", unknown_bits(awlen, AXI_LEN_WIDTH));
    total += report_output("o_awsize", unknown_bits(awsize, 3));
    total += report_output("o_awburst", unknown_bits(awburst, 2));
    total += report_output("o_awcache", unknown_bits(awcache, 4));
    total += report_output("o_awprot", unknown_bits(awprot, 3));
    total += report_output("o_wdata", unknown_bits(wdata, AXI_DATA_WIDTH));
    total += report_output("o_wstrb", unknown_bits(wstrb, AXI_STRB_WIDTH));
    total += report_output("o_wlast", unknown_bits(wlast, 1));
`ifndef NGB_STREAM
    total += report_output("o_arid", unknown_bits(arid, AXI_ID_WIDTH));
    total += report_output("o_araddr", unknown_bits(araddr, AXI_ADDR_WIDTH));
    total += report_output("o_arlen", unknown_bits(arlen, AXI_LEN_WIDTH));
    total += report_output("o_arsize", unknown_bits(arsize, 3));
    total += report_output("o_arburst", unknown_bits(arburst, 2));
    total += report_output("o_arcache", unknown_bits(arcache, 4));
    total += report_output("o_arprot", unknown_bits(arprot, 3));
`endif
    $display("%s: %0d unknown data output bits in the last cycle (not checked)", TOP_NAME, total);
  endtask

  initial begin
    payload_x = $test$plusargs("PAYLOAD_X");
    errors = 0;
    cycle = 0;
    rst_n = 1'b0;
    drive_idle();
    $display("%s: reset low for %0d cycles from X", TOP_NAME, RESET_CYCLES);
    if (payload_x) $display("%s: idle inputs with unknown payload", TOP_NAME);
    else $display("%s: idle inputs with zero payload", TOP_NAME);

    // Hold reset and check the outputs it holds low
    repeat (RESET_CYCLES) begin
      @(posedge clk);
      cycle++;
      @(negedge clk);
      check_reset_low();
    end
    rst_n = 1'b1;

    // Check every cycle after reset
    for (int index = 1; index <= CHECK_CYCLES; index++) begin
      @(posedge clk);
      cycle++;
      @(negedge clk);
      check_known();
      // Check the run state of the Q-channel
      if (index == 1) begin
        check_bit("o_qacceptn", qacceptn, 1'b1, 1);
        check_bit("o_qdeny", qdeny, 1'b0, 1);
        check_bit("o_qactive", qactive, 1'b0, 1);
      end
      if (index % PROGRESS_CYCLES == 0) begin
        $display("%s: %0d cycles after reset checked, %0d errors", TOP_NAME, index, errors);
      end
    end

    report_data_outputs();
    if (errors == 0) begin
      $display("PASS %s: control outputs known for %0d cycles after reset", TOP_NAME, CHECK_CYCLES);
    end else begin
      $display("FAIL %s: %0d errors", TOP_NAME, errors);
    end
    $finish;
  end

endmodule
