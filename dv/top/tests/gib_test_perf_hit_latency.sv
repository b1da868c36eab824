// gib_test_perf_hit_latency: read hit latency on an idle cache (target at most 10 cycles).
//
// Function: for every port and every bank (test plan, Performance tests): a line of that bank
//   is first filled by a read miss, the cache is left idle for 200 cycles, then one line read
//   is issued on the port and the cycles from its AR handshake (cycle 0) to its first R beat
//   are measured. The read must
//   cause no memory read (it is a hit). Prints every figure and the worst; fails when the worst
//   exceeds the target.
// Latency, handshakes: RREADY held high, zero valid delays.
class gib_test_perf_hit_latency extends gib_test_base;
  localparam int unsigned TARGET = 10;

  function new(gib_tb_env env_i, string name_i = "perf_hit_latency");
    super.new(env_i, name_i);
  endfunction

  // Called after the idle time, before the measured read of line a of bank b (a subclass
  // prepares or checks the bank's state there)
  virtual task before_hit(int unsigned b, longint a);
  endtask

  virtual task run();
    longint                        worst;
    longint                        lat;
    longint                        a;
    int unsigned                   p;
    int unsigned                   r;
    gib_dv_agents_pkg::gib_axi_txn t;
    env.set_full_speed();
    env.mem.set_latency(60, 60, 20, 20);
    worst = -1;
    for (int unsigned i = 0; i < env.np * env.cfg.num_banks; i++) begin
      p = i / env.cfg.num_banks;
      a = env.line_addr(i % env.cfg.num_banks, 20 + i, 7);
      one(p, env.seq.line(1'b0, a, 8'h01), "fill");
      env.cycles(200);
      before_hit(i % env.cfg.num_banks, a);
      r = mem_reads(a);
      t = env.seq.line(1'b0, a, 8'h02);
      one(p, t, "hit");
      lat = t.t_first - t.t_addr;
      check(mem_reads(a) == r, $sformatf("line %010h: the measured read went to memory", a));
      gib_dv_log::info(
          name, $sformatf(
          "port %0d bank %0d line %010h: hit latency %0d cycles", p, env.bank_of_addr(a), a, lat));
      if (lat > worst) worst = lat;
    end
    gib_dv_log::info(name, $sformatf(
                     "worst read hit latency %0d cycles (target <= %0d)", worst, TARGET));
    check(worst >= 0 && worst <= TARGET, $sformatf(
          "read hit latency %0d cycles exceeds the target of %0d", worst, TARGET));
    env.readback(name);
  endtask
endclass
