// gib_port_tb_axi_if: AXI4 slave-port signals (with AXI5 AWATOP) of the port unit testbench.
//
// Function: wires between the testbench's AXI master driver and one gib_port, at the widest
//   slave data width (128 bits); the testbench top connects the low bits that a configuration
//   uses. The driver changes its outputs after a rising edge and samples at the falling edge.
//   rst_req, driven by the environment, asserts the port's reset under traffic.
// Latency, handshakes: none (wires only); valid/ready as in the AMBA AXI specification.
interface gib_port_tb_axi_if (
    input logic clk,
    input logic rst_n
);
  localparam int unsigned DATA_W = 128;
  localparam int unsigned STRB_W = DATA_W / 8;

  // Reset request of the environment (reset under traffic): rst_n is low while it is high
  logic              rst_req;

  // Write address
  logic              awvalid;
  logic              awready;
  logic [       7:0] awid;
  logic [      39:0] awaddr;
  logic [       7:0] awlen;
  logic [       2:0] awsize;
  logic [       1:0] awburst;
  logic              awlock;
  logic [       3:0] awcache;
  logic [       2:0] awprot;
  logic [      15:0] awuser;
  logic [       5:0] awatop;
  // Write data
  logic              wvalid;
  logic              wready;
  logic [DATA_W-1:0] wdata;
  logic [STRB_W-1:0] wstrb;
  logic              wlast;
  // Write response
  logic              bvalid;
  logic              bready;
  logic [       7:0] bid;
  logic [       1:0] bresp;
  // Read address
  logic              arvalid;
  logic              arready;
  logic [       7:0] arid;
  logic [      39:0] araddr;
  logic [       7:0] arlen;
  logic [       2:0] arsize;
  logic [       1:0] arburst;
  logic              arlock;
  logic [       3:0] arcache;
  logic [       2:0] arprot;
  logic [      15:0] aruser;
  // Read data
  logic              rvalid;
  logic              rready;
  logic [       7:0] rid;
  logic [DATA_W-1:0] rdata;
  logic [       1:0] rresp;
  logic              rlast;
endinterface
