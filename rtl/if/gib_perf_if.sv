// gib_perf_if: performance event pulses, one bank -> register block counters.
//
// Function: one gib_pkg::bank_perf_t per cycle; each bit is a one-cycle event pulse.
// Latency: none (wires only); the bank drives it from registers.
// Handshake: none: the register block counts every pulse.
interface gib_perf_if;
  gib_pkg::bank_perf_t ev;  // event pulses this cycle

  modport src(output ev);
  modport dst(input ev);
  modport mon(input ev);
endinterface
