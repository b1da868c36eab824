// gib_bank_test_atomic: AXI5 atomics at the bank against the atomic reference.
//
// Function: one at a time on present lines, every AtomicStore and AtomicLoad operation in both
//   endiannesses and all four sizes, AtomicSwap in all four sizes, AtomicCompare in all five
//   sizes with the target in the lower and the upper half of its container, each with a
//   matching and a mismatching compare value (the matching one taken from the reference image);
//   each returns the line as it was before it (Load, Swap, Compare) and answers OKAY, and the
//   line is read back. Then an atomic that misses (it allocates an MSHR without target data and
//   executes first after the fill), an atomic behind a pending read miss of its line (it holds
//   until the fill is written), and an atomic to a dirty line whose victim waits in the victim
//   buffer for its write response (it holds until then). Then the dirty state after a compare
//   (the reference decides whether it writes): a mismatching AtomicCompare on a clean line, then
//   the line evicted by misses to its set: no writeback, and a later read misses; a matching
//   one, evicted: one writeback, of the swapped line. Then random traffic with atomics mixed
//   among reads and writes on a few lines of one set, with random backpressure.
// Latency, handshakes: sink ready held high in the directed part.
class gib_bank_test_atomic extends gib_bank_test;
  function new(gib_bank_tb_env e);
    super.new(e);
  endfunction

  task do_req(gib_bank_tb_req r);
    send(r);
    wait_done(r);
  endtask

  // An atomic at the given offset, its compare value made to match the line when hit is set
  task one(logic [33:0] la, logic [5:0] atop, int unsigned size, int unsigned off, bit hit);
    gib_bank_tb_req r;
    r = mk_atomic(la, atop, size, off);
    if (atop == gib_pkg::ATOP_COMPARE) begin
      logic [511:0] cur;
      cur = env.ref_m.get(la).cur;
      if (hit) begin
        for (int i = 0; i < (1 << size) / 2; i++) r.wdata.data[(off+i)*8+:8] = cur[(off+i)*8+:8];
      end else begin
        r.wdata.data[off*8+:8] = cur[off*8+:8] ^ 8'h01;
      end
    end
    do_req(r);
    if (atop == gib_pkg::ATOP_COMPARE)
      expect_true($sformatf(
                  "AtomicCompare size %0d offset %0d compare %s as built",
                  size,
                  off,
                  hit ? "matches" : "differs"
                  ), r.writes == hit);
  endtask

  function int unsigned rnd_off(int unsigned n);
    return (cfg.rnd() % (64 / n)) * n;
  endfunction

  virtual task run();
    logic [33:0] las[$];
    for (int i = 0; i < 3; i++) begin
      las.push_back(fresh_line(rnd_set()));
      do_req(mk_read(las[i]));
    end
    // AtomicStore and AtomicLoad: every operation, endianness and size
    for (int t = 0; t < 2; t++) begin
      for (int op = 0; op < 8; op++) begin
        for (int e = 0; e < 2; e++) begin
          for (int unsigned s = 0; s < 4; s++) begin
            logic [5:0] atop;
            atop = {(t == 0) ? gib_pkg::ATOP_TYPE_STORE : gib_pkg::ATOP_TYPE_LOAD, 1'(e), 3'(op)};
            one(las[cfg.rnd()%las.size()], atop, s, rnd_off(1 << s), 1'b0);
          end
        end
      end
    end
    // AtomicSwap, every size
    for (int unsigned s = 0; s < 4; s++)
      one(las[cfg.rnd()%las.size()], gib_pkg::ATOP_SWAP, s, rnd_off(1 << s), 1'b0);
    // AtomicCompare: every size, lower and upper half, match and mismatch
    for (int unsigned s = 1; s < 6; s++) begin
      for (int half = 0; half < 2; half++) begin
        for (int m = 0; m < 2; m++) begin
          int unsigned off;
          off = rnd_off(1 << s) + half * ((1 << s) / 2);
          one(las[cfg.rnd()%las.size()], gib_pkg::ATOP_COMPARE, s, off, m == 1);
        end
      end
    end
    foreach (las[i]) do_req(mk_read(las[i]));
    holds();
    compare_dirty();
    mixed();
    finish();
  endtask

  // Atomic that misses, atomic behind a pending fill, atomic behind a victim in the buffer
  task holds();
    logic           [33:0] la;
    int unsigned           set;
    gib_bank_tb_req        r;
    gib_bank_tb_req        a;
    longint                t0;
    for (int i = 0; i < 4; i++) begin
      // Miss: the atomic allocates, then executes first on the filled line
      la = fresh_line(rnd_set());
      a  = mk_rnd_atomic(la);
      send(a);
      send(mk_read(la));
      send(mk_write(la));
      drain();
      expect_eq($sformatf("miss requests for an atomic miss to line 0x%09h", la), env.mem.misses_of(
                la), 1);
      // Behind a pending read miss
      la                 = fresh_line(rnd_set());
      env.mem.hold_fills = 1'b1;
      r                  = mk_read(la);
      send(r);
      send(mk_write(la));
      a = mk_rnd_atomic(la);
      send(a);
      send(mk_read(la));
      tick(60);
      expect_true("an atomic behind a held fill of its line is not answered before the fill",
                  !a.got_wr);
      env.mem.hold_fills = 1'b0;
      drain();
      expect_eq($sformatf("miss requests for line 0x%09h (read miss, atomic held)", la),
                env.mem.misses_of(la), 1);
    end
    // Behind a dirty victim that waits for its write response
    env.mem.wbd_lat_min = 300;
    env.mem.wbd_lat_max = 300;
    set                 = rnd_set();
    la                  = fresh_line(set);
    do_req(mk_write(la));
    for (int k = 0; k < 4 * int'(cfg.ways) + 8 && !env.mem.t_wb_of.exists(la); k++) begin
      do_req(mk_read(fresh_line(set)));
      tick(2);
    end
    expect_true($sformatf("writeback of dirty line 0x%09h after other lines of its set", la),
                env.mem.t_wb_of.exists(la));
    t0 = cfg.cyc;
    a  = mk_rnd_atomic(la);
    send(a);
    wait_done(a, 3000);
    expect_true($sformatf(
                "the atomic to line 0x%09h completed after its victim's write response", la),
                env.mem.t_wbd_of.exists(la) && a.t_wr > env.mem.t_wbd_of[la]);
    drain();
    env.mem.wbd_lat_min = 10;
    env.mem.wbd_lat_max = 80;
  endtask

  // Misses to the set of la (fresh lines) until la has been evicted: returns the reads sent
  task evict(logic [33:0] la, int unsigned set);
    for (int k = 0; k < 2 * int'(cfg.ways) + 4; k++) do_req(mk_read(fresh_line(set)));
    drain();
  endtask

  // A compare on a clean resident line, its line then evicted: the reference gives whether the
  // compare writes (dirties) the line, and the image a writeback must carry
  task compare_dirty();
    for (int m = 0; m < 2; m++) begin
      logic           [ 33:0] la;
      logic           [511:0] img;
      int unsigned            set;
      int unsigned            s;
      int unsigned            off;
      int unsigned            wb0;
      int unsigned            miss0;
      bit                     wb_seen;
      gib_bank_tb_req         r;
      set = rnd_set();
      la  = fresh_line(set);
      do_req(mk_read(la));
      expect_true($sformatf("line 0x%09h clean in the reference after its read", la),
                  !env.ref_m.get(la).maybe_dirty());
      s   = cfg.urange(1, 5);
      off = rnd_off(1 << s);
      one(la, gib_pkg::ATOP_COMPARE, s, off, m == 1);
      expect_eq($sformatf("reference: compare %s writes line 0x%09h", m ? "match" : "mismatch", la),
                int'(env.ref_m.get(la).maybe_dirty()), m);
      img     = env.ref_m.get(la).cur;
      wb0     = env.ref_m.get(la).n_wb;
      wb_seen = env.mem.t_wb_of.exists(la);
      miss0   = env.mem.misses_of(la);
      evict(la, set);
      r = mk_read(la);
      do_req(r);
      expect_eq($sformatf("line 0x%09h read again after the misses to its set (evicted)", la),
                int'(env.mem.misses_of(la)), int'(miss0) + 1);
      if (m == 0) begin
        expect_true($sformatf("no writeback of clean line 0x%09h after a failed compare", la),
                    env.ref_m.get(la).n_wb == wb0 && !wb_seen && !env.mem.t_wb_of.exists(la));
      end else begin
        expect_eq($sformatf("writebacks of line 0x%09h after a matching compare", la),
                  int'(env.ref_m.get(la).n_wb), int'(wb0) + 1);
        expect_true($sformatf("writeback of line 0x%09h carries the swapped line", la),
                    env.mem.read_image(la) == img);
      end
      expect_true($sformatf("line 0x%09h read back as the reference after its eviction", la),
                  r.done());
    end
  endtask

  // Random traffic with atomics on a few lines of one set
  task mixed();
    logic        [33:0] pool[$];
    int unsigned        set;
    int                 n;
    n = 600;
    void'($value$plusargs("n=%d", n));
    set = rnd_set();
    for (int i = 0; i < int'(cfg.ways) + 2; i++) pool.push_back(fresh_line(set));
    env.sink.rd_ready_pct = 70;
    env.sink.wr_ready_pct = 70;
    env.mem.fill_lat_min  = 5;
    env.mem.fill_lat_max  = 60;
    for (int i = 0; i < n; i++) begin
      logic [33:0] la;
      while (env.xbar.q.size() >= 8) tick();
      la = pool[cfg.rnd()%pool.size()];
      if (cfg.chance(30)) send(mk_rnd_atomic(la));
      else send(rnd_req(la, 1'b0));
    end
    drain();
    env.sink.rd_ready_pct = 100;
    env.sink.wr_ready_pct = 100;
  endtask
endclass
