// gib_test_recount_base: base class of the top-level tests of the dirty-line recount of a
//   whole-bank sweep with a cache-as-RAM window (Bank chapter, Events, status and power;
//   Errors chapter, note 2; Way lockdown and cache-as-RAM chapter, Maintenance, Release,
//   Q-channel and locked dirty lines; power controller specification, Quiesce sequence).
//
// Function: adds to the lockdown test base: the status checks of a whole-cache clean, also
//   one started without waiting (maintenance base: maint_start, maint_wait), so that a test
//   acts on the registers while the sweep runs; the window line and the ordinary line of a
//   chosen bank and set; waiting on the memory image until a given share of a line list has
//   been written back in every bank (the sweep's progress, seen at the memory only); memory
//   holding the model's exact data of a list of lines; per-line memory write counts against
//   expected ones. PWR_STATUS.CLEAN is checked by the lockdown base. The Q-channel side
//   (power settings, quiesce, exit, the stopped state) comes from a power test base object,
//   the tag parity injection and its log check from a parity test base object.
// Latency, handshakes: APB accesses one at a time; no APB access while a test waits on the
//   sweep's progress (the memory image is polled every cycle).
class gib_test_recount_base extends gib_test_lock_base;
  localparam longint OTAG = 64'h2000;  // tag of the ordinary lines
  localparam int unsigned SPREAD_WAIT = 200;  // cycles a line of write_spread is given
  // QREQn to QACCEPTn on a clean idle cache: the power controller specification's figure
  // (Timing of QACCEPTn on a clean idle cache) and the requirement
  localparam int unsigned QACCEPT_SPEC_MAX = 9;
  localparam int unsigned QACCEPT_TARGET = 64;

  gib_test_pwr_base    pw;
  gib_test_parity_base par;
  int unsigned         nb;
  int unsigned         ns;

  function new(gib_tb_env env_i, string name_i);
    super.new(env_i, name_i);
    pw  = new(env_i, name_i);
    par = new(env_i, name_i);
    nb  = env.cfg.num_banks;
    ns  = env.cfg.sets_per_bank;
  endfunction

  function logic [3:0] all_banks();
    return 4'((32'h1 << nb) - 1);
  endfunction

  // ---- whole-cache command ------------------------------------------------------------
  // A completed clean: DONE, no ERROR, WROTE as expected, never LOCKED (a clean skips window
  // lines with no status and cleans every other locked line)
  function void check_clean_status(logic [31:0] st, bit wrote, string what);
    if (!st[ST_DONE]) return;
    check_status(st, wrote, what);
    check(!st[ST_LOCKED], $sformatf("%s: MAINT_STATUS.LOCKED set by a clean (%08h)", what, st));
  endfunction

  // MAINT_STATUS shows the command still running (BUSY, no DONE)
  task check_running(string what);
    logic [31:0] rd;
    reg_rd(R_MAINT_STATUS, rd);
    check(rd[ST_BUSY] && !rd[ST_DONE], $sformatf(
          "%s: MAINT_STATUS %08h, the whole-cache clean must still be running", what, rd));
  endtask

  // ---- lines ----------------------------------------------------------------------------
  // The line of window base wbase (way_bytes long) in bank b, set s
  function longint win_line(longint wbase, int unsigned b, int unsigned s);
    longint a;
    a = env.line_addr(b, s, wbase >> way_log2);
    if (a < wbase || a >= wbase + way_bytes)
      check(1'b0, $sformatf("window line of bank %0d set %0d at %010h outside the window", b, s, a
            ));
    return a;
  endfunction

  function longint ord_line(int unsigned b, int unsigned s, longint tag = OTAG);
    return env.line_addr(b, s, tag);
  endfunction

  // Lines of q written to memory at least once more than base gives
  function void written_now(longint q[$], int unsigned base[$], ref bit w[$]);
    w.delete();
    foreach (q[i]) w.push_back(mem_writes(q[i]) > base[i]);
  endfunction

  // Waits until, in every bank, at least pct percent of the lines of q in that bank have been
  // written to memory once more than base gives; false after limit cycles
  task wait_progress(longint q[$], int unsigned base[$], int unsigned pct, longint limit,
                     output bit ok);
    int unsigned tot [int unsigned];
    int unsigned done[int unsigned];
    longint      n;
    for (int unsigned b = 0; b < nb; b++) tot[b] = 0;
    foreach (q[i]) tot[env.bank_of_addr(q[i])]++;
    n  = 0;
    ok = 1'b0;
    while (!ok && n < limit) begin
      env.cycles(1);
      n++;
      for (int unsigned b = 0; b < nb; b++) done[b] = 0;
      foreach (q[i]) if (mem_writes(q[i]) > base[i]) done[env.bank_of_addr(q[i])]++;
      ok = 1'b1;
      for (int unsigned b = 0; b < nb; b++) if (done[b] * 100 < tot[b] * pct) ok = 1'b0;
    end
    gib_dv_log::info(
        name, $sformatf(
        "sweep progress: %0d%% of the lines of every bank written after %0d cycles: %0d", pct, n, ok
        ));
  endtask

  // Memory holds the model's exact data of every line of q; prints at most four errors
  function void check_mem_model(longint q[$], string what);
    logic        [511:0] v;
    int unsigned         bad;
    bad = 0;
    foreach (q[i]) begin
      if (model_line(q[i], v) && mem_line(q[i]) == v) continue;
      if (bad++ < 4)
        check(1'b0, $sformatf(
              "%s: memory line %010h does not hold the line's data (model exact: %0d)",
              what,
              q[i],
              model_line(
                  q[i], v
              )
              ));
    end
    check(bad == 0, $sformatf(
          "%s: %0d of %0d lines not in memory with their data", what, bad, q.size()));
  endfunction

  // Every line of q written to memory exactly base + k times; prints at most four errors
  function void check_writes(longint q[$], int unsigned base[$], int unsigned k, string what);
    int unsigned bad;
    bad = 0;
    foreach (q[i]) begin
      if (mem_writes(q[i]) == base[i] + k) continue;
      if (bad++ < 4)
        check(1'b0, $sformatf(
              "%s: line %010h written to memory %0d times, expected %0d",
              what,
              q[i],
              mem_writes(
                  q[i]
              ),
              base[i] + k
              ));
    end
    check(bad == 0, $sformatf("%s: %0d of %0d lines with another write count", what, bad, q.size()
          ));
  endfunction

  // ---- Q-channel ------------------------------------------------------------------------
  // Clean-first policy, clock gating on, long-idle retention off
  task clean_first_policy();
    pw.set_power(1'b1, 8, 1'b0, 16, 4096, 1'b1, 1'b0);
  endtask

  // QREQn low; must be accepted within timeout cycles; fig: cycles to QACCEPTn low
  task quiesce_accept(int unsigned timeout, string what, output bit accepted, output longint fig);
    int res;
    pw.quiesce(timeout, what, res, fig);
    accepted = res == gib_test_pwr_base::Q_ACCEPT;
    check(accepted, $sformatf("%s: not accepted (outcome %0d)", what, res));
    gib_dv_log::info(name, $sformatf("%s: outcome %0d after %0d cycles", what, res, fig));
  endtask

  task exit_quiesce(string what);
    longint fig;
    pw.unquiesce(5000, what, fig);
  endtask
endclass
