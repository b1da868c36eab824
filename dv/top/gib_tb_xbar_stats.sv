// gib_tb_xbar_stats: counters of the request crossbar probe (gib_tb_xbar_probe) for one
//   watched bank, read by the top-level tests that measure arbitration shares.
//
// Function: static counters, updated by the bound probe every cycle: flits of each port
//   sent to the watched bank, cycles in which a flit left for it, and of those the cycles in
//   which ports 0 and 1 both requested it (the arbiter chose between them). A test reads
//   them before and after a window and takes the differences.
// Latency, handshakes: none.
class gib_tb_xbar_stats;
  static int unsigned watch_bank = 0;
  static longint grants[gib_pkg::MAX_PORTS];  // port flits sent to watch_bank
  static longint sends = 0;  // cycles a port flit left for watch_bank
  static longint both_req = 0;  // ... with ports 0 and 1 both requesting it
  static longint cycles = 0;  // probe cycles (time base of the trace)
endclass
