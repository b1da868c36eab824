// gib_test_perf_miss_bw: streaming read misses against a 150-cycle memory
// (target at least 24 bytes a cycle on the master R channel).
//
// Function: memory latency fixed at 150 cycles (AR handshake to first R beat), no memory
//   backpressure; ports 0 to 3 each stream line reads to their own run of never-touched
//   consecutive lines, 32 outstanding per port, RREADY high. Bytes on master R handshakes are
//   counted over a 10,000-cycle window (test plan, Performance tests) starting 600 cycles
//   after the first read; fails when below 24 bytes a cycle. Prints the figure.
// Latency, handshakes: zero valid delays, no backpressure.
class gib_test_perf_miss_bw extends gib_test_base;
  localparam real TARGET = 24.0;
  localparam int unsigned WINDOW = 10000;
  localparam int unsigned RAMP = 600;
  localparam int unsigned NPORT = 4;

  function new(gib_tb_env env_i);
    super.new(env_i, "perf_miss_bw");
  endfunction

  virtual task run();
    longint      base;
    longint      by0;
    longint      by1;
    real         rate;
    int unsigned nlines;
    int unsigned np;
    np = (env.np < NPORT) ? env.np : NPORT;
    env.set_full_speed();
    env.mem.set_latency(150, 150, 20, 20);
    env.mem.interleave = 1'b0;
    // enough lines per port that no port runs dry within the window at 2x the target rate
    nlines             = (2 * 48 * (RAMP + WINDOW)) / (64 * np) + 64;
    for (int unsigned p = 0; p < np; p++) begin
      env.masters[p].max_rd_out = 32;
      base                      = 40'h00_4000_0000 + longint'(p) * 40'h100_0000;
      for (int unsigned l = 0; l < nlines; l++)
      env.masters[p].issue(env.seq.line(1'b0, base + l * 64, 8'(l % 16)));
    end
    env.cycles(RAMP);
    by0 = env.mem.rd_bytes;
    env.cycles(WINDOW);
    by1  = env.mem.rd_bytes;
    rate = real'(by1 - by0) / real'(WINDOW);
    gib_dv_log::info(
        name, $sformatf(
        "miss bandwidth %0.2f bytes/cycle on the master R channel %s", rate, "(target >= 24)"));
    for (int unsigned p = 0; p < np; p++)
      check(env.masters[p].rd_q.size() != 0, $sformatf(
            "port %0d ran out of reads inside the window: figure not valid", p));
    check(np == NPORT, $sformatf("configuration has %0d ports, the figure needs %0d", env.np, NPORT
          ));
    check(rate >= TARGET, $sformatf(
          "miss bandwidth %0.2f bytes/cycle, below the target of %0.0f", rate, TARGET));
    env.wait_idle(200000, "drain");
    env.readback(name);
  endtask
endclass
