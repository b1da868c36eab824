// gib_test_maint_way: way shutdown and power-up under traffic (Maintenance engine chapter, Way
//   power, Bank side; Register block chapter, Way power sequence; Power chapter, Way power).
// Function: random traffic (prefetcher on) on every port but the last, in the lower half of
//   the sets, may allocate into every way; the directed partition may allocate only into way
//   D. Directed dirty lines sit in way D of upper-half sets. Allocations and installs are
//   observed by the bank probe gib_tb_maint_cov (tag writes and T4 allocations; it also
//   counts any allocation into a way after its shutdown was taken and any install after its
//   shutdown was done, until its power-up is done). Under traffic: the shutdown of D (ERROR 0,
//   WROTE 1, WAY_OFF[D] = 1): each directed dirty line written to memory once with its last
//   data; then no allocation into D in any bank, and the directed partition, whose only way
//   is off, falls back to the other ways (reads of its lines miss and install elsewhere, new
//   writes install elsewhere); WAY_ENABLE[D] cleared (the way may lose power: WAY_PWR obeys
//   the power rule); WAY_ENABLE[D] set and the power-up of D (WAY_OFF[D] = 0): the directed
//   partition's new lines install in D again and the traffic allocates into D again. Then
//   every way but way 0 is shut down in turn, the shutdown of way 0 is refused (DONE, ERROR
//   1, WROTE 0, WAY_OFF unchanged), a shutdown of a way already off and a power-up of a way
//   that is on complete at once with ERROR 0 and change nothing, and every way is powered up
//   again. Data is checked throughout by the scoreboard and by a final read-back.
// Latency, handshakes: random port and memory timing.
class gib_test_maint_way extends gib_test_maint_ops;
  function new(gib_tb_env env_i);
    super.new(env_i, "maint_way");
  endfunction

  virtual task run();
    int unsigned        nb;
    int unsigned        sets;
    int unsigned        ways;
    int unsigned        dw;
    longint             dq      [$];
    longint             nq      [$];
    int unsigned        w0      [$];
    logic        [31:0] st;
    logic        [15:0] off;
    logic        [15:0] en;
    longint             n_inst;
    longint             n_resv;
    longint             n_dones;
    string              what;
    nb        = env.cfg.num_banks;
    sets      = env.cfg.sets_per_bank;
    ways      = env.cfg.num_ways;
    dw        = 1;
    priv_span = 64 * longint'(sets / 2) * longint'(nb);
    set_random_timing();
    env.mem.set_latency(20, 120, 10, 60);
    build_conflict_lines(2);
    set_part_mask(DPART, 16'h1 << dw);
    en = all_ways();
    for (int unsigned b = 0; b < nb; b++)
      for (int unsigned k = 0; k < 2; k++) dq.push_back(dline(b, sets / 2 + 2 * k + b, 2 * b + k));
    foreach (dq[i]) begin
      dwrite(dq[i], "directed write");
      check_install(dq[i], dw, "directed write before the shutdown");
    end
    wr_counts(dq, w0);
    start_traffic(1'b1);
    env.cycles(1500);
    check(gib_tb_maint_obs::way_installs(dw) > 0, "traffic never installed into way D");
    // ---- shutdown of D under traffic
    way_cmd(KIND_WAY_SHUT, dw, "shutdown of way D", st);
    check_status(st, 1'b1, "shutdown of way D holding dirty lines");
    check_way_power(en, 16'h1 << dw, "after the shutdown of way D");
    foreach (dq[i]) begin
      wait_writes(dq[i], w0[i] + 1, "shutdown of way D");
      check_mem_line(dq[i], "shutdown of way D");
    end
    n_inst = gib_tb_maint_obs::way_installs(dw);
    n_resv = 0;
    for (int unsigned b = 0; b < nb; b++) n_resv += gib_tb_maint_obs::resv[b][dw];
    env.cycles(2000);
    foreach (dq[i]) begin
      dread_expect(dq[i], 1'b1, "read of a line of the shut way");
      check(gib_tb_maint_obs::inst_way[dq[i]>>6] != dw, $sformatf(
            "line %010h of a partition whose ways are off installed in way D", dq[i]));
    end
    for (int unsigned b = 0; b < nb; b++) nq.push_back(dline(b, sets - 1 - b, 4 * nb + b));
    foreach (nq[i]) begin
      dwrite(nq[i], "write of the directed partition, its way off");
      check(gib_tb_maint_obs::inst_way[nq[i]>>6] != dw, $sformatf(
            "line %010h of a partition whose ways are off installed in way D", nq[i]));
    end
    // software clears the way's enable: it may lose power
    en = all_ways() & ~(16'h1 << dw);
    set_way_enable(en);
    env.cycles(1000);
    check_way_power(en, 16'h1 << dw, "way D shut down and disabled");
    check(gib_tb_maint_obs::way_installs(dw) == n_inst, $sformatf(
          "%0d installs into way D after its shutdown", gib_tb_maint_obs::way_installs(dw) - n_inst
          ));
    for (int unsigned b = 0; b < nb; b++) n_resv -= gib_tb_maint_obs::resv[b][dw];
    check(n_resv == 0, $sformatf("%0d allocations of way D after its shutdown", -n_resv));
    // ---- power-up of D under traffic
    en = all_ways();
    set_way_enable(en);
    way_cmd(KIND_WAY_UP, dw, "power-up of way D", st);
    check_status(st, 1'b0, "power-up of way D");
    check_way_power(en, 16'h0, "after the power-up of way D");
    n_inst = gib_tb_maint_obs::way_installs(dw);
    nq.delete();
    for (int unsigned b = 0; b < nb; b++) nq.push_back(dline(b, sets / 2 + 1 + b, 5 * nb + b));
    foreach (nq[i]) begin
      dwrite(nq[i], "write of the directed partition after the power-up");
      check_install(nq[i], dw, "directed write after the power-up");
      dread_expect(nq[i], 1'b0, "read after the power-up");
    end
    env.cycles(1500);
    check(gib_tb_maint_obs::way_installs(dw) > n_inst + nq.size(),
          "traffic did not install into way D after its power-up");
    // ---- every way but way 0 shut down; the last one refused
    off = '0;
    for (int unsigned w = 1; w < ways; w++) begin
      what = $sformatf("shutdown of way %0d", w);
      way_cmd(KIND_WAY_SHUT, w, what, st);
      check(st[ST_DONE] && !st[ST_ERROR], $sformatf("%s: status %08h", what, st));
      off = off | (16'h1 << w);
      check_way_power(en, off, what);
    end
    env.cycles(1000);
    n_dones = gib_tb_maint_obs::op_dones[0];
    way_cmd(KIND_WAY_SHUT, 0, "shutdown of the last way", st);
    check(st[ST_DONE] && st[ST_ERROR] && !st[ST_WROTE], $sformatf(
          "shutdown of the last way not refused: status %08h (expected DONE and ERROR)", st));
    check_way_power(en, off, "after the refused shutdown");
    way_cmd(KIND_WAY_SHUT, dw, "shutdown of a way already off", st);
    check_status(st, 1'b0, "shutdown of a way already off");
    way_cmd(KIND_WAY_UP, 0, "power-up of a way that is on", st);
    check_status(st, 1'b0, "power-up of a way that is on");
    check(gib_tb_maint_obs::op_dones[0] == n_dones,
          "a refused or no-op way command reached a bank");
    check_way_power(en, off, "after the no-op way commands");
    foreach (dq[i]) dwrite(dq[i], "write with one way on");
    env.cycles(1000);
    for (int unsigned w = 1; w < ways; w++) begin
      what = $sformatf("power-up of way %0d", w);
      way_cmd(KIND_WAY_UP, w, what, st);
      check_status(st, 1'b0, what);
      off = off & ~(16'h1 << w);
    end
    check_way_power(en, off, "after every power-up");
    gib_dv_log::info(name, $sformatf("%0d traffic bursts during the way commands", trf_bursts));
    stop_traffic("traffic");
    check_no_violation(name);
    env.readback(name);
  endtask
endclass
