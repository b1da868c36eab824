// gib_bank_test_mshr: MSHRs full, and the demand reserve against prefetches.
//
// Function: with fills held, demand misses to distinct lines take CFG.mshrs_per_bank minus
//   CFG.mshr_demand_reserve MSHRs; prefetches of fresh lines are then dropped (free MSHRs at the
//   reserve: no miss request, one pf_dropped pulse each), while a demand miss still allocates.
//   Further demand misses take the rest and then replay (never more outstanding reads than
//   MSHRs); released fills let every one complete. With one MSHR above the reserve free, a
//   prefetch allocates. Then random traffic with many prefetches and slow fills.
// Latency, handshakes: random ready in the random part.
class gib_bank_test_mshr extends gib_bank_test;
  function new(gib_bank_tb_env e);
    super.new(e);
  endfunction

  task wait_misses(int unsigned n, string what);
    longint t0;
    t0 = cfg.cyc;
    while (env.mem.miss_out.size() < n && cfg.cyc - t0 < 1000) tick();
    tick(20);
    expect_eq(what, env.mem.miss_out.size(), n);
  endtask

  virtual task run();
    int unsigned avail;
    for (int rep = 0; rep < 3; rep++) begin
      longint        d0;
      logic   [33:0] pfl[$];
      env.mem.hold_fills = 1'b1;
      avail              = cfg.mshrs - cfg.reserve;
      for (int i = 0; i < int'(avail); i++) send(mk_read(fresh_line(rnd_set())));
      wait_misses(avail, "outstanding reads after demand misses up to the reserve");
      d0 = env.mon.n_pf_drop;
      for (int i = 0; i < 4; i++) begin
        pfl.push_back(fresh_line(rnd_set()));
        send(mk_pf(pfl[i]));
      end
      tick(60);
      expect_eq("outstanding reads after prefetches at the demand reserve", env.mem.miss_out.size(),
                avail);
      expect_eq("pf_dropped pulses for prefetches at the demand reserve", env.mon.n_pf_drop - d0,
                4);
      send(mk_read(fresh_line(rnd_set())));
      wait_misses(avail + 1, "outstanding reads after a demand miss into the reserve");
      for (int i = 0; i < int'(cfg.reserve) + 3; i++) send(mk_read(fresh_line(rnd_set())));
      send(mk_write(fresh_line(rnd_set())));
      wait_misses(cfg.mshrs, "outstanding reads with every MSHR busy");
      send(mk_pf(fresh_line(rnd_set())));
      tick(100);
      expect_eq("outstanding reads with every MSHR busy and replays waiting",
                env.mem.miss_out.size(), cfg.mshrs);
      env.mem.hold_fills = 1'b0;
      drain();
      // One MSHR above the reserve free: a prefetch allocates
      env.mem.hold_fills = 1'b1;
      for (int i = 0; i < int'(avail) - 1; i++) send(mk_read(fresh_line(rnd_set())));
      wait_misses(avail - 1, "outstanding reads one above the reserve");
      d0 = env.mon.n_pf_drop;
      send(mk_pf(fresh_line(rnd_set())));
      wait_misses(avail, "outstanding reads after a prefetch with one MSHR above the reserve");
      expect_eq("pf_dropped pulses for a prefetch above the reserve", env.mon.n_pf_drop - d0, 0);
      env.mem.hold_fills = 1'b0;
      drain();
    end
    begin
      logic [33:0] pool[$];
      logic [33:0] none[$];
      int          n;
      n = 1500;
      void'($value$plusargs("n=%d", n));
      make_pool(8, cfg.ways, pool);
      pf_pct                 = 40;
      env.mem.fill_lat_min   = 100;
      env.mem.fill_lat_max   = 400;
      env.sink.rd_ready_pct  = 70;
      env.mem.miss_ready_pct = 60;
      random_traffic(pool, none, n, 10);
      env.sink.rd_ready_pct  = 100;
      env.mem.miss_ready_pct = 100;
    end
    finish();
  endtask
endclass
