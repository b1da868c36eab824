// gib_bank_test_victim: victim buffer full under many dirty evictions with slow write responses.
//
// Function: partial writes to more lines of one set than ways plus victim entries, with the
//   memory's write responses 400 to 800 cycles late: dirty victims fill the victim buffer (the
//   test requires that memory sees CFG.victims_per_bank writebacks outstanding at once), misses
//   whose dirty victim finds it full replay, vb_high_water is checked against the outstanding
//   writebacks, and every request completes with the right data once write responses return.
//   Then random write-heavy traffic on two sets with slow and backpressured writebacks.
// Latency, handshakes: random ready on wb_o in the second part.
class gib_bank_test_victim extends gib_bank_test;
  function new(gib_bank_tb_env e);
    super.new(e);
  endfunction

  virtual task run();
    for (int rep = 0; rep < 2; rep++) begin
      int unsigned set;
      set                 = rnd_set();
      env.mem.wbd_lat_min = 400;
      env.mem.wbd_lat_max = 800;
      for (int i = 0; i < int'(cfg.ways + cfg.victims) + 8; i++) begin
        while (env.xbar.q.size() >= 4) tick();
        send(mk_write(fresh_line(set)));
      end
      drain(4000);
      expect_true($sformatf(
                  "victim buffer full: memory held %0d writebacks at once, entries %0d",
                  env.mem.max_wb_out,
                  cfg.victims
                  ), env.mem.max_wb_out == cfg.victims);
    end
    begin
      logic [33:0] pool[$];
      logic [33:0] none[$];
      int          n;
      n = 1500;
      void'($value$plusargs("n=%d", n));
      make_pool(2, cfg.ways * 2, pool);
      rd_pct               = 25;
      env.mem.wbd_lat_min  = 100;
      env.mem.wbd_lat_max  = 600;
      env.mem.wb_ready_pct = 30;
      random_traffic(pool, none, n, 8);
      env.mem.wb_ready_pct = 100;
      env.mem.wbd_lat_min  = 10;
      env.mem.wbd_lat_max  = 40;
    end
    finish();
  endtask
endclass
