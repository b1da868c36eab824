// gib_test_qret_lock_deny: clean-first quiesce requests from long-idle retention with and
//   without a cache-as-RAM window (Way lockdown and cache-as-RAM chapter, Q-channel and locked
//   dirty lines; power controller specification, Long idle, Quiesce sequence, No dirty line
//   is lost), checked at the APB registers, the Q-channel pins and the memory port only.
//
// Function: case 1: way 0 locked, the 64 lines of a 4 KiB range fetched and locked (installed
//   clean), window 0 enabled over them; clean-first policy, long-idle retention (idle 100,
//   wake 16). A request after a window read, from run, and one from long-idle retention (every
//   bank retained and clean) must both be denied, QACCEPTn never low; in Q_DENIED PWR_STATUS
//   reads Q_DENIED with no bank retained; after QREQn high a window read hits with the data
//   fetched. Case 2, after case 1 with the window released keeping its lines: (a) every bank
//   clean, from retention the request is accepted within the requirement's 64 cycles with no
//   memory write, then the exit; (b) one released line written (dirty) before retention: the
//   request is accepted with that line in memory (its write response given) and every bank
//   clean at QACCEPTn low; the line still hits after the exit. Ends with a read-back.
// Latency, handshakes: zero port delays; every wait bounded in clk cycles (deny and exit: the
//   wake time plus 64; accept from a clean cache: 64; the clean: CLEAN_LIMIT); the Q-channel
//   agent checks the LPI handshake rules.
class gib_test_qret_lock_deny extends gib_test_lock_base;
  localparam longint WIN_BASE = 40'h00_4600_0000;
  localparam int unsigned WIN_LOG2 = 12;  // 4 KiB: 64 lines, each in its own bank and set
  localparam int unsigned WIN_LINES = 64;
  localparam logic [15:0] LMASK = 16'h1;  // way 0 locked: one line of each set fits
  localparam int unsigned CG_IDLE = 8;
  localparam int unsigned RET_WAKE = 16;
  localparam int unsigned RET_IDLE = 100;
  localparam logic [31:0] RET_CTRL_VAL = 32'h0064_1001;  // idle 100, wake 16, retention on
  // Requirement: QACCEPTn within 64 cycles of QREQn on a clean idle cache. The specification
  // gives no figure for a denial or an exit; from retention both first pass the wake time
  // (ret_wake_cycles + 1), so they are given that and the same 64 cycles.
  localparam int unsigned QACCEPT_TARGET = 64;
  localparam int unsigned DENY_LIMIT = RET_WAKE + 1 + QACCEPT_TARGET;
  localparam int unsigned EXIT_LIMIT = RET_WAKE + 1 + QACCEPT_TARGET;
  // Wake, whole-cache clean of one dirty line and its write response (test's bound)
  localparam int unsigned CLEAN_LIMIT = 20000;
  // Entry into long-idle retention: RET_IDLE cycles after every gate closed, plus the gates'
  // idle count and the APB polling of PWR_STATUS (test's bound)
  localparam int unsigned RET_LIMIT = RET_IDLE + 2000;
  localparam int unsigned QS_RUN = gib_test_pwr_base::QS_RUN;
  localparam int unsigned QS_STOPPED = gib_test_pwr_base::QS_STOPPED;
  localparam int unsigned QS_DENIED = gib_test_pwr_base::QS_DENIED;

  gib_test_pwr_base pw;
  longint win_q[$];
  // Memory image of each window line at the start (the data the fetch and lock installs)
  logic [511:0] img[longint];
  bit watch_on;
  // Cycles with QACCEPTn not high while the watcher runs
  longint acc_low;

  function new(gib_tb_env env_i);
    super.new(env_i, "qret_lock_deny");
    pw = new(env_i, "qret_lock_deny");
  endfunction

  function logic [3:0] all_banks();
    return 4'((32'h1 << env.cfg.num_banks) - 1);
  endfunction

  // ---- Q-channel -----------------------------------------------------------------------
  // Counts the cycles with QACCEPTn not high until watch_stop()
  task watch_start();
    acc_low  = 0;
    watch_on = 1'b1;
    fork
      begin
        while (watch_on) begin
          @(posedge env.ctrl.clk);
          if (env.qch.vif.qacceptn !== 1'b1) acc_low++;
        end
      end
    join_none
  endtask

  task watch_stop();
    watch_on = 1'b0;
    @(posedge env.ctrl.clk);
  endtask

  // A clean-first request with window 0 active: QDENY within DENY_LIMIT cycles and QACCEPTn
  // never low up to the return to Q_RUN; in Q_DENIED, PWR_STATUS reads Q_DENIED and no bank in
  // retention (long idle needs Q_RUN). QREQn high: Q_RUN within EXIT_LIMIT cycles (after a
  // wrong accept too, so that the test goes on). False when no answer came at all.
  task expect_deny(string what, output bit answered);
    int            res;
    longint        fig;
    logic   [31:0] st;
    string         ans;
    watch_start();
    pw.quiesce(DENY_LIMIT, what, res, fig);
    answered = res != gib_test_pwr_base::Q_TIMEOUT;
    if (!answered) begin
      watch_stop();
      return;
    end
    ans = "QACCEPTn low";
    if (res == gib_test_pwr_base::Q_DENY) ans = "QDENY";
    gib_dv_log::info(name, $sformatf("%s: %s %0d cycles after QREQn low", what, ans, fig));
    check(res == gib_test_pwr_base::Q_DENY, $sformatf(
          "%s: QACCEPTn fell %0d cycles after QREQn low without a deny (clean-first policy, %s",
          what,
          fig,
          "window 0 active: QDENY expected)"
          ));
    if (res == gib_test_pwr_base::Q_DENY) begin
      reg_rd(R_PWR_STATUS, st);
      check(st[2:0] == 3'(QS_DENIED) && st[7:4] == 4'h0, $sformatf(
            "%s: PWR_STATUS %08h while denied: Q_STATE %0d (expected %0d), RETAIN %h (expected 0)",
            what,
            st,
            st[2:0],
            QS_DENIED,
            st[7:4]
            ));
      check(env.qch.vif.qdeny === 1'b1 && env.qch.vif.qacceptn === 1'b1, $sformatf(
            "%s: QDENY %b QACCEPTn %b with QREQn still low after the deny",
            what,
            env.qch.vif.qdeny,
            env.qch.vif.qacceptn
            ));
    end
    pw.unquiesce(EXIT_LIMIT, what, fig);
    gib_dv_log::info(name, $sformatf("%s: Q_RUN %0d cycles after QREQn high", what, fig));
    watch_stop();
    check(acc_low == 0, $sformatf(
          "%s: QACCEPTn low in %0d cycles between QREQn low and the return to Q_RUN", what, acc_low
          ));
  endtask

  // A clean-first request that must be accepted within limit cycles. In the clk edge that
  // samples QACCEPTn low, each line dq[i] has been written to memory exactly once since the
  // count wq[i], holds the model's data there and has its write response (No dirty line is
  // lost); then the pins and PWR_STATUS show the stopped state: Q_STOPPED, every bank idle, in
  // retention and clean. False when not accepted.
  task expect_accept(int unsigned limit, longint dq[$], int unsigned wq[$], string what,
                     output bit accepted);
    int             res;
    longint         fig;
    logic   [ 31:0] st;
    logic   [  3:0] b;
    logic   [511:0] v;
    longint         la;
    string          ans;
    pw.quiesce(limit, what, res, fig);
    accepted = res == gib_test_pwr_base::Q_ACCEPT;
    ans      = "no answer";
    if (res == gib_test_pwr_base::Q_DENY) ans = "denied";
    check(accepted, $sformatf("%s: not accepted within %0d cycles (%s)", what, limit, ans));
    if (!accepted) return;
    foreach (dq[i]) begin
      la = dq[i] >> 6;
      check(mem_writes(dq[i]) == wq[i] + 1, $sformatf(
            "%s: dirty line %010h written to memory %0d times at QACCEPTn low, expected once",
            what,
            dq[i],
            mem_writes(
                dq[i]
            ) - wq[i]
            ));
      check(!env.mem.wr_line_busy.exists(la) || env.mem.wr_line_busy[la] == 0, $sformatf(
            "%s: write of line %010h without its write response at QACCEPTn low", what, dq[i]));
      if (!model_line(dq[i], v))
        check(1'b0, $sformatf("%s: model ambiguous on %010h", what, dq[i]));
      else
        check(mem_line(dq[i]) == v, $sformatf(
              "%s: memory line %010h does not hold the written data at QACCEPTn low", what, dq[i]));
    end
    check(env.qch.vif.qacceptn === 1'b0 && env.qch.vif.qdeny === 1'b0, $sformatf(
          "%s: QACCEPTn %b QDENY %b in Q_STOPPED", what, env.qch.vif.qacceptn, env.qch.vif.qdeny));
    gib_dv_log::info(name, $sformatf("%s: QACCEPTn low %0d cycles after QREQn low", what, fig));
    b = all_banks();
    reg_rd(R_PWR_STATUS, st);
    check(st[2:0] == 3'(QS_STOPPED) && st[7:4] == b && st[15:12] == b && st[19:16] == b, $sformatf(
          "%s: PWR_STATUS %08h in Q_STOPPED: Q_STATE %0d RETAIN %h IDLE %h CLEAN %h, expected %s",
          what,
          st,
          st[2:0],
          st[7:4],
          st[15:12],
          st[19:16],
          $sformatf(
              "%0d and %h in each field", QS_STOPPED, b
          )
          ));
  endtask

  task exit_stopped(string what);
    longint fig;
    pw.unquiesce(EXIT_LIMIT, what, fig);
    gib_dv_log::info(name, $sformatf("%s: Q_RUN %0d cycles after QREQn high", what, fig));
  endtask

  // ---- retention -----------------------------------------------------------------------
  // No traffic; polls PWR_STATUS until RETAIN reads every bank, at most RET_LIMIT cycles. Long-
  // idle retention keeps Q_RUN; CLEAN must read exp_clean. False when retention never came.
  task wait_retention(logic [3:0] exp_clean, string what, output bit ok);
    logic   [31:0] st;
    longint        c0;
    c0 = env.cyc;
    do reg_rd(R_PWR_STATUS, st); while (st[7:4] != all_banks() && env.cyc - c0 < RET_LIMIT);
    ok = st[7:4] == all_banks();
    check(ok, $sformatf(
          "%s: PWR_STATUS.RETAIN %h after %0d idle cycles (RET_IDLE_CYCLES %0d), expected %h",
          what,
          st[7:4],
          env.cyc - c0,
          RET_IDLE,
          all_banks()
          ));
    if (!ok) return;
    gib_dv_log::info(
        name, $sformatf(
        "%s: every bank retained within %0d cycles, PWR_STATUS %08h", what, env.cyc - c0, st));
    check(st[2:0] == 3'(QS_RUN) && st[19:16] == exp_clean, $sformatf(
          "%s: PWR_STATUS %08h in long-idle retention: Q_STATE %0d (expected %0d), CLEAN %h %s",
          what,
          st,
          st[2:0],
          QS_RUN,
          st[19:16],
          $sformatf(
              "(expected %h)", exp_clean
          )
          ));
  endtask

  // ---- window lines --------------------------------------------------------------------
  // Premise: no two lines of q in one bank and set (the specification's hash), so that one
  // locked way holds them all
  function void check_one_per_set(longint q[$], string what);
    bit          seen[int unsigned];
    int unsigned k;
    int unsigned dup;
    dup = 0;
    foreach (q[i]) begin
      k = set_key(spec_bank_of(q[i] >> 6), spec_set_of(q[i] >> 6));
      if (seen.exists(k)) dup++;
      seen[k] = 1'b1;
    end
    check(dup == 0, $sformatf("%s: %0d lines share a bank and set with another", what, dup));
  endfunction

  // Read of line a on port 0: its data must equal exp, with no memory read (a hit)
  task read_expect(longint a, logic [511:0] exp, string what);
    gib_dv_agents_pkg::gib_axi_txn t;
    int unsigned                   r0;
    r0 = mem_reads(a);
    t  = env.seq.line(1'b0, a, 8'h3);
    one(0, t, what);
    check(txn_line(t) == exp, $sformatf("%s: line %010h read back other data", what, a));
    check(mem_reads(a) == r0, $sformatf(
          "%s: line %010h read memory %0d times (a hit expected)", what, a, mem_reads(a) - r0));
  endtask

  virtual task run();
    logic        [ 31:0] st;
    logic        [511:0] v;
    longint              dq      [$];
    int unsigned         wq      [$];
    longint              a;
    bit                  refused;
    bit                  ok;
    int unsigned         bad;
    longint              w0;
    env.set_full_speed();
    env.mem.set_latency(20, 40, 10, 30);
    pw.wait_run(4 * env.cfg.sets_per_bank + 100);
    prefetch_off();
    region_lines(WIN_BASE, longint'(WIN_LINES) * 64, win_q);
    check_one_per_set(win_q, "premise: the window range");
    foreach (win_q[i]) img[win_q[i]] = mem_line(win_q[i]);

    // ---- case 1, step 1: way 0 locked, the range fetched and locked
    lock_ways(LMASK, "lock way 0", refused);
    check(!refused, "LOCK_WAYS write of way 0 refused");
    maint_range(OP_FETCH_LOCK, WIN_BASE, win_q[$], "fetch and lock of the window range", st);
    check(st[ST_DONE] && !st[ST_ERROR] && !st[ST_LOCKED] && !st[ST_WROTE], $sformatf(
          "fetch and lock: MAINT_STATUS %08h (DONE only expected)", st));
    bad = 0;
    foreach (win_q[i]) if (mem_reads(win_q[i]) != 1) bad++;
    check(bad == 0, $sformatf(
          "fetch and lock: %0d of %0d lines not read from memory exactly once", bad, WIN_LINES));
    foreach (win_q[i]) lk.add_locked(win_q[i] >> 6);
    env.model.keep_memory_lines(env.mem, win_q[0] >> 6, win_q[$] >> 6);
    watch_lines(win_q);
    // ---- step 2: window 0 over the lines installed clean
    car_on(0, WIN_BASE, WIN_LOG2, "window 0 over the fetched lines");
    check_pwr_clean(all_banks(), "window lines installed clean");
    // ---- step 3: clean-first policy, long-idle retention
    pw.set_power(1'b1, CG_IDLE, 1'b1, RET_WAKE, RET_IDLE, 1'b1, 1'b0);
    rd_exp(gib_test_pwr_base::R_RET_CTRL, RET_CTRL_VAL, '1, "RET_CTRL");
    rd_exp(R_Q_POLICY, 32'h1, '1, "Q_POLICY");
    // ---- step 4: from run
    read_expect(win_q[5], img[win_q[5]], "case 1: window read before the request");
    expect_deny("case 1: clean-first request from run, window active", ok);
    if (!ok) return;
    // ---- step 5: long-idle retention with every bank clean and the window active
    wait_retention(all_banks(), "case 1: long idle", ok);
    if (!ok) return;
    lock_status(st);
    check(st[LS_CAR_ACTIVE], $sformatf("case 1: LOCK_STATUS %08h without CAR_ACTIVE", st));
    // ---- step 6: from retention
    expect_deny("case 1: clean-first request from long-idle retention, window active", ok);
    if (!ok) return;
    read_expect(win_q[9], img[win_q[9]], "case 1: window read after the request");
    check(writes_of(win_q) == 0, "case 1: a window line was written to memory");

    // ---- case 2 (a): window released keeping its lines, every bank clean
    car_release_keep(0, 1'b1, "case 2: release window 0 (EN 0)");
    check_pwr_clean(all_banks(), "case 2: released lines installed clean");
    wait_retention(all_banks(), "case 2a: long idle", ok);
    if (!ok) return;
    w0 = env.sb.mem_wr_bursts;
    expect_accept(QACCEPT_TARGET, dq, wq, "case 2a: clean-first request from retention, clean", ok);
    if (!ok) return;
    check(env.sb.mem_wr_bursts == w0, $sformatf(
          "case 2a: %0d memory writes for a quiesce of a clean cache", env.sb.mem_wr_bursts - w0));
    exit_stopped("case 2a: exit");
    read_expect(win_q[9], img[win_q[9]], "case 2a: released line after the exit");
    // ---- case 2 (b): one dirty line (a released line, in the locked way) before retention
    a = win_q[0];
    one(0, env.seq.line(1'b1, a, 8'h4), "case 2b: full-line write of a released line");
    dq.push_back(a);
    wq.push_back(mem_writes(a));
    check_pwr_clean_lines(dq, "case 2b: one dirty line");
    wait_retention(all_banks() & ~(4'h1 << spec_bank_of(a >> 6)), "case 2b: long idle", ok);
    if (!ok) return;
    expect_accept(CLEAN_LIMIT, dq, wq, "case 2b: clean-first request from retention, dirty line",
                  ok);
    if (!ok) return;
    pw.check_mem_image("case 2b: Q_STOPPED");
    exit_stopped("case 2b: exit");
    if (model_line(a, v)) read_expect(a, v, "case 2b: the cleaned line after the exit");
    else check(1'b0, $sformatf("case 2b: model ambiguous on line %010h", a));
    check_pwr_clean(all_banks(), "case 2b: after the exit");
    env.readback(name);
  endtask
endclass
