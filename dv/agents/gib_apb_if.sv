// gib_apb_if: APB4 completer port signals for the testbench APB master agent.
//
// Function: wires of one APB4 interface (AMBA APB Protocol Specification, APB4), 12-bit
//   address, 32-bit data, and the completer's interrupt output. The agent drives requester
//   signals after a rising pclk edge.
// Latency, handshakes: none (wires only).
interface gib_apb_if (
    input logic pclk,
    input logic presetn
);
  logic        psel;
  logic        penable;
  logic        pwrite;
  logic [11:0] paddr;
  logic [31:0] pwdata;
  logic [ 3:0] pstrb;
  logic [ 2:0] pprot;
  logic        pready;
  logic [31:0] prdata;
  logic        pslverr;
  // Interrupt output of the completer (synchronous to pclk)
  logic        irq;
endinterface
