// gib_test_retention: long-idle retention, its wake time and the data kept in it (power
// controller specification, Retention: Long idle and Wake).
//
// Function: retention on long idle enabled with a programmed wake time (RET_CTRL: RET_ENABLE
//   1, RET_WAKE_CYCLES RET_WAKE, RET_IDLE_CYCLES RET_IDLE; CG_CTRL gating on). Two dirty lines
//   per bank are written, then the cache idles: once every gate is closed (probe of each
//   unit's clock input), retain must rise after RET_IDLE + 1 to RET_IDLE + 4 cycles (figure
//   printed); PWR_STATUS reads RETAIN set for every bank and Q_RUN, and APB accesses do not
//   wake the cache; no bank clock edge comes while retain is high. A line read is then issued:
//   its AR waits the exit decision and the wake time, RET_WAKE + 1 to RET_WAKE + 3 cycles (the
//   specification: the first access pays ret_wake_cycles + 2 cycles), no bank clock edge comes
//   in the RET_WAKE + 1 cycles after retain falls, and the read is a hit of at most 10 cycles
//   with the written data (scoreboard). Every written line then reads back as a hit; a second
//   retention is left by a full-line write, whose AW waits the wake time likewise. The dirty
//   lines are never written to memory on the way (kept in the retained arrays). Ends with a
//   read-back of every touched line.
// Latency, handshakes: zero valid delays and no backpressure; memory latency 40 cycles.
class gib_test_retention extends gib_test_pwr_base;
  localparam int unsigned RET_IDLE = 300;
  localparam int unsigned RET_WAKE = 20;
  localparam int unsigned HIT_TARGET = 10;

  function new(gib_tb_env env_i);
    super.new(env_i, "retention");
  endfunction

  // Waits until the banks are in retention; returns the entry figure (cycles from the first
  // cycle with every gate closed to the first with retain high), -1 when it never came
  task wait_retention(string what, output longint fig);
    longint      r0;
    longint      closed_from;
    int unsigned k;
    fig = -1;
    r0  = gib_tb_pwr_obs::retain_rises;
    k   = 0;
    settle();
    while (gib_tb_pwr_obs::retain_rises == r0 && k < RET_IDLE + 10000) begin
      settle();
      k++;
    end
    check(gib_tb_pwr_obs::retain_rises > r0, $sformatf(
          "%s: no retention within %0d idle cycles (RET_IDLE_CYCLES %0d)", what, k, RET_IDLE));
    if (gib_tb_pwr_obs::retain_rises == r0) return;
    closed_from = 0;
    for (int unsigned b = 0; b < nb; b++)
      if (gib_tb_pwr_obs::last_edge[b] + 1 > closed_from)
        closed_from = gib_tb_pwr_obs::last_edge[b] + 1;
    if (gib_tb_pwr_obs::last_edge[PF] + 1 > closed_from)
      closed_from = gib_tb_pwr_obs::last_edge[PF] + 1;
    fig = gib_tb_pwr_obs::retain_rise - closed_from;
    gib_info($sformatf(
             "%s: retain high %0d cycles after every gate closed (RET_IDLE_CYCLES %0d)",
             what,
             fig,
             RET_IDLE
             ));
    check(fig >= RET_IDLE + 1 && fig <= RET_IDLE + 4, $sformatf(
          "%s: retention entered %0d cycles after every gate closed, expected %0d to %0d",
          what,
          fig,
          RET_IDLE + 1,
          RET_IDLE + 4
          ));
  endtask

  // Cycles an address channel waited: ARVALID or AWVALID high from the cycle after the
  // burst was taken from the agent's queue to the handshake
  function longint addr_wait(gib_dv_agents_pkg::gib_axi_txn t);
    return t.t_addr - t.t_start - 1;
  endfunction

  virtual task run();
    longint                               lines [$];
    longint                               fig;
    longint                               w;
    longint                               hit;
    logic                          [31:0] st;
    logic                          [31:0] banks;
    gib_dv_agents_pkg::gib_axi_txn        t;
    env.set_full_speed();
    env.mem.set_latency(40, 40, 20, 20);
    wait_run(4 * env.cfg.sets_per_bank + 100);
    banks = (32'h1 << nb) - 1;
    set_power(1'b1, 8, 1'b1, RET_WAKE, RET_IDLE, 1'b0, 1'b0);
    for (int unsigned b = 0; b < nb; b++)
      for (int unsigned k = 0; k < 2; k++) lines.push_back(env.line_addr(b, 50 + k, 500 + k));
    foreach (lines[i]) one(i % env.np, env.seq.line(1'b1, lines[i], 8'(i)), "dirty line write");
    env.wait_idle(20000, "writes");

    // Entry on long idle
    wait_retention("first retention", fig);
    if (fig < 0) return;
    reg_rd(R_PWR_STATUS, st);
    check(st[7:4] == 4'(banks), $sformatf(
          "PWR_STATUS.RETAIN %h in long-idle retention, expected %h", st[7:4], banks));
    check(st[2:0] == 3'(QS_RUN), $sformatf(
          "PWR_STATUS.Q_STATE %0d in long-idle retention, expected Q_RUN", st[2:0]));
    rd_exp(R_RET_CTRL, {16'(RET_IDLE), 8'(RET_WAKE), 8'h01}, '1, "RET_CTRL in retention");
    env.cycles(200);
    settle();
    check(gib_tb_pwr_obs::retain, "retention left after APB reads with no request");
    check(gib_tb_pwr_obs::ret_edges == 0, $sformatf(
          "%0d bank clock edges while retain was high", gib_tb_pwr_obs::ret_edges));

    // First access after the wake: a read hit of a dirty line
    t = env.seq.line(1'b0, lines[0], 8'h21);
    one(0, t, "first read after retention");
    w   = addr_wait(t);
    hit = t.t_first - t.t_addr;
    gib_info($sformatf(
             "first read after retention: AR waited %0d cycles (wake %0d), hit %0d, %0d in all",
             w,
             RET_WAKE,
             hit,
             t.t_first - t.t_start - 1
             ));
    check(gib_tb_pwr_obs::retain_fall > gib_tb_pwr_obs::retain_rise,
          "retain did not fall for the first read");
    check(w >= RET_WAKE + 1 && w <= RET_WAKE + 3, $sformatf(
          "first read after retention: AR waited %0d cycles, expected %0d to %0d (wake time)",
          w,
          RET_WAKE + 1,
          RET_WAKE + 3
          ));
    check(hit <= HIT_TARGET, $sformatf(
          "first read after retention: hit latency %0d cycles, target at most %0d", hit, HIT_TARGET
          ));
    check(gib_tb_pwr_obs::wake_edges == 0, $sformatf(
          "%0d bank clock edges within RET_WAKE_CYCLES + 1 cycles after retain fell",
          gib_tb_pwr_obs::wake_edges
          ));
    foreach (lines[i]) begin
      one(i % env.np, env.seq.line(1'b0, lines[i], 8'(i)), "read after retention");
      check(mem_reads(lines[i]) == 0, $sformatf(
            "line %010h read memory after retention: contents not kept", lines[i]));
    end
    env.wait_idle(20000, "reads after retention");

    // Second retention, left by a write
    wait_retention("second retention", fig);
    if (fig < 0) return;
    t = env.seq.line(1'b1, lines[1], 8'h22);
    one(1 % env.np, t, "first write after retention");
    w = addr_wait(t);
    gib_info($sformatf("first write after retention: AW waited %0d cycles", w));
    check(w >= RET_WAKE + 1 && w <= RET_WAKE + 3, $sformatf(
          "first write after retention: AW waited %0d cycles, expected %0d to %0d (wake time)",
          w,
          RET_WAKE + 1,
          RET_WAKE + 3
          ));
    check(gib_tb_pwr_obs::wake_edges == 0 && gib_tb_pwr_obs::ret_edges == 0, $sformatf(
          "bank clock edges in retention (%0d) or in the wake time (%0d)",
          gib_tb_pwr_obs::ret_edges,
          gib_tb_pwr_obs::wake_edges
          ));
    foreach (lines[i])
      check(mem_writes(lines[i]) == 0, $sformatf(
            "dirty line %010h written to memory around long-idle retention", lines[i]));
    env.readback(name);
  endtask
endclass
