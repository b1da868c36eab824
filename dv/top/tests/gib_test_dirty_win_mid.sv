// gib_test_dirty_win_mid: a cache-as-RAM window released, or enabled, while a whole-cache clean
//   runs (Bank microarchitecture, Events, status and power: a sweep recounts only if no window
//   was active in any cycle from the bank's take of the operation to its completion; Way
//   lockdown and cache-as-RAM chapter, Maintenance: a clean skips window lines, which stay
//   dirty and counted).
//
// Function: two locked ways; filler lines (one of every set, ordinary ways) and window lines
//   (one of every set, locked ways), all dirty. Phase 1: window 0 active over the window lines
//   (zero-filled by full-line writes); a whole-cache clean is started and, once a quarter of
//   the filler lines have been written back, the window is released keeping its lines: the
//   sets cleaned before the release keep their window lines dirty, the later ones write them
//   back. Phase 2: every line written again with no window active (ordinary dirty lines, the
//   window lines in locked ways); a whole-cache clean is started and window 0 is enabled over
//   them after a quarter of the filler lines: the later sets keep their window lines dirty.
//   After each clean: every bank holding a line not written back reads PWR_STATUS.CLEAN 0,
//   the others 1; the window is released (phase 2) and a clean-first quiesce is accepted with
//   every line in memory at QACCEPTn low. Premises checked: the register write lands while
//   the clean is running (MAINT_STATUS.BUSY after it), and each phase leaves at least one
//   window line dirty and writes at least one back. In phase 2 the reference model takes the
//   window as active once the clean has ended and memory is quiet (a pass before the enable
//   may write its line back after it: chapter, Ordering); the test itself bounds the window
//   lines written back after the enable to the victim entries and passes past T2 then.
// Latency, handshakes: as gib_test_dirty_base.
class gib_test_dirty_win_mid extends gib_test_dirty_base;
  function new(gib_tb_env env_i);
    super.new(env_i, "dirty_win_mid");
  endfunction

  // Whole-cache clean with a CAR_CTRL(0) write (EN = en) after a quarter of the filler lines
  // have been written back; returns the window lines still dirty
  task clean_with_car_write(bit en, string what, ref longint d[$]);
    int unsigned        cw   [$];
    int unsigned        ce   [$];
    int unsigned        cf   [$];
    int unsigned        late;
    longint             df   [$];
    longint             w0;
    bit                 ok;
    bit                 busy;
    logic        [31:0] st;
    wr_counts(lw, cw);
    wr_counts(lf, cf);
    w0 = env.sb.mem_wr_bursts;
    maint_start(OP_CLEAN, KIND_ALL, what);
    wait_progress(w0, longint'(lf.size() / 4), 400000, {what, ": clean under way"}, ok);
    if (en) begin
      // The reference model takes the window as active from the clean's end: the writebacks
      // of the passes that came before the enable may still reach memory after it
      wr_ok(car_reg(R_CAR_CTRL0, 0), CAR_EN, {what, ": enable window 0"});
      wr_counts(lw, ce);
    end else begin
      car_release_keep(0, 1'b0, {what, ": release window 0 keeping its lines"});
    end
    maint_busy(busy);
    check(busy, $sformatf(
          "%s: premise: the whole-cache clean had completed before the CAR_CTRL write", what));
    maint_wait(what, st);
    check(st[ST_WROTE] && !st[ST_ERROR] && !st[ST_LOCKED], $sformatf(
          "%s: MAINT_STATUS %08h (WROTE only expected)", what, st));
    mem_settle(what);
    if (en) begin
      // Window lines written back after the enable: only the passes already past T2 then,
      // and their victim entries, at most (victim entries + T2 to T4) a bank
      late = 0;
      foreach (lw[i]) if (mem_writes(lw[i]) != ce[i]) late++;
      check(late <= env.cfg.num_banks * (env.cfg.victims_per_bank + 3), $sformatf(
            "%s: %0d window lines written back after the window was enabled", what, late));
      gib_dv_log::info(name, $sformatf(
                       "%s: %0d window lines written back after the enable", what, late));
      lk.window_on(0, wbase, way_log2);
    end
    still_dirty(lf, cf, df);
    check(df.size() == 0, $sformatf(
          "%s: %0d filler lines not written back by the clean", what, df.size()));
    still_dirty(lw, cw, d);
    gib_dv_log::info(name, $sformatf(
                     "%s: %0d of %0d window lines left dirty", what, d.size(), lw.size()));
    check(d.size() > 0, $sformatf(
          "%s: premise: no window line was left dirty (the window was not active in any pass)", what
          ));
    check(d.size() < lw.size(), $sformatf(
          "%s: premise: every window line was left dirty (no pass ran without the window)", what));
    check_pwr_clean_lines(d, {what, ": after the clean"});
  endtask

  virtual task run();
    longint d       [$];
    longint none    [$];
    bit     refused;
    setup();
    // ---- phase 1: window active at the start, released during the clean
    write_spread(lf, "filler lines");
    car_on(0, wbase, way_log2, "window 0");
    write_spread(lw, "window lines");
    check_pwr_clean_lines(lall, "phase 1 dirty");
    clean_with_car_write(1'b0, "phase 1 (release during the clean)", d);
    quiesce_clean_first(lall, "phase 1");
    check_pwr_clean_lines(none, "phase 1 after the quiesce");
    // ---- phase 2: no window at the start, enabled during the clean
    write_spread(lf, "filler lines again");
    write_spread(lw, "window lines again, no window active");
    check_pwr_clean_lines(lall, "phase 2 dirty");
    clean_with_car_write(1'b1, "phase 2 (enable during the clean)", d);
    car_release_keep(0, 1'b0, "phase 2: release window 0 keeping its lines");
    check_pwr_clean_lines(d, "phase 2 after the release");
    quiesce_clean_first(lall, "phase 2");
    check_pwr_clean_lines(none, "phase 2 after the quiesce");
    read_lines_spread(lall, "read-back of every line");
    lock_ways(16'h0, "unlock", refused);
    env.readback(name);
  endtask
endclass
