// gib_qch_if: Q-channel signals (AMBA Low Power Interface Specification) for the testbench.
//
// Function: qreqn from the controller (testbench), qacceptn, qdeny and qactive from the
//   device. Sampled and driven on the rising edge of clk.
// Latency, handshakes: none (wires only).
interface gib_qch_if (
    input logic clk,
    input logic rst_n
);
  logic qreqn;
  logic qacceptn;
  logic qdeny;
  logic qactive;
endinterface
