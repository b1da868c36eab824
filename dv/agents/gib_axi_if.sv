// gib_axi_if: one AXI4 channel set (AW, W, B, AR, R) for testbench agents.
//
// Function: carries the signals of one AXI4 slave port or of the memory master port at the
//   widest sizes used (256-bit data, 8-bit IDs, 16-bit AxUSER, AWATOP, WUSER poison per 64-bit
//   word); the testbench top connects the low bits that a configuration uses. Agents drive
//   their outputs with non-blocking assignments after a rising clock edge and sample the other
//   side at the next rising edge, like flops.
// Latency, handshakes: none (wires only); valid/ready as in the AMBA AXI specification.
interface gib_axi_if (
    input logic clk,
    input logic rst_n
);
  localparam int unsigned DATA_W = 256;
  localparam int unsigned STRB_W = DATA_W / 8;
  localparam int unsigned WUSER_W = DATA_W / 64;

  // Write address
  logic               awvalid;
  logic               awready;
  logic [        7:0] awid;
  logic [       39:0] awaddr;
  logic [        7:0] awlen;
  logic [        2:0] awsize;
  logic [        1:0] awburst;
  logic               awlock;
  logic [        3:0] awcache;
  logic [        2:0] awprot;
  logic [       15:0] awuser;
  logic [        5:0] awatop;
  // Write data
  logic               wvalid;
  logic               wready;
  logic [ DATA_W-1:0] wdata;
  logic [ STRB_W-1:0] wstrb;
  logic               wlast;
  logic [WUSER_W-1:0] wuser;
  // Write response
  logic               bvalid;
  logic               bready;
  logic [        7:0] bid;
  logic [        1:0] bresp;
  // Read address
  logic               arvalid;
  logic               arready;
  logic [        7:0] arid;
  logic [       39:0] araddr;
  logic [        7:0] arlen;
  logic [        2:0] arsize;
  logic [        1:0] arburst;
  logic               arlock;
  logic [        3:0] arcache;
  logic [        2:0] arprot;
  logic [       15:0] aruser;
  // Read data
  logic               rvalid;
  logic               rready;
  logic [        7:0] rid;
  logic [ DATA_W-1:0] rdata;
  logic [        1:0] rresp;
  logic               rlast;
endinterface
