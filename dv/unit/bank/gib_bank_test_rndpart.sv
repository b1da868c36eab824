// gib_bank_test_rndpart: random traffic under narrow partition way masks.
//
// Function: every partition gets a random mask of one to three ways (some partitions share
//   ways), so that misses often find every way of their partition reserved by pending fills
//   and replay until a fill is written, and dirty victims are frequent. Reads (some without
//   allocation), partial and full-line writes and prefetches over a pool of lines in two sets,
//   with random fill and write-response latencies and random backpressure, in three phases
//   with new masks each (masks change only while the bank is idle). Every read is checked
//   against the reference, every writeback against the line's writes; nothing may hang.
// Latency, handshakes: random ready on every valid/ready interface.
class gib_bank_test_rndpart extends gib_bank_test;
  function new(gib_bank_tb_env e);
    super.new(e);
  endfunction

  function void new_masks();
    for (int p = 0; p < int'(cfg.parts); p++) begin
      logic        [15:0] m;
      int unsigned        n;
      m = '0;
      n = cfg.urange(1, 3);
      for (int k = 0; k < int'(n); k++) m[cfg.rnd()%cfg.ways] = 1'b1;
      env.regs.part_way_mask[p] = m;
      $display("tb_gib_bank: partition %0d way mask 0x%04h", p, m);
    end
    env.set_regs();
  endfunction

  virtual task run();
    logic [33:0] pool[$];
    logic [33:0] none[$];
    int          n;
    n = 800;
    void'($value$plusargs("n=%d", n));
    make_pool(2, cfg.ways + 4, pool);
    pf_pct = 10;
    for (int ph = 0; ph < 3; ph++) begin
      new_masks();
      tick(2);
      env.sink.rd_ready_pct  = cfg.urange(50, 100);
      env.sink.wr_ready_pct  = cfg.urange(50, 100);
      env.mem.miss_ready_pct = cfg.urange(50, 100);
      env.mem.wb_ready_pct   = cfg.urange(30, 100);
      env.mem.fill_lat_min   = 5;
      env.mem.fill_lat_max   = 40 + 100 * ph;
      env.mem.wbd_lat_min    = 5;
      env.mem.wbd_lat_max    = 40 + 150 * ph;
      random_traffic(pool, none, n, 8);
      drain(12000);
      wait_idle();
    end
    env.sink.rd_ready_pct  = 100;
    env.sink.wr_ready_pct  = 100;
    env.mem.miss_ready_pct = 100;
    env.mem.wb_ready_pct   = 100;
    finish();
  endtask
endclass
