// gib_bank_test_set: same-set conflicts in the pipeline.
//
// Function: back-to-back flits to different lines of one set (misses allocating and choosing
//   victims, partial-write hits taking two passes, reads) with short fill latencies and fills in
//   every cycle, so that younger passes meet older passes to the same set in T1 to T4 and
//   replay; every read is checked against the reference.
// Latency, handshakes: crossbar sends whenever it holds a credit.
class gib_bank_test_set extends gib_bank_test;
  function new(gib_bank_tb_env e);
    super.new(e);
  endfunction

  virtual task run();
    logic        [33:0] pool[$];
    logic        [33:0] none[$];
    int                 n;
    int unsigned        set;
    n = 3000;
    void'($value$plusargs("n=%d", n));
    make_pool(1, cfg.ways * 2, pool);
    env.mem.fill_lat_min = 2;
    env.mem.fill_lat_max = 12;
    env.mem.fill_gap     = 1;
    env.mem.wbd_lat_min  = 2;
    env.mem.wbd_lat_max  = 20;
    pf_pct               = 10;
    random_traffic(pool, none, n / 2, 10);
    drain();
    // Lines present: writes and reads hitting different ways of the set back to back
    pool.delete();
    set = rnd_set();
    for (int i = 0; i < int'(cfg.ways); i++) pool.push_back(fresh_line(set));
    wr_full_pct = 0;
    random_traffic(pool, none, n / 2, 10);
    finish();
  endtask
endclass
