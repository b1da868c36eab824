// gib_bank_test_pfdrop: prefetch drop on a hit and on a pending miss; prefetch fill and use.
//
// Function: a prefetch of a present line is dropped: one perf pf_dropped pulse and no miss
//   request. A prefetch of a line with a pending MSHR is dropped too, and so is a prefetch of a
//   dirty line evicted into the victim buffer whose write response is held back. A prefetch of
//   a fresh line makes one miss request; its fill installs the line, so a later demand read
//   hits with the hit latency, without a miss request, and sends PFE_PF_FIRST_HIT.
// Latency, handshakes: sink ready held high.
class gib_bank_test_pfdrop extends gib_bank_test;
  function new(gib_bank_tb_env e);
    super.new(e);
  endfunction

  virtual task run();
    for (int i = 0; i < 4; i++) begin
      logic           [33:0] la;
      gib_bank_tb_req        r;
      longint                d0;
      // Drop on a hit
      la = fresh_line(rnd_set());
      r  = mk_read(la);
      send(r);
      wait_done(r);
      wait_idle();
      d0 = env.mon.n_pf_drop;
      send(mk_pf(la));
      tick(20);
      wait_idle();
      expect_eq($sformatf("pf_dropped pulses for a prefetch of present line 0x%09h", la),
                env.mon.n_pf_drop - d0, 1);
      expect_eq($sformatf("miss requests for line 0x%09h after a prefetch hit", la),
                env.mem.misses_of(la), 1);
      // Drop on a pending MSHR
      la                 = fresh_line(rnd_set());
      env.mem.hold_fills = 1'b1;
      r                  = mk_read(la);
      send(r);
      while (env.mem.misses_of(la) == 0 && !r.done()) tick();
      tick(4);
      d0 = env.mon.n_pf_drop;
      send(mk_pf(la));
      tick(30);
      expect_eq($sformatf("pf_dropped pulses for a prefetch of line 0x%09h with a pending miss", la
                ), env.mon.n_pf_drop - d0, 1);
      env.mem.hold_fills = 1'b0;
      wait_idle();
      expect_eq($sformatf("miss requests for line 0x%09h (demand miss, prefetch dropped)", la),
                env.mem.misses_of(la), 1);
      // Drop on a line in the victim buffer
      begin
        int unsigned set;
        set = rnd_set();
        la  = fresh_line(set);
        r   = mk_write(la);
        send(r);
        wait_done(r);
        env.mem.hold_wbd = 1'b1;
        for (int k = 0; k < 4 * int'(cfg.ways) + 8 && !env.mem.t_wb_of.exists(la); k++) begin
          r = mk_read(fresh_line(set));
          send(r);
          wait_done(r);
        end
        expect_true($sformatf("writeback of dirty line 0x%09h after other lines of its set", la),
                    env.mem.t_wb_of.exists(la));
        d0 = env.mon.n_pf_drop;
        send(mk_pf(la));
        tick(30);
        expect_eq($sformatf(
                  "pf_dropped pulses for a prefetch of line 0x%09h in the victim buffer", la),
                  env.mon.n_pf_drop - d0, 1);
        expect_eq($sformatf("miss requests for line 0x%09h while its writeback waits", la),
                  env.mem.misses_of(la), 1);
        env.mem.hold_wbd = 1'b0;
        wait_idle();
      end
      // Prefetch of a fresh line, then a demand hit
      la = fresh_line(rnd_set());
      d0 = env.mon.n_pf_drop;
      send(mk_pf(la, (i % 2) ? gib_pkg::INSERT_LRU : gib_pkg::INSERT_MRU));
      tick(4);
      wait_idle();
      expect_eq($sformatf("miss requests for a prefetch of fresh line 0x%09h", la),
                env.mem.misses_of(la), 1);
      expect_eq("pf_dropped pulses for a prefetch of a fresh line", env.mon.n_pf_drop - d0, 0);
      r                  = mk_read(la);
      r.flit.no_prefetch = 1'b0;
      send(r);
      wait_done(r);
      wait_idle();
      expect_eq($sformatf("miss requests for line 0x%09h after a demand read of it", la),
                env.mem.misses_of(la), 1);
      expect_eq("demand hit on a prefetched line: half 0 cycle after req_i.valid",
                r.t_rd[0] - r.t_send, 6);
      expect_eq($sformatf("PFE_PF_FIRST_HIT events for prefetched line 0x%09h", la), env.mon.n_pfe(
                gib_pkg::PFE_PF_FIRST_HIT, la), 1);
    end
    finish();
  endtask
endclass
