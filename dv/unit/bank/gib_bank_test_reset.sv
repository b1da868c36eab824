// gib_bank_test_reset: reset asserted under traffic.
//
// Function: three times, random reads, writes and prefetches over a pool of lines run with slow
//   fills and write responses, and reset is asserted for a few cycles at a random point while
//   requests, misses and writebacks are in flight. After reset the tag sweep finishes, the
//   crossbar holds all its credits again (a credit pulse for a flit from before the reset would
//   exceed the depth), and for 300 cycles without traffic the bank sends nothing: no read
//   return, write done, miss request, writeback or prefetch event (a response for a request
//   from before the reset would also find no tag waiting for it). Every line of the pool then
//   misses once (the sweep left every tag invalid) and reads the memory's image, and random
//   traffic runs again; the usual end checks follow.
// Latency, handshakes: random ready on the sink and the memory side before each reset.
class gib_bank_test_reset extends gib_bank_test;
  function new(gib_bank_tb_env e);
    super.new(e);
  endfunction

  virtual task run();
    logic [33:0] pool[$];
    logic [33:0] none[$];
    int          n;
    n = 400;
    void'($value$plusargs("n=%d", n));
    make_pool(3, cfg.ways + 2, pool);
    for (int rep = 0; rep < 3; rep++) begin
      longint      n_rd0;
      longint      n_wr0;
      int unsigned n_pfe0;
      int          in_flight;
      env.sink.rd_ready_pct  = 70;
      env.sink.wr_ready_pct  = 70;
      env.mem.fill_lat_min   = 60;
      env.mem.fill_lat_max   = 300;
      env.mem.wbd_lat_min    = 60;
      env.mem.wbd_lat_max    = 300;
      env.mem.miss_ready_pct = 80;
      random_traffic(pool, none, n, 8);
      tick(cfg.urange(0, 40));
      in_flight = env.xbar.outstanding() + env.mem.miss_out.size() + env.mem.wb_out.size();
      expect_true($sformatf("requests in flight when reset is asserted (%0d)", in_flight),
                  in_flight > 0);
      cfg.info("test", $sformatf(
               "reset with %0d requests waiting, %0d reads and %0d writebacks held",
               env.xbar.outstanding(),
               env.mem.miss_out.size(),
               env.mem.wb_out.size()
               ));
      env.tb_vif.rst_n <= 1'b0;
      tick(cfg.urange(1, 8));
      env.tb_vif.rst_n <= 1'b1;
      wait_init();
      n_full_sent            = 0;
      env.sink.rd_ready_pct  = 100;
      env.sink.wr_ready_pct  = 100;
      env.mem.miss_ready_pct = 100;
      expect_eq("crossbar credits after reset", env.xbar.credits, cfg.queue_depth);
      n_rd0  = env.sink.n_rd;
      n_wr0  = env.sink.n_wr;
      n_pfe0 = env.mon.pfe.size();
      tick(300);
      expect_eq("read returns in 300 idle cycles after reset", env.sink.n_rd - n_rd0, 0);
      expect_eq("write dones in 300 idle cycles after reset", env.sink.n_wr - n_wr0, 0);
      expect_eq("miss requests in 300 idle cycles after reset", env.mem.n_miss, 0);
      expect_eq("writebacks in 300 idle cycles after reset", env.mem.n_wb, 0);
      expect_eq("prefetch events in 300 idle cycles after reset", env.mon.pfe.size() - n_pfe0, 0);
      expect_eq("credit pulses in 300 idle cycles after reset", env.xbar.n_credits, 0);
      foreach (pool[i]) begin
        gib_bank_tb_req r;
        int unsigned    m0;
        m0 = env.mem.misses_of(pool[i]);
        r  = mk_read(pool[i]);
        send(r);
        wait_done(r);
        expect_eq($sformatf("miss requests of line 0x%09h read first after reset", pool[i]),
                  env.mem.misses_of(pool[i]) - m0, 1);
      end
    end
    env.mem.fill_lat_min = 10;
    env.mem.fill_lat_max = 80;
    env.mem.wbd_lat_min  = 10;
    env.mem.wbd_lat_max  = 80;
    random_traffic(pool, none, n, 8);
    finish();
  endtask
endclass
