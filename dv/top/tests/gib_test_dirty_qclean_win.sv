// gib_test_dirty_qclean_win: a cache-as-RAM window enabled and released again while a
//   clean-first quiesce runs its whole-cache clean (power controller specification, Quiesce
//   sequence: with the clean-first policy the dirty lines have been written to memory before
//   QACCEPTn falls; Way lockdown and cache-as-RAM chapter, Q-channel and locked dirty lines:
//   no dirty line is lost, a clean-first request is denied while a window is active, and a
//   clean never writes a window line back).
//
// Function: two locked ways; filler lines (one of every set, ordinary ways) and locked lines
//   at window 0's addresses (one of every set, zero-filled through the window, which is then
//   released keeping them), all dirty. Clean-first policy, QREQn low: the sequencer drains and
//   starts the whole-cache clean. Once a quarter of the filler lines have been written back,
//   CAR_CTRL(0).EN is written 1 (the remaining sets' locked lines become window lines, which
//   the clean skips); after another quarter, EN is written 0 (the lines are ordinary dirty
//   lines again). Expected: the request is denied (a window was active during the clean), or
//   it is accepted with every line in memory at QACCEPTn low. After the exit, every bank
//   holding a line not written back reads PWR_STATUS.CLEAN 0. Premises checked: both
//   CAR_CTRL writes complete while the request is pending (no QACCEPTn low, no QDENY yet).
// Latency, handshakes: as gib_test_dirty_base; QREQn held low by a forked request.
class gib_test_dirty_qclean_win extends gib_test_dirty_base;
  function new(gib_tb_env env_i);
    super.new(env_i, "dirty_qclean_win");
  endfunction

  function bit q_pending();
    return env.qch.vif.qacceptn === 1'b1 && env.qch.vif.qdeny === 1'b0;
  endfunction

  virtual task run();
    int unsigned        cw       [$];
    longint             d        [$];
    longint             none     [$];
    longint             w0;
    bit                 ok;
    bit                 accepted;
    bit                 q_done;
    bit                 refused;
    int unsigned        bad;
    logic        [31:0] st;
    setup();
    write_spread(lf, "filler lines");
    car_on(0, wbase, way_log2, "window 0");
    write_spread(lw, "window lines");
    car_release_keep(0, 1'b0, "release window 0 keeping its lines");
    check_pwr_clean_lines(lall, "dirty before the quiesce");
    set_policy(1'b1);
    wr_counts(lw, cw);
    w0       = env.sb.mem_wr_bursts;
    accepted = 1'b0;
    q_done   = 1'b0;
    fork
      begin
        env.qch.request_quiesce(800000, accepted);
        q_done = 1'b1;
      end
    join_none
    wait_progress(w0, longint'(lf.size() / 4), 400000, "quiesce clean under way", ok);
    // The reference model is not told of this short activity: writebacks of passes before the
    // enable may reach memory while it lasts, and after the release the lines are ordinary
    wr_ok(car_reg(R_CAR_CTRL0, 0), CAR_EN, "enable window 0 during the quiesce clean");
    check(q_pending(), "premise: the request ended before the window was enabled");
    wait_progress(w0, longint'(lf.size() / 2), 400000, "quiesce clean with the window active", ok);
    car_release_keep(0, 1'b1, "release window 0 (EN 0) during the quiesce clean");
    check(q_pending(), "premise: the request ended before the window was released");
    wait (q_done);
    if (!accepted && env.qch.vif.qdeny === 1'b1) begin
      gib_dv_log::info(name, "denied: a window was active during the quiesce clean");
    end else begin
      check(accepted, "clean-first quiesce neither accepted nor denied");
      still_dirty(lw, cw, d);
      bad = mem_mismatches(lall, "memory at QACCEPTn low");
      check(d.size() == 0 && bad == 0, $sformatf(
            "clean-first quiesce accepted with %0d locked lines not written back, %0d lines %s",
            d.size(),
            bad,
            "differing from the model at QACCEPTn low"
            ));
    end
    env.qch.exit_quiesce(5000);
    set_policy(1'b0);
    still_dirty(lw, cw, d);
    gib_dv_log::info(name, $sformatf(
                     "%0d of %0d locked lines not written back by the quiesce", d.size(), lw.size()
                     ));
    check_pwr_clean_lines(d, "after the quiesce");
    // leave every line clean, then read every line back
    maint_start(OP_CLEAN, KIND_ALL, "final whole-cache clean");
    maint_wait("final whole-cache clean", st);
    mem_settle("final whole-cache clean");
    check(mem_mismatches(lall, "memory after the final clean") == 0,
          "lines not in memory after the final whole-cache clean");
    check_pwr_clean_lines(none, "after the final clean");
    read_lines_spread(lall, "read-back of every line");
    lock_ways(16'h0, "unlock", refused);
    env.readback(name);
  endtask
endclass
