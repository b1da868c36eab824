// gib_bank_test_vbfull: a miss whose dirty victim finds the victim buffer full replays
//   (Ordering and hazards, victim way reserved at MSHR allocation; hazards that send a request
//   to the replay queue).
//
// Function: with the memory's write responses held, every way of a set is made dirty by partial
//   write misses, then CFG.victims_per_bank more write misses to the set each evict a dirty line
//   into the victim buffer, which is then full (memory holds that many writebacks) and reports
//   vb_high_water. A read miss to the set, whose victim can only be dirty, then makes no miss
//   request while the write responses are held (it replays), and no writeback beyond the
//   buffer's entries is sent; a read of a line of another set still hits meanwhile. Once the
//   write responses are released the read completes with one miss request. Repeated in a few
//   sets.
// Latency, handshakes: sink ready held high.
class gib_bank_test_vbfull extends gib_bank_test;
  function new(gib_bank_tb_env e);
    super.new(e);
  endfunction

  task do_req(gib_bank_tb_req r);
    send(r);
    wait_done(r);
  endtask

  virtual task run();
    logic [33:0] other;
    bit          set_used[int unsigned];
    other                       = fresh_line(rnd_set());
    set_used[cfg.set_of(other)] = 1'b1;
    do_req(mk_read(other));
    for (int rep = 0; rep < 3; rep++) begin
      int unsigned           set;
      logic           [33:0] la;
      gib_bank_tb_req        r;
      gib_bank_tb_req        h;
      longint                t0;
      int unsigned           m0;
      // A set not used before: its ways are all invalid
      do set = rnd_set(); while (set_used.exists(set));
      set_used[set]    = 1'b1;
      env.mem.hold_wbd = 1'b1;
      for (int i = 0; i < int'(cfg.ways); i++) do_req(mk_write(fresh_line(set)));
      for (int i = 0; i < int'(cfg.victims); i++) do_req(mk_write(fresh_line(set)));
      t0 = cfg.cyc;
      while (env.mem.wb_out.size() < cfg.victims && cfg.cyc - t0 < 500) tick();
      expect_eq("writebacks held by memory after evictions of dirty lines", env.mem.wb_out.size(),
                cfg.victims);
      tick(4);
      expect_true("vb_high_water high with the victim buffer full",
                  env.tb_vif.vb_high_water === 1'b1);
      la = fresh_line(set);
      r  = mk_read(la);
      send(r);
      tick(100);
      expect_eq($sformatf(
                "miss requests of line 0x%09h whose dirty victim finds the buffer full", la),
                env.mem.misses_of(la), 0);
      expect_true("the read whose victim finds the buffer full is not answered", !r.done());
      expect_eq("writebacks held by memory with the buffer full", env.mem.wb_out.size(),
                cfg.victims);
      m0 = env.mem.misses_of(other);
      h  = mk_read(other);
      do_req(h);
      expect_eq($sformatf("miss requests of line 0x%09h of another set meanwhile", other),
                env.mem.misses_of(other), m0);
      env.mem.hold_wbd = 1'b0;
      wait_done(r);
      expect_eq($sformatf("miss requests of line 0x%09h after the write responses", la),
                env.mem.misses_of(la), 1);
      drain();
    end
    finish();
  endtask
endclass
