// gib_tb_eager_obs: eager write-back passes seen by the probe gib_tb_eager_probe, for the
//   top-level tests of eager write-back against the clock gates.
//
// Function: static members only. Per bank, the number of eager passes taken into the tag
//   pipeline (the pass's pop by T1) and, for bank 0, the cycle of each (the free-running clk
//   cycle of gib_tb_pwr_obs). The probe only observes; the tests use the counts to show that
//   their stimulus reached the passes, never as expected values.
// Latency, handshakes: none.
class gib_tb_eager_obs;
  static longint passes[gib_pkg::MAX_BANKS];
  static longint bank0_cyc[$];

  static function void pass(int unsigned b);
    passes[b]++;
    if (b == 0) bank0_cyc.push_back(gib_tb_pwr_obs::cyc);
  endfunction
endclass
