// gib_test_maint_setway: clean, invalidate and clean-invalidate by set and way under random
//   traffic (Maintenance engine chapter, Commands and their operations; Register block
//   chapter, MAINT_SETWAY).
//
// Function: way D (the last) is reserved for directed lines: the traffic's partition may not
//   allocate into it, the directed partition only into it, so way D of a set holds exactly
//   the directed line written there (checked by the install probe). For targets spread over
//   every bank and over first, middle, last and conflict sets, while random traffic runs on
//   the other ports: a dirty line is cleaned by set and way (written to memory once with the
//   last data, WROTE = 1, a later read hits), cleaned again (nothing written, WROTE = 0),
//   written again and invalidated (nothing written, WROTE = 0, memory unchanged: the dirty
//   data is discarded; the reference model adopts memory's copy and a later read misses and
//   returns it), written again and clean-invalidated (written once, WROTE = 1, a later read
//   misses), and a clean line clean-invalidated (nothing written, a later read misses).
//   Between targets, clean and clean-invalidate by set and way of random ways of the
//   traffic's sets (ERROR = 0; their data checked by the scoreboard). Then a read-back.
// Latency, handshakes: random port and memory timing.
class gib_test_maint_setway extends gib_test_maint_ops;
  function new(gib_tb_env env_i);
    super.new(env_i, "maint_setway");
  endfunction

  virtual task run();
    int unsigned         nb;
    int unsigned         sets;
    int unsigned         dw;
    int unsigned         b;
    int unsigned         s;
    int unsigned         w0;
    int unsigned         tset   [$];
    longint              x;
    logic        [ 31:0] st;
    logic        [511:0] old;
    logic        [511:0] d;
    bit                  missed;
    string               what;
    nb   = env.cfg.num_banks;
    sets = env.cfg.sets_per_bank;
    dw   = env.cfg.num_ways - 1;
    set_random_timing();
    env.mem.set_latency(20, 120, 10, 60);
    build_conflict_lines(2);
    set_part_mask(TPART, all_ways() & ~(16'h1 << dw));
    set_part_mask(DPART, 16'h1 << dw);
    tset = '{0, 3, 4, sets / 2, sets / 2 + 1, sets - 1};
    start_traffic(1'b1);
    env.cycles(500);
    foreach (tset[i]) begin
      for (int unsigned k = 0; k < nb; k++) begin
        b    = (k + i) % nb;
        s    = tset[i];
        x    = dline(b, s, i * nb + k);
        what = $sformatf("bank %0d set %0d", b, s);
        // dirty line, clean by set and way
        dwrite(x, {what, ": write"});
        check_install(x, dw, {what, ": directed write"});
        w0 = mem_writes(x);
        maint_setway(OP_CLEAN, b, s, dw, {what, ": set/way clean"}, st);
        check_status(st, 1'b1, {what, ": set/way clean of a dirty line"});
        wait_writes(x, w0 + 1, {what, ": set/way clean"});
        check_mem_line(x, {what, ": set/way clean"});
        dread_expect(x, 1'b0, {what, ": read after the clean"});
        // the line is clean now: nothing to write
        maint_setway(OP_CLEAN, b, s, dw, {what, ": second set/way clean"}, st);
        check_status(st, 1'b0, {what, ": second set/way clean"});
        // dirty again, invalidate: discarded
        old = mem_line(x);
        dwrite(x, {what, ": second write"});
        env.cycles(2);
        env.model.allow_memory(env.mem, x >> 6, x >> 6);
        maint_setway(OP_INVAL, b, s, dw, {what, ": set/way invalidate"}, st);
        check_status(st, 1'b0, {what, ": set/way invalidate of a dirty line"});
        env.cycles(100);
        check(mem_writes(x) == w0 + 1, $sformatf(
              "%s: set/way invalidate wrote the line %010h to memory", what, x));
        check(mem_line(x) == old, $sformatf("%s: invalidate changed memory line %010h", what, x));
        env.model.adopt_memory(env.mem, x >> 6, x >> 6);
        dread(x, {what, ": read after the invalidate"}, d, missed);
        check(missed, $sformatf("%s: read of invalidated line %010h hit", what, x));
        check(d == old, $sformatf(
              "%s: read of invalidated line %010h: not memory's data (dirty data not discarded)",
              what,
              x
              ));
        check_install(x, dw, {what, ": refill after the invalidate"});
        // dirty again, clean-invalidate
        dwrite(x, {what, ": third write"});
        maint_setway(OP_CLEAN_INVAL, b, s, dw, {what, ": set/way clean-invalidate"}, st);
        check_status(st, 1'b1, {what, ": set/way clean-invalidate of a dirty line"});
        wait_writes(x, w0 + 2, {what, ": set/way clean-invalidate"});
        check_mem_line(x, {what, ": set/way clean-invalidate"});
        dread_expect(x, 1'b1, {what, ": read after the clean-invalidate"});
        // clean line, clean-invalidate: nothing written, line gone
        maint_setway(OP_CLEAN_INVAL, b, s, dw, {what, ": set/way clean-invalidate, clean"}, st);
        check_status(st, 1'b0, {what, ": set/way clean-invalidate of a clean line"});
        dread_expect(x, 1'b1, {what, ": read after the clean-invalidate of a clean line"});
        check(
            mem_writes(x) == w0 + 2, $sformatf(
            "%s: line %010h written %0d times in all, expected %0d", what, x, mem_writes(x), w0 + 2
            ));
        // a way of the traffic's sets
        maint_setway((k % 2 == 0) ? OP_CLEAN : OP_CLEAN_INVAL, $urandom % nb, $urandom % 8,
                     $urandom % dw, {what, ": set/way on a traffic way"}, st);
        check(st[ST_DONE] && !st[ST_ERROR], $sformatf(
              "%s: set/way on a traffic way: status %08h", what, st));
      end
    end
    gib_dv_log::info(name, $sformatf("%0d traffic bursts during the commands", trf_bursts));
    check(trf_bursts > 100, "too little traffic during the set/way commands");
    stop_traffic("traffic");
    env.readback(name);
  endtask
endclass
