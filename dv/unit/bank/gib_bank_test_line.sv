// gib_bank_test_line: many sources on one line, and secondary-target overflow.
//
// Function: with fills held, a read or partial write miss and CFG.mshr_secondaries + 4 more
//   requests (reads, partial and full-line writes, from every port's tags) to one line: exactly
//   one miss request is made (the merged targets wait, the overflow replays behind them in line
//   order) and none is answered while the fill is held (a merged write is done when the fill has
//   been written); when the fill is released every request is answered once, consistently with
//   line order. A no-allocate read as the first request keeps writes from merging. Then random
//   traffic concentrated on two lines and their set from all ports.
// Latency, handshakes: random ready on the sink in the second half.
class gib_bank_test_line extends gib_bank_test;
  function new(gib_bank_tb_env e);
    super.new(e);
  endfunction

  virtual task run();
    logic        [33:0] pool[$];
    int unsigned        set;
    for (int i = 0; i < 16; i++) begin
      logic           [33:0] la;
      gib_bank_tb_req        r;
      gib_bank_tb_req        all     [$];
      int                    n_early;
      la                 = fresh_line(rnd_set());
      env.mem.hold_fills = 1'b1;
      case (i % 4)
        0:       r = mk_read(la);
        1:       r = mk_write(la);
        2:       r = mk_read(la, 1'b0);
        default: r = mk_read(la);
      endcase
      send(r);
      all.push_back(r);
      for (int k = 0; k < int'(cfg.secondaries) + 4; k++) begin
        int unsigned c;
        c = cfg.rnd() % 10;
        if (c < 4) r = mk_read(la, !cfg.chance(20));
        else if (c < 9) r = mk_write(la);
        else r = mk_full(la);
        send(r);
        all.push_back(r);
      end
      tick(80);
      n_early = 0;
      foreach (all[k]) if (all[k].got_rd[0] || all[k].got_wr) n_early++;
      expect_eq($sformatf("requests to line 0x%09h answered while its fill is held", la), n_early,
                0);
      expect_eq(
          $sformatf(
          "miss requests for line 0x%09h with held fill and %0d requests", la, cfg.secondaries + 5),
          env.mem.misses_of(la), 1);
      env.mem.hold_fills = 1'b0;
      drain();
    end
    // Random traffic on two hot lines and other lines of their set
    set = rnd_set();
    for (int t = 0; t < 6; t++) pool.push_back(fresh_line(set));
    for (int k = 0; k < 6; k++) pool.push_back(pool[k%2]);
    env.sink.rd_ready_pct = 60;
    env.sink.wr_ready_pct = 60;
    env.mem.fill_lat_min  = 5;
    env.mem.fill_lat_max  = 80;
    begin
      logic [33:0] none[$];
      int          n;
      n = 1500;
      void'($value$plusargs("n=%d", n));
      random_traffic(pool, none, n, 8);
    end
    env.sink.rd_ready_pct = 100;
    env.sink.wr_ready_pct = 100;
    finish();
  endtask
endclass
