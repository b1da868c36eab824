// gib_mem_tb_pkg: classes of the memory interface unit testbench.
//
// Function: scoreboard and ledger of every master read and write ID, bank stand-in (miss
//   requests, writebacks, victim-buffer high water), and an AXI4 memory slave model with
//   programmable latency, backpressure, out-of-order and interleaved R beats, out-of-order B and
//   error injection. One class per file, included with paths relative to the repository root.
//   The classes hold no signal handles: the top samples the DUT at each rising edge, hands the
//   values over and drives what the classes return with non-blocking assignments.
// Latency, handshakes: see each class.
package gib_mem_tb_pkg;
  // Testbench arithmetic mixes 32-bit counts with narrow AXI fields on purpose (all values are
  // small and non-negative).
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */
  /* verilator lint_off UNSIGNED */
  `include "dv/unit/mem/gib_mem_tb_sb.sv"
  `include "dv/unit/mem/gib_mem_tb_bank.sv"
  `include "dv/unit/mem/gib_mem_tb_slave.sv"
  /* verilator lint_on UNSIGNED */
  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on WIDTHEXPAND */
endpackage
