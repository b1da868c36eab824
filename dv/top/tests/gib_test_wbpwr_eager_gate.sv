// gib_test_wbpwr_eager_gate: eager write-back passes against the bank clock gate (power
// chapter, Idle counter and gate enable: the gate closes only after qualifying cycles with the
// unit idle; write-back batching chapter, Eager write-back).
//
// Function: prefetcher off, gating on with CG_IDLE_CYCLES = +cg_idle=N, EAGER_INTERVAL =
//   +eager_interval=N (defaults: the reset values 8, 16), memory read latency 300. Each of
//   +tries=N tries (60): with EAGER_EN = 0, four sets of bank 0 filled with dirty lines
//   (full-line writes) and one read miss each (the set enters the bank's recent-set list);
//   with no read outstanding, EAGER_EN set and bank 0 gated; a read hit wakes bank 0, and d
//   cycles later (d swept over the tries, 0 to CG_IDLE_CYCLES + 31) read misses in bank 1
//   start, one at a time, keeping DRAM busy (passes allowed from then); then read hits at
//   random spacing wake bank 0, which idles and gates between passes, until its four passes
//   ran or 60 wakes. The bound checker's a_closed_only_idle (gib_pwr_gate_chk) must never fire
//   (an assertion failure stops the run); bank 0's passes (probe gib_tb_eager_probe) and gate
//   closures between passes (probe gib_tb_pwr_probe) must be non-zero; reads are checked by
//   the scoreboard; a read-back, a whole-cache clean and the memory image against the model.
// Latency, handshakes: memory read 300, write 10 to 40 cycles, ports at full speed.
class gib_test_wbpwr_eager_gate extends gib_test_wbatch_base;
  localparam int unsigned NSETS = 4;
  localparam int unsigned SET_BASE = 8;
  localparam int unsigned MAX_WAKES = 60;
  localparam int unsigned TAG_BASE = 1000;

  int unsigned cg_idle;
  int unsigned interval;
  int unsigned tries;
  bit          bg_stop;
  int unsigned bg_n;
  longint      closures [$];  // first gated cycle of each closure of bank 0's gate

  function new(gib_tb_env env_i);
    super.new(env_i, "wbpwr_eager_gate");
    if (!$value$plusargs("cg_idle=%d", cg_idle)) cg_idle = 8;
    if (!$value$plusargs("eager_interval=%d", interval)) interval = 16;
    if (!$value$plusargs("tries=%d", tries)) tries = 60;
  endfunction

  // Background line read misses in bank 1, one outstanding at a time
  task background(int unsigned p);
    while (!bg_stop) begin
      one(p, env.seq.line(1'b0, la(1, (bg_n % 4) + 1, 5000 + bg_n / 4), 8'h61), "background");
      bg_n++;
    end
  endtask

  // Records the first cycle of every closure of bank 0's gate (one cycle without an edge)
  task watch_gate();
    forever begin
      settle();
      if (gib_tb_pwr_obs::quiet_cycles(0) == 1) closures.push_back(gib_tb_pwr_obs::cyc);
    end
  endtask

  function int unsigned set_of_try(int unsigned i, int unsigned j);
    int unsigned nsets;
    nsets = 1 << gib_pkg::cfg_set_w(env.cfg);
    return SET_BASE + (NSETS * i + j) % (nsets - SET_BASE);
  endfunction

  task one_try(int unsigned i, longint hit);
    int unsigned tag0;
    longint      p0;
    int unsigned wakes;
    int unsigned d;
    bit          gated;
    tag0 = TAG_BASE + i * (nw + 1);
    reg_wr_chk(R_WB_CTRL, 32'h0, 32'h0);
    for (int unsigned j = 0; j < NSETS; j++)
      for (int unsigned t = 0; t < nw; t++)
        env.masters[0].issue(env.seq.line(1'b1, la(0, set_of_try(i, j), tag0 + t), 8'(t % 8)));
    env.masters[0].wait_idle(50000, ok_flag);
    check(ok_flag, $sformatf("try %0d: dirty lines not written within 50000 cycles", i));
    for (int unsigned j = 0; j < NSETS; j++)
      env.masters[0].issue(env.seq.line(1'b0, la(0, set_of_try(i, j), tag0 + nw), 8'(8 + j)));
    env.masters[0].wait_idle(50000, ok_flag);
    check(ok_flag, $sformatf("try %0d: read misses not answered within 50000 cycles", i));
    while (env.mem.aw_wq.size() != 0 || env.mem.b_pend.size() != 0 || env.mem.b_cur != null)
      @(posedge env.ctrl.clk);
    // No read outstanding: eager passes are not allowed yet, and bank 0 gates
    p0 = gib_tb_eager_obs::passes[0];
    reg_wr_chk(R_WB_CTRL, EAGER_EN, EAGER_EN);
    wait_gated(0, 4, 5000, gated);
    check(gated, $sformatf("try %0d: premise: bank 0 did not gate with nothing to do", i));
    // A read hit wakes bank 0; the first background read (its miss request allows eager
    // passes) starts d cycles after it, d swept over the tries, so that the first pass is
    // offered at every cycle of the bank's idle count before its gate closes
    d = i % (cg_idle + 32);
    env.masters[0].issue(env.seq.line(1'b0, hit, 8'h31));
    env.cycles(d);
    bg_stop = 1'b0;
    fork
      background(1 % env.np);
    join_none
    env.masters[0].wait_idle(5000, ok_flag);
    check(ok_flag, $sformatf("try %0d: read hit not answered within 5000 cycles", i));
    // Then wakes at random spacing (sometimes two reads close together) while DRAM is busy
    wakes = 1;
    while (gib_tb_eager_obs::passes[0] - p0 < NSETS && wakes < MAX_WAKES) begin
      env.cycles($urandom % (2 * cg_idle + 24));
      env.masters[0].issue(env.seq.line(1'b0, hit, 8'h31));
      if ($urandom % 3 == 0) begin
        env.cycles(1 + $urandom % (cg_idle + 6));
        env.masters[0].issue(env.seq.line(1'b0, hit, 8'h31));
      end
      env.masters[0].wait_idle(5000, ok_flag);
      check(ok_flag, $sformatf("try %0d: read hit not answered within 5000 cycles", i));
      wakes++;
    end
    bg_stop = 1'b1;
    env.masters[1%env.np].wait_idle(5000, ok_flag);
    check(ok_flag, $sformatf("try %0d: background read not answered within 5000 cycles", i));
    env.cycles(2 * interval + 40);
    reg_wr_chk(R_WB_CTRL, 32'h0, 32'h0);
    gib_dv_log::info(name, $sformatf(
                     "try %0d (d %0d): %0d passes of bank 0 after %0d wakes (%0d passes, %0d %s)",
                     i,
                     d,
                     gib_tb_eager_obs::passes[0] - p0,
                     wakes,
                     gib_tb_eager_obs::passes[0],
                     closures.size(),
                     "gate closures so far"
                     ));
  endtask

  virtual task run();
    longint      hit;
    longint      pc          [$];
    int unsigned between;
    int unsigned gaps_closed;
    int unsigned k;
    prefetch_off();
    env.set_full_speed();
    env.mem.set_latency(300, 300, 10, 40);
    env.mem.interleave = 1'b0;
    set_power(1'b1, cg_idle, 1'b0, 16, 32'h1000, 1'b0, 1'b0);
    wb_setup(32'h0, hw, interval, 0, 0);
    gib_dv_log::info(name, $sformatf(
                     "CG_IDLE_CYCLES %0d, EAGER_INTERVAL %0d, %0d tries", cg_idle, interval, tries
                     ));
    hit = la(0, 2, 7);
    one(0, env.seq.line(1'b0, hit, 8'h30), "fill of the line read by the wakes");
    fork
      watch_gate();
    join_none
    bg_n = 0;
    for (int unsigned i = 0; i < tries; i++) one_try(i, hit);
    env.wait_idle(20000, "end of the tries");
    mem_settle("end of the tries");
    read_wb_counters();
    // closures of bank 0's gate between two of its passes, and pass intervals with a closure
    foreach (gib_tb_eager_obs::bank0_cyc[i]) pc.push_back(gib_tb_eager_obs::bank0_cyc[i]);
    between     = 0;
    gaps_closed = 0;
    k           = 0;
    foreach (closures[c]) begin
      if (pc.size() >= 2 && closures[c] > pc[0] && closures[c] < pc[pc.size()-1]) between++;
    end
    for (int unsigned i = 1; i < pc.size(); i++) begin
      while (k < closures.size() && closures[k] <= pc[i-1]) k++;
      if (k < closures.size() && closures[k] < pc[i]) gaps_closed++;
    end
    gib_dv_log::info(name, $sformatf(
                     "FIGURE CG_IDLE_CYCLES %0d EAGER_INTERVAL %0d: %0d eager passes of bank 0",
                     cg_idle,
                     interval,
                     pc.size()
                     ));
    gib_dv_log::info(name, $sformatf(
                     "FIGURE %0d gate closures of bank 0 between passes, in %0d of %0d %s %0d",
                     between,
                     gaps_closed,
                     (pc.size() > 0) ? pc.size() - 1 : 0,
                     "pass intervals; WB_EAGER_CLEANS",
                     wbc[WC_EAGER]
                     ));
    check(pc.size() > 0, "no eager pass of bank 0 ran: the stimulus did not reach the window");
    check(between > 0 && gaps_closed > 0,
          "bank 0's gate never closed between two eager passes: the window was not reached");
    final_clean_and_image(name);
  endtask
endclass
