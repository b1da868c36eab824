// gib_pwr_bank_if: power control, power and quiesce controller <-> one bank.
//
// Function: the controller gates the bank's clock (in its own clock-gate cell, outside the
//   bank), puts the bank's RAMs in retention and powers ways; the bank reports whether it is idle,
//   whether it holds dirty lines and whether its tag initialisation sweep runs.
// Latency: idle and clean are registered in the bank; retain and way_power_en take effect on the
//   bank's RAM wrappers in the next cycle.
// Handshake: level signals. The controller gates the clock only while idle is high and no early
//   wake for the bank is raised; it raises retain only while the clock is gated, and lowers it
//   ret_wake_cycles before it lets the bank's clock run again. A way is powered down only after a
//   way shutdown operation on it has completed; after power-up the bank runs a tag initialisation
//   sweep for the way (init_busy high) before allocating into it.
interface gib_pwr_bank_if;
  logic                         idle;  // queues, pipe, replay, MSHRs, victims empty
  logic                         clean;  // dirty-line count is zero
  logic                         init_busy;  // tag initialisation sweep running
  logic                         retain;  // RAMs in retention (contents kept)
  logic [gib_pkg::MAX_WAYS-1:0] way_power_en;  // RAM power per way (0: contents lost)

  modport ctrl(input idle, input clean, input init_busy, output retain, output way_power_en);
  modport bank(output idle, output clean, output init_busy, input retain, input way_power_en);
  modport mon(input idle, input clean, input init_busy, input retain, input way_power_en);
endinterface
