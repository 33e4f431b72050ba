// Ningbo-GFB testbench signals
interface ngb_tb_if;
  import ngb_pkg::*;

  localparam int HALF_PERIOD = 5;

  // Generate the clock
  // A clock taken in on a port would be a copy that gets its value during time
  // 0. A test already waiting on it would see a falling edge whenever the
  // copy's random initial value was 1.
  logic clk = 1'b0;
  always #HALF_PERIOD clk = ~clk;

  // Reset
  logic                       rst_n;

  // APB4
  logic                       psel;
  logic                       penable;
  logic                       pwrite;
  logic [ APB_ADDR_WIDTH-1:0] paddr;
  logic [ APB_DATA_WIDTH-1:0] pwdata;
  logic [                3:0] pstrb;
  logic [                2:0] pprot;
  logic [ APB_DATA_WIDTH-1:0] prdata;
  logic                       pready;
  logic                       pslverr;

  // AXI4 write
  logic [   AXI_ID_WIDTH-1:0] awid;
  logic [ AXI_ADDR_WIDTH-1:0] awaddr;
  logic [  AXI_LEN_WIDTH-1:0] awlen;
  logic [                2:0] awsize;
  logic [                1:0] awburst;
  logic [                3:0] awcache;
  logic [                2:0] awprot;
  logic                       awvalid;
  logic                       awready;
  logic [ AXI_DATA_WIDTH-1:0] wdata;
  logic [ AXI_STRB_WIDTH-1:0] wstrb;
  logic                       wlast;
  logic                       wvalid;
  logic                       wready;
  logic [   AXI_ID_WIDTH-1:0] bid;
  logic [                1:0] bresp;
  logic                       bvalid;
  logic                       bready;

  // AXI4 read
  logic [   AXI_ID_WIDTH-1:0] arid;
  logic [ AXI_ADDR_WIDTH-1:0] araddr;
  logic [  AXI_LEN_WIDTH-1:0] arlen;
  logic [                2:0] arsize;
  logic [                1:0] arburst;
  logic [                3:0] arcache;
  logic [                2:0] arprot;
  logic                       arvalid;
  logic                       arready;
  logic [   AXI_ID_WIDTH-1:0] rid;
  logic [ AXI_DATA_WIDTH-1:0] rdata;
  logic [                1:0] rresp;
  logic                       rlast;
  logic                       rvalid;
  logic                       rready;

  // AXI4-Stream
  logic [AXIS_DATA_WIDTH-1:0] tdata;
  logic                       tuser;
  logic                       tlast;
  logic                       tvalid;
  logic                       tready;

  // Interrupt and Q-channel
  logic                       irq;
  logic                       qreqn;
  logic                       qacceptn;
  logic                       qdeny;
  logic                       qactive;

endinterface
