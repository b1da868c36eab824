// gib_test_lock_qch: the Q-channel with locked dirty lines and an active window (Way lockdown
//   and cache-as-RAM chapter, Q-channel and locked dirty lines).
//
// Function: two ways locked; a window of one way's capacity, every line written (window
//   lines, dirty); lockdown fill by partition writes one line of every set (locked dirty lines
//   that are not window lines). Retention policy: the quiesce request is accepted, nothing is
//   written to memory, and after the exit every window and locked line reads back its data
//   with no memory read. Clean-first policy with the window active: the request is denied
//   (QDENY, QACCEPTn high) and nothing is written; after QREQn rises the cache runs again.
//   The window is released keeping its lines; a clean-first quiesce is then accepted and
//   writes every dirty line once (window and locked lines): memory holds the model's image of
//   each; after the exit the lines are still valid (reads hit). No dirty line is lost.
// Latency, handshakes: ports idle around each request; the Q-channel agent checks the LPI
//   handshake rules.
class gib_test_lock_qch extends gib_test_lock_base;
  localparam int unsigned FPART = 1;

  function new(gib_tb_env env_i);
    super.new(env_i, "lock_qch");
  endfunction

  virtual task run();
    longint                               wbase;
    longint                               fbase;
    longint                               lw       [$];
    longint                               lf       [$];
    longint                               lall     [$];
    logic                          [15:0] lmask;
    bit                                   refused;
    bit                                   accepted;
    int unsigned                          w0;
    gib_dv_agents_pkg::gib_axi_txn        t;
    env.set_full_speed();
    env.mem.set_latency(20, 40, 10, 30);
    prefetch_off();
    lmask = top_ways(2);
    lock_ways(lmask, "lock two ways", refused);
    wbase = 40'h00_5000_0000;
    fbase = 40'h00_5400_0000;
    region_lines(wbase, way_bytes, lw);
    region_lines(fbase, way_bytes, lf);
    // locked dirty lines outside the window: full-line writes as lockdown fills by partition
    lock_fill(1'b1, 1'b1, 1'b0, FPART, "lockdown fill by partition");
    foreach (lf[i]) begin
      t      = env.seq.line(1'b1, lf[i], 8'(i % 16));
      t.user = user_of(0, FPART, 1'b1);
      env.masters[i%env.np].issue(t);
    end
    env.wait_idle(400000, "locked dirty lines");
    lock_fill(1'b0, 1'b0, 1'b0, 0, "lockdown fill off");
    foreach (lf[i]) lk.add_locked(lf[i] >> 6);
    check_locked_install(lf, lmask, "lockdown fill");
    car_on(0, wbase, way_log2, "window");
    foreach (lw[i]) env.masters[i%env.np].issue(env.seq.line(1'b1, lw[i], 8'(i % 16)));
    env.wait_idle(400000, "window lines");
    lall = lw;
    foreach (lf[i]) lall.push_back(lf[i]);
    watch_lines(lall);
    // ---- retention policy: accepted, nothing written, lines kept
    set_policy(1'b0);
    w0 = env.sb.mem_wr_bursts;
    env.qch.request_quiesce(20000, accepted);
    check(accepted, "retention policy: quiesce request not accepted");
    env.cycles(100);
    check(env.sb.mem_wr_bursts == w0, $sformatf(
          "retention quiesce wrote %0d lines to memory", env.sb.mem_wr_bursts - w0));
    env.qch.exit_quiesce(2000);
    read_lines_spread(lall, "lines after a retention quiesce");
    check(env.mem.watch_reads == 0, $sformatf(
          "%0d memory reads of locked lines after a retention quiesce", env.mem.watch_reads));
    // ---- clean-first policy with the window active: denied
    set_policy(1'b1);
    env.qch.request_quiesce(20000, accepted);
    check(!accepted && env.qch.vif.qdeny === 1'b1, $sformatf(
          "clean-first quiesce with a window active: accepted %0d, QDENY %b (deny expected)",
          accepted,
          env.qch.vif.qdeny
          ));
    env.cycles(100);
    check(env.sb.mem_wr_bursts == w0, "a denied quiesce wrote to memory");
    env.qch.exit_quiesce(2000);
    read_lines_spread(lw, "window lines after the denial");
    // ---- window released keeping its lines: a clean-first quiesce cleans every dirty line
    car_release_keep(0, 1'b0, "release keeping the lines");
    env.qch.request_quiesce(200000, accepted);
    check(accepted, "clean-first quiesce with no window active not accepted");
    mem_settle("clean-first quiesce");
    foreach (lall[i]) begin
      if (mem_writes(lall[i]) != 1) begin
        check(1'b0, $sformatf(
              "line %010h written %0d times by the clean-first quiesce, expected once",
              lall[i],
              mem_writes(
                  lall[i]
              )
              ));
        break;
      end
    end
    foreach (lall[i])
      void'(check_mem_allowed(lall[i], "memory image after the clean-first quiesce"));
    env.qch.exit_quiesce(2000);
    read_lines_spread(lall, "lines after the clean-first quiesce");
    check(env.mem.watch_reads == 0, $sformatf(
          "%0d memory reads of locked lines after the clean-first quiesce", env.mem.watch_reads));
    unwatch_lines();
    set_policy(1'b0);
    lock_ways(16'h0, "unlock", refused);
    env.readback(name);
  endtask
endclass
