// gib_test_recount_release: cache-as-RAM windows that change while a whole-cache clean runs
//   (Bank chapter, Events, status and power; Way lockdown and cache-as-RAM chapter, Maintenance,
//   Release; Maintenance engine chapter, Set step: the cursor issues sets 0 upwards; power
//   controller specification, Quiesce sequence).
//
// Function: two ways locked; an ordinary dirty line in every set of every bank; write responses
//   held WLAT cycles so that the victim entries pace the sweep. Case release: a dirty window
//   line in every set; at REL_PCT percent of every bank's ordinary lines in memory the window is
//   released (kept lines), the clean still running. Premise, per bank: some set's ordinary line
//   reached memory before the release (its pass left the window line out: it must stay dirty),
//   some only MARGIN cycles after it (its pass covers the line: it must be cleaned). Memory
//   tells the cleaned window lines from the dirty ones; PWR_STATUS.CLEAN must be 0 exactly in
//   the banks with a dirty one; a clean-first quiesce must write each dirty one once before
//   QACCEPTn falls. Case activate: ordinary lines dirty again; at EN_PCT percent the window is
//   enabled and lines written into it in the top 3/8 of the sets of every bank (premise: those
//   sets not yet swept when the writes completed); no window line may be written, CLEAN must
//   be 0 in every bank; after the release a clean-first quiesce must write each window line
//   once before QACCEPTn falls. Memory data against the model throughout; read-back at the end.
// Latency, handshakes: ports at full speed; no APB access while the sweep's progress is polled;
//   +recount_case=1 or 2 (diagnosis) runs one case only.
class gib_test_recount_release extends gib_test_recount_base;
  localparam longint WBASE_A = 40'h00_5000_0000;
  localparam longint WBASE_B = 40'h00_5800_0000;
  localparam int unsigned WLAT = 300;  // write response latency (cycles)
  localparam int unsigned REL_PCT = 35;
  localparam int unsigned EN_PCT = 20;
  // Cycles after the release write within which a pass that took effect before the release
  // has certainly put its writeback on the memory (victim entry to memory write)
  localparam int unsigned MARGIN = 1000;

  longint lo[$];  // ordinary lines, index b * sets + s
  bit late[$];  // ordinary line written by the release + MARGIN
  bit late_done;
  int unsigned lo_base[$];
  int unsigned only;  // diagnosis: +recount_case=1 runs the release case only, 2 the other

  function new(gib_tb_env env_i);
    super.new(env_i, "recount_release");
    if (!$value$plusargs("recount_case=%d", only)) only = 0;
  endfunction

  // Ordinary lines written by MARGIN cycles after the call
  task snap_late();
    late_done = 1'b0;
    fork
      begin
        env.cycles(MARGIN);
        written_now(lo, lo_base, late);
        late_done = 1'b1;
      end
    join_none
  endtask

  // A clean-first quiesce of the idle cache: when QACCEPTn falls every line of qw has been
  // written to memory base + k times with its data and never read, and no ordinary line was
  // written again; then the stopped state and the exit
  task quiesce_written(longint qw[$], int unsigned base[$], int unsigned k, string what);
    int unsigned lo_w1    [$];
    bit          accepted;
    longint      fig;
    wr_counts(lo, lo_w1);
    quiesce_accept(200000, {what, ": clean-first quiesce"}, accepted, fig);
    check_writes(qw, base, k, {what, ": window lines when QACCEPTn fell"});
    check_writes(lo, lo_w1, 0, {what, ": ordinary lines when QACCEPTn fell"});
    check_mem_model(qw, {what, ": window lines when QACCEPTn fell"});
    check(reads_of(qw) == 0, $sformatf("%s: %0d memory reads of window lines", what, reads_of(qw)));
    if (accepted) begin
      pw.check_stopped(40, {what, ": stopped"});
      exit_quiesce({what, ": exit"});
    end
  endtask

  task case_release();
    longint             lw     [$];
    int unsigned        lw_w0  [$];
    int unsigned        lw_exp [$];
    bit                 pre    [$];
    bit                 cleaned[$];
    longint             lcl    [$];
    int unsigned        n_pre  [int unsigned];
    int unsigned        n_late [int unsigned];
    int unsigned        rem    [int unsigned];
    int unsigned        cln    [int unsigned];
    int unsigned        b;
    logic        [ 3:0] exp;
    logic        [31:0] st;
    bit                 ok;
    car_on(0, WBASE_A, way_log2, "window A");
    for (int unsigned bb = 0; bb < nb; bb++)
      for (int unsigned s = 0; s < ns; s++) lw.push_back(win_line(WBASE_A, bb, s));
    write_spread(lw, "window lines A", SPREAD_WAIT);
    write_spread(lo, "ordinary dirty lines", SPREAD_WAIT);
    wr_counts(lo, lo_base);
    wr_counts(lw, lw_w0);
    check_pwr_clean(4'h0, "release case: dirty lines in every bank");
    maint_start(OP_CLEAN, KIND_ALL, "whole-cache clean, window A active");
    wait_progress(lo, lo_base, REL_PCT, 400000, ok);
    check(ok, "release case: the sweep's progress was never seen");
    written_now(lo, lo_base, pre);
    wr_ok(car_reg(R_CAR_CTRL0, 0), CAR_RELEASE | CAR_EN, "release of window A during the sweep");
    snap_late();
    env.model.car_release_keep(0);
    check_running("release case: after the release");
    rd_exp(car_reg(R_CAR_CTRL0, 0), 32'h0, '1, "CAR_CTRL after the release keeping the lines");
    wait (late_done);
    maint_wait("whole-cache clean, window A released during it", st);
    check_clean_status(st, 1'b1, "whole-cache clean, window A released during it");
    mem_settle("release case sweep");
    check_writes(lo, lo_base, 1, "release case: ordinary lines");
    check_mem_model(lo, "release case: ordinary lines");
    // which window lines the sweep cleaned, from the memory
    for (int unsigned bb = 0; bb < nb; bb++) begin
      n_pre[bb]  = 0;
      n_late[bb] = 0;
      rem[bb]    = 0;
      cln[bb]    = 0;
    end
    foreach (lw[i]) begin
      b = env.bank_of_addr(lw[i]);
      cleaned.push_back(mem_writes(lw[i]) > lw_w0[i]);
      check(mem_writes(lw[i]) <= lw_w0[i] + 1, $sformatf(
            "release case: window line %010h written %0d times by one sweep",
            lw[i],
            mem_writes(
                lw[i]
            ) - lw_w0[i]
            ));
      if (cleaned[i]) begin
        cln[b]++;
        lcl.push_back(lw[i]);
      end else rem[b]++;
      if (pre[i]) begin
        n_pre[b]++;
        check(!cleaned[i], $sformatf(
              {
                "release case: window line %010h (bank %0d set %0d) cleaned, but its set's ",
                "pass had written the ordinary line before the release"
              },
              lw[i],
              b,
              i % ns
              ));
      end
      if (!late[i]) begin
        n_late[b]++;
        check(cleaned[i], $sformatf(
              {
                "release case: window line %010h (bank %0d set %0d) still dirty, but its ",
                "set's pass came after the release"
              },
              lw[i],
              b,
              i % ns
              ));
      end
    end
    check_mem_model(lcl, "release case: window lines cleaned by the sweep");
    exp = '0;
    for (int unsigned bb = 0; bb < nb; bb++) begin
      gib_dv_log::info(name, $sformatf(
                       {
                         "release case, bank %0d: %0d sets swept before the release, %0d after ",
                         "it (+%0d cycles); window lines cleaned %0d, still dirty %0d"
                       },
                       bb,
                       n_pre[bb],
                       n_late[bb],
                       MARGIN,
                       cln[bb],
                       rem[bb]
                       ));
      check(n_pre[bb] > 0 && n_late[bb] > 0, $sformatf(
            "release case, premise: the release did not land mid-sweep in bank %0d", bb));
      exp[bb] = rem[bb] == 0;
    end
    check_pwr_clean(exp, "release case: after the sweep");
    // ---- clean-first quiesce: writes every remaining line
    clean_first_policy();
    env.cycles(100);
    lw_exp.delete();
    foreach (lw[i]) lw_exp.push_back(mem_writes(lw[i]) + (cleaned[i] ? 0 : 1));
    quiesce_written(lw, lw_exp, 0, "release case");
    // nothing is left to write
    maint_cmd(OP_CLEAN, KIND_ALL, "whole-cache clean after the quiesce", st);
    check_clean_status(st, 1'b0, "whole-cache clean after the quiesce");
    check_pwr_clean(all_banks(), "after the release case");
  endtask

  task case_activate();
    longint             lwn     [$];
    int unsigned        lwn_w0  [$];
    int unsigned        lwn_w1  [$];
    int unsigned        idx     [$];
    bit                 post_wr [$];
    logic        [ 3:0] has_win;
    logic        [31:0] st;
    bit                 ok;
    int unsigned        bad;
    write_spread(lo, "ordinary lines written again", SPREAD_WAIT);
    wr_counts(lo, lo_base);
    // window B programmed, off
    reg_wr_chk(car_reg(R_CAR_BASE_LO0, 0), 32'(WBASE_B) & 32'hFFFF_F000,
               32'(WBASE_B) & 32'hFFFF_F000);
    reg_wr_chk(car_reg(R_CAR_BASE_HI0, 0), 32'((WBASE_B >> 32) & 8'hFF),
               32'((WBASE_B >> 32) & 8'hFF));
    reg_wr_chk(car_reg(R_CAR_SIZE0, 0), 32'(way_log2), 32'(way_log2));
    has_win = '0;
    for (int unsigned b = 0; b < nb; b++) begin
      for (int unsigned s = (ns * 5) / 8; s < ns; s++) begin
        lwn.push_back(win_line(WBASE_B, b, s));
        idx.push_back(b * ns + s);
      end
      has_win[b] = 1'b1;
    end
    wr_counts(lwn, lwn_w0);
    check_pwr_clean(4'h0, "activate case: dirty lines in every bank");
    maint_start(OP_CLEAN, KIND_ALL, "whole-cache clean, window B off");
    wait_progress(lo, lo_base, EN_PCT, 400000, ok);
    check(ok, "activate case: the sweep's progress was never seen");
    wr_ok(car_reg(R_CAR_CTRL0, 0), CAR_EN, "window B enabled during the sweep");
    lk.window_on(0, WBASE_B, way_log2);
    write_spread(lwn, "window B lines written during the sweep", SPREAD_WAIT);
    written_now(lo, lo_base, post_wr);
    check_running("activate case: after the window writes");
    bad = 0;
    foreach (lwn[i]) begin
      if (!post_wr[idx[i]]) continue;
      if (bad++ < 4)
        check(1'b0, $sformatf(
              {
                "activate case, premise: window line %010h (bank %0d set %0d): the set's ",
                "ordinary line was cleaned before the window writes completed"
              },
              lwn[i],
              idx[i] / ns,
              idx[i] % ns
              ));
    end
    check(bad == 0, $sformatf(
          "activate case, premise: %0d window lines written in sets already swept", bad));
    maint_wait("whole-cache clean, window B enabled during it", st);
    check_clean_status(st, 1'b1, "whole-cache clean, window B enabled during it");
    mem_settle("activate case sweep");
    check_writes(lo, lo_base, 1, "activate case: ordinary lines");
    check_mem_model(lo, "activate case: ordinary lines");
    check_writes(lwn, lwn_w0, 0, "activate case: window lines (window active)");
    check_pwr_clean(all_banks() & ~has_win, "activate case: after the sweep");
    // ---- release keeping the lines; a clean-first quiesce writes them all
    car_release_keep(0, 1'b0, "release of window B after the sweep");
    env.cycles(100);
    wr_counts(lwn, lwn_w1);
    quiesce_written(lwn, lwn_w1, 1, "activate case");
  endtask

  virtual task run();
    logic        [15:0] lmask;
    bit                 refused;
    int unsigned        e0;
    env.set_full_speed();
    env.mem.set_latency(20, 40, WLAT, WLAT);
    prefetch_off();
    lmask = top_ways(2);
    lock_ways(lmask, "lock two ways", refused);
    for (int unsigned b = 0; b < nb; b++)
      for (int unsigned s = 0; s < ns; s++) lo.push_back(ord_line(b, s));
    e0 = gib_dv_log::errors;
    if (only != 2) case_release();
    gib_dv_log::info(name, $sformatf("release case: %0d failed checks", gib_dv_log::errors - e0));
    e0 = gib_dv_log::errors;
    if (only != 1) case_activate();
    gib_dv_log::info(name, $sformatf("activate case: %0d failed checks", gib_dv_log::errors - e0));
    env.mem.set_latency(20, 40, 10, 30);
    env.readback(name);
    lock_ways(16'h0, "unlock", refused);
  endtask
endclass
