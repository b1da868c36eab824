// gib_bank_test_random: random traffic in phases of varying backpressure and memory latency.
//
// Function: reads (some without allocation), partial and full-line writes and prefetches over a
//   pool of lines in three sets, each with more lines than ways (evictions, set conflicts), plus
//   two lines whose fills fail (SLVERR, DECERR) in the same sets. Each phase draws the sink's
//   ready, the memory's readies and latencies and the crossbar's pace; +n=N sets the requests per
//   phase. Every read is checked against the reference, every writeback against the line's
//   writes, and every touched line is read back at the end.
// Latency, handshakes: random ready on every valid/ready interface.
class gib_bank_test_random extends gib_bank_test;
  function new(gib_bank_tb_env e);
    super.new(e);
  endfunction

  function void knobs(int phase);
    int unsigned lat[4];
    env.sink.rd_ready_pct  = (phase % 4 == 0) ? 100 : cfg.urange(20, 90);
    env.sink.wr_ready_pct  = (phase % 4 == 0) ? 100 : cfg.urange(20, 90);
    env.mem.miss_ready_pct = (phase % 3 == 0) ? 100 : cfg.urange(30, 90);
    env.mem.wb_ready_pct   = (phase % 3 == 0) ? 100 : cfg.urange(20, 90);
    lat[0]                 = 3;
    lat[1]                 = 30;
    lat[2]                 = 120;
    lat[3]                 = 400;
    env.mem.fill_lat_min   = lat[phase%3];
    env.mem.fill_lat_max   = lat[phase%3+1];
    env.mem.wbd_lat_min    = lat[(phase+1)%3];
    env.mem.wbd_lat_max    = lat[(phase+1)%3+1];
    env.mem.fill_gap       = (phase % 2 == 0) ? cfg.mem_beats : 1;
    env.xbar.send_pct      = (phase % 2 == 1) ? 100 : cfg.urange(40, 100);
    $display("tb_gib_bank: phase %0d: sink ready %0d/%0d%%, memory ready %0d/%0d%%, fill %0d-%0d",
             phase, env.sink.rd_ready_pct, env.sink.wr_ready_pct, env.mem.miss_ready_pct,
             env.mem.wb_ready_pct, env.mem.fill_lat_min, env.mem.fill_lat_max);
  endfunction

  virtual task run();
    logic [33:0] pool[$];
    logic [33:0] errs[$];
    int          n;
    n = 1500;
    void'($value$plusargs("n=%d", n));
    make_pool(3, cfg.ways + cfg.ways / 2 + 2, pool);
    errs.push_back(make_err_line(cfg.set_of(pool[0]), gib_pkg::RESP_SLVERR));
    errs.push_back(make_err_line(cfg.set_of(pool[pool.size()-1]), gib_pkg::RESP_DECERR));
    for (int ph = 0; ph < 6; ph++) begin
      knobs(ph);
      random_traffic(pool, errs, n, 8, (ph == 2) ? 20 : 0, 4);
      if (ph % 2 == 1) drain(12000);
    end
    env.sink.rd_ready_pct  = 100;
    env.sink.wr_ready_pct  = 100;
    env.mem.miss_ready_pct = 100;
    env.mem.wb_ready_pct   = 100;
    env.mem.fill_lat_min   = 10;
    env.mem.fill_lat_max   = 40;
    env.mem.wbd_lat_min    = 10;
    env.mem.wbd_lat_max    = 40;
    env.xbar.send_pct      = 100;
    finish();
  endtask
endclass
