// gib_dv_model_pkg: transaction-level reference model, one class per file.
//
// Function: gib_ref_byte (values one byte may hold), gib_ref_read (a read in flight),
//   gib_ref_lock (way lockdown and cache-as-RAM windows),
//   gib_ref_model (the memory image as seen through the cache), gib_ref_atomic (results of
//   the AXI5 atomics at one line), gib_ref_excl (one bank's exclusive monitor) and
//   gib_ref_excl_cache (the monitor of every bank together). Class files are included with
//   paths relative to the repository root.
// Latency, handshakes: none.
package gib_dv_model_pkg;
  import gib_dv_agents_pkg::gib_dv_log;
  // Testbench arithmetic mixes 32-bit counts with 64-bit addresses on purpose.
  /* verilator lint_off WIDTHEXPAND */
  /* verilator lint_off WIDTHTRUNC */
  `include "dv/model/gib_ref_byte.sv"
  `include "dv/model/gib_ref_read.sv"
  `include "dv/model/gib_ref_lock.sv"
  `include "dv/model/gib_ref_model.sv"
  `include "dv/model/gib_ref_atomic.sv"
  `include "dv/model/gib_ref_excl.sv"
  `include "dv/model/gib_ref_excl_cache.sv"
  /* verilator lint_on WIDTHTRUNC */
  /* verilator lint_on WIDTHEXPAND */
endpackage
