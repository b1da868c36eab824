// gib_xbar_tb_pkg: classes of the request and response crossbar unit testbenches.
//
// Function: request crossbar: port flit source, prefetch source, bank input-queue model and
//   scoreboard; response crossbar: bank return source and scoreboard. One class per file,
//   included with paths relative to the repository root (simulators run from there). The
//   classes hold no signal handles: the testbench top samples the DUT at each rising clock edge,
//   hands the values to the classes and drives what they return with non-blocking assignments.
// Latency, handshakes: see each class.
package gib_xbar_tb_pkg;
  // Testbench arithmetic mixes 32-bit counts with narrow flit fields on purpose (all values are
  // small and non-negative).
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */
  /* verilator lint_off UNSIGNED */
  `include "dv/unit/xbar/gib_xbar_tb_rand.sv"
  `include "dv/unit/xbar/gib_req_xbar_tb_port.sv"
  `include "dv/unit/xbar/gib_req_xbar_tb_pf.sv"
  `include "dv/unit/xbar/gib_req_xbar_tb_bank.sv"
  `include "dv/unit/xbar/gib_req_xbar_tb_sb.sv"
  `include "dv/unit/xbar/gib_rsp_xbar_tb_bank.sv"
  `include "dv/unit/xbar/gib_rsp_xbar_tb_sb.sv"
  /* verilator lint_on UNSIGNED */
  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on WIDTHEXPAND */
endpackage
