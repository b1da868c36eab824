// gib_test_perf_hit_bw: hit bandwidth with four ports (target at least 85% of peak).
//
// Function: ports 0-3 each own 32 resident lines (filled first; consecutive lines, so the bank
//   hash spreads them over every bank) and then issue line reads (INCR, full-width beats; 4
//   beats of 128 bits in the main configuration) back to back over them, eight IDs each, with
//   RREADY high. R beats per port are counted over a 10,000-cycle window after a 200-cycle
//   ramp-up (test plan, Performance tests); upstream peak is one beat per cycle per port.
//   Prints the figures per port and in total; fails when the total is below 85% of peak or
//   when a measured read went to memory.
// Latency, handshakes: zero valid delays, no backpressure.
class gib_test_perf_hit_bw extends gib_test_base;
  localparam real TARGET = 0.85;
  localparam int unsigned NPORT = 4;
  localparam int unsigned LINES = 32;
  localparam int unsigned WINDOW = 10000;
  localparam int unsigned RAMP = 200;

  function new(gib_tb_env env_i);
    super.new(env_i, "perf_hit_bw");
  endfunction

  virtual task run();
    int unsigned np;
    longint      base;
    longint      b0       [NPORT];
    longint      b1       [NPORT];
    int unsigned reads0;
    int unsigned reads1;
    real         frac;
    real         total;
    int unsigned bank_hits[    4];
    np = (env.np < NPORT) ? env.np : NPORT;
    env.set_full_speed();
    env.mem.set_latency(40, 40, 20, 20);
    foreach (bank_hits[i]) bank_hits[i] = 0;
    for (int unsigned p = 0; p < np; p++) begin
      env.masters[p].max_rd_out = 32;
      base                      = 40'h00_0080_0000 + longint'(p) * LINES * 64;
      for (int unsigned l = 0; l < LINES; l++) begin
        env.masters[p].issue(env.seq.line(1'b0, base + l * 64, 8'(l % 8)));
        bank_hits[env.bank_of_addr(base+l*64)]++;
      end
    end
    env.wait_idle(50000, "fill");
    for (int unsigned b = 0; b < env.cfg.num_banks; b++)
      gib_dv_log::info(name, $sformatf("bank %0d holds %0d of the lines", b, bank_hits[b]));
    reads0 = env.sb.mem_rd_bursts;
    for (int unsigned p = 0; p < np; p++) begin
      base = 40'h00_0080_0000 + longint'(p) * LINES * 64;
      for (int unsigned k = 0; k < 2 * (RAMP + WINDOW) / 4 + 64; k++)
      env.masters[p].issue(env.seq.line(1'b0, base + (k % LINES) * 64, 8'(k % 8)));
    end
    env.cycles(RAMP);
    for (int unsigned p = 0; p < np; p++) b0[p] = env.masters[p].r_beats;
    env.cycles(WINDOW);
    for (int unsigned p = 0; p < np; p++) b1[p] = env.masters[p].r_beats;
    reads1 = env.sb.mem_rd_bursts;
    total  = 0.0;
    for (int unsigned p = 0; p < np; p++) begin
      frac = real'(b1[p] - b0[p]) / real'(WINDOW);
      total += frac;
      gib_dv_log::info(
          name, $sformatf(
          "port %0d: %0d R beats in %0d cycles = %0.3f of peak", p, b1[p] - b0[p], WINDOW, frac));
    end
    total = total / real'(np);
    gib_dv_log::info(
        name, $sformatf(
        "hit bandwidth %0.3f of upstream peak over %0d ports %s", total, np, "(target >= 0.85)"));
    check(reads1 == reads0, $sformatf("%0d memory reads during the hit window", reads1 - reads0));
    check(np == NPORT, $sformatf("configuration has %0d ports, the figure needs %0d", env.np, NPORT
          ));
    check(total >= TARGET, $sformatf(
          "hit bandwidth %0.3f of peak, below the target of %0.2f", total, TARGET));
    env.wait_idle(100000, "drain");
    env.readback(name);
  endtask
endclass
