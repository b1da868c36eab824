// gib_bank_test_pfinsert: insertion level of prefetch fills (Interfaces, prefetch request:
//   insert, the pseudo-LRU state given to the filled line).
//
// Function: one request at a time in a set filled with demand lines (no invalid way, no fill
//   pending). A prefetch filled with INSERT_LRU is the set's pseudo-LRU line, so the next demand
//   miss to the set evicts it unused (PFE_PF_USELESS for it, and a later read of it misses). A
//   prefetch filled with INSERT_MRU is the most recently used line, so the next demand miss
//   evicts another line and the prefetched line still hits (PFE_PF_FIRST_HIT).
// Latency, handshakes: sink ready held high.
class gib_bank_test_pfinsert extends gib_bank_test;
  function new(gib_bank_tb_env e);
    super.new(e);
  endfunction

  task do_req(gib_bank_tb_req r);
    send(r);
    wait_done(r);
    wait_idle();
  endtask

  virtual task run();
    bit set_used[int unsigned];
    for (int i = 0; i < 6; i++) begin
      int unsigned           set;
      logic           [33:0] p;
      gib_bank_tb_req        r;
      bit                    lru;
      int unsigned           m0;
      lru = (i % 2 == 0);
      do set = rnd_set(); while (set_used.exists(set));
      set_used[set] = 1'b1;
      for (int k = 0; k < int'(cfg.ways); k++) do_req(mk_read(fresh_line(set)));
      p = fresh_line(set);
      send(mk_pf(p, lru ? gib_pkg::INSERT_LRU : gib_pkg::INSERT_MRU));
      tick(4);
      wait_idle();
      expect_eq($sformatf("miss requests of prefetched line 0x%09h", p), env.mem.misses_of(p), 1);
      do_req(mk_read(fresh_line(set)));
      expect_eq($sformatf(
                "PFE_PF_USELESS events of line 0x%09h prefetched with %s after one miss",
                p,
                lru ? "INSERT_LRU" : "INSERT_MRU"
                ), env.mon.n_pfe(gib_pkg::PFE_PF_USELESS, p), lru ? 1 : 0);
      m0                 = env.mem.misses_of(p);
      r                  = mk_read(p);
      r.flit.no_prefetch = 1'b0;
      do_req(r);
      expect_eq($sformatf(
                "miss requests of line 0x%09h prefetched with %s, read after one miss",
                p,
                lru ? "INSERT_LRU" : "INSERT_MRU"
                ), env.mem.misses_of(p) - m0, lru ? 1 : 0);
      if (!lru)
        expect_eq($sformatf("PFE_PF_FIRST_HIT events of line 0x%09h", p), env.mon.n_pfe(
                  gib_pkg::PFE_PF_FIRST_HIT, p), 1);
    end
    finish();
  endtask
endclass
