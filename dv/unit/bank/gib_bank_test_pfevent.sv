// gib_bank_test_pfevent: prefetch events of the bank (Interfaces, prefetch event, event kinds,
//   time stamps and the no-prefetch hint).
//
// Function: one request at a time. A demand read miss with no_prefetch set sends neither
//   PFE_DEMAND_MISS nor PFE_DEMAND_FILL, and its hit later no PFE_DEMAND_HIT_NOPF. A demand
//   read merging into a pending demand MSHR sends no second PFE_DEMAND_MISS (only an
//   allocation does), and the fill one PFE_DEMAND_FILL. A prefetched
//   line that is evicted unused sends PFE_PF_USELESS. A demand read that merges into a pending
//   prefetch MSHR sends PFE_PF_USEFUL at the merge and PFE_DEMAND_FILL at the fill, and the line
//   is installed with its prefetched bit clear: the next demand hit sends PFE_DEMAND_HIT_NOPF, no
//   PFE_PF_FIRST_HIT. A demand hit with no_prefetch set on a prefetched line sends PFE_PF_USEFUL
//   only, and clears the bit (a later hit sends PFE_DEMAND_HIT_NOPF).
// Latency, handshakes: sink ready held high.
class gib_bank_test_pfevent extends gib_bank_test;
  function new(gib_bank_tb_env e);
    super.new(e);
  endfunction

  task do_req(gib_bank_tb_req r);
    send(r);
    wait_done(r);
    wait_idle();
  endtask

  function gib_bank_tb_req rd(logic [33:0] la, bit nopf);
    gib_bank_tb_req r;
    r                  = mk_read(la);
    r.flit.no_prefetch = nopf;
    return r;
  endfunction

  function void expect_events(logic [33:0] la, gib_pkg::pf_event_e kind, int unsigned n,
                              string when);
    expect_eq($sformatf("%s events for line 0x%09h %s", kind.name(), la, when), env.mon.n_pfe(
              kind, la), n);
  endfunction

  virtual task run();
    for (int i = 0; i < 3; i++) begin
      logic           [33:0] la;
      int unsigned           set;
      gib_bank_tb_req        p;
      // No-prefetch hint: no training events
      la = fresh_line(rnd_set());
      do_req(rd(la, 1'b1));
      do_req(rd(la, 1'b1));
      expect_events(la, gib_pkg::PFE_DEMAND_MISS, 0, "after a no-prefetch miss");
      expect_events(la, gib_pkg::PFE_DEMAND_FILL, 0, "after a no-prefetch miss");
      expect_events(la, gib_pkg::PFE_DEMAND_HIT_NOPF, 0, "after a no-prefetch hit");
      // A demand merge into a demand MSHR is no demand miss event
      la                 = fresh_line(rnd_set());
      env.mem.hold_fills = 1'b1;
      send(rd(la, 1'b0));
      while (env.mem.misses_of(la) == 0) tick();
      tick(4);
      send(rd(la, 1'b0));
      tick(20);
      env.mem.hold_fills = 1'b0;
      drain();
      wait_idle();
      expect_events(la, gib_pkg::PFE_DEMAND_MISS, 1, "after a miss and a merged demand read");
      expect_events(la, gib_pkg::PFE_DEMAND_FILL, 1, "after a miss and a merged demand read");
      // A prefetched line evicted unused
      set = rnd_set();
      la  = fresh_line(set);
      p   = mk_pf(la);
      send(p);
      tick(4);
      wait_idle();
      expect_eq($sformatf("miss requests for a prefetch of line 0x%09h", la), env.mem.misses_of(la),
                1);
      for (
          int k = 0; k < 4 * int'(cfg.ways) && env.mon.n_pfe(gib_pkg::PFE_PF_USELESS, la) == 0; k++
      )
      do_req(rd(fresh_line(set), 1'b1));
      expect_events(la, gib_pkg::PFE_PF_USELESS, 1, "after other lines of its set evicted it");
      // A demand read merging into a pending prefetch MSHR
      la                 = fresh_line(rnd_set());
      env.mem.hold_fills = 1'b1;
      send(mk_pf(la));
      while (env.mem.misses_of(la) == 0) tick();
      tick(4);
      send(rd(la, 1'b0));
      tick(20);
      expect_events(la, gib_pkg::PFE_PF_USEFUL, 1, "after a demand merged into its prefetch");
      expect_events(la, gib_pkg::PFE_DEMAND_FILL, 0, "before the fill");
      env.mem.hold_fills = 1'b0;
      drain();
      wait_idle();
      expect_events(la, gib_pkg::PFE_DEMAND_FILL, 1, "after the fill of a merged prefetch");
      do_req(rd(la, 1'b0));
      expect_events(la, gib_pkg::PFE_DEMAND_HIT_NOPF, 1, "on a hit after a merged prefetch");
      expect_events(la, gib_pkg::PFE_PF_FIRST_HIT, 0, "on a hit after a merged prefetch");
      // A no-prefetch demand hit on a prefetched line
      la = fresh_line(rnd_set());
      send(mk_pf(la));
      tick(4);
      wait_idle();
      do_req(rd(la, 1'b1));
      expect_events(la, gib_pkg::PFE_PF_USEFUL, 1, "on a no-prefetch hit of a prefetched line");
      expect_events(la, gib_pkg::PFE_PF_FIRST_HIT, 0, "on a no-prefetch hit of a prefetched line");
      do_req(rd(la, 1'b0));
      expect_events(la, gib_pkg::PFE_DEMAND_HIT_NOPF, 1, "on a hit after the bit was cleared");
      expect_events(la, gib_pkg::PFE_PF_FIRST_HIT, 0, "on a hit after the bit was cleared");
    end
    finish();
  endtask
endclass
