// gib_test_wbatch_regs: registers 0x3C0 to 0x3FF of the write-back batching chapter (Registers,
// Interrupt) and the counters against the test's own counts.
//
// Function: reset values (WB_CTRL 0, WB_PARAM LEVEL = the high-water mark and EAGER_INTERVAL 16,
//   WB_HOLD 0x10000, WB_WAKE_LIMIT 0, WB_STATUS and every counter 0, IRQ_ENABLE bit 9 0); write
//   masks (all ones written to each RW register read back as its fields), a write to a RO
//   register, a partial write and a misaligned read answer PSLVERR, WB_CNT_CTRL reads 0,
//   mem_sr_allow stays low with WB_CTRL 0 whatever the memory does. Then, with the prefetcher
//   off, against the memory model (idle time 32, exit latency 100): WB_STATUS in self-refresh
//   with n victims held (ALLOW, ACTIVE, HOLD, HELD = n); drains by Read, Level, Hold time and
//   Forced twice (BATCH_EN cleared; a range clean over one held victim, its writeback and the
//   clean's in memory at DONE): drain counters 1, 1, 1, 2; WB_HELD the victims the test held (the
//   one that reaches the level may be queued after its trigger: held or not); WB_SR_ENTRIES equal
//   to the model's entries, WB_SR_CYCLES and WB_ALLOW_CYCLES within two cycles a self-refresh of
//   the model's counts; CLEAR zeroes every counter. Wake event: with exit latency 400 and
//   WB_WAKE_LIMIT 100 a read miss in self-refresh sets IRQ_RAW bit 9 (the pin only once
//   IRQ_ENABLE bit 9 is set); the W1C of IRQ_STATUS bit 9 clears it and lowers the pin; with
//   WB_WAKE_LIMIT 1,000 (above the exit latency) the same read sets nothing. Batching without
//   self-refresh (BATCH_EN alone): a victim held with WB_STATUS HOLD and no ALLOW, drained by a
//   read miss; SR_EN set over a held victim lets the memory enter. Last: read-back, whole-cache
//   clean, memory image. Every eviction is checked by the probe.
// Latency, handshakes: memory at full speed (read 40, write 20 cycles).
class gib_test_wbatch_regs extends gib_test_wbatch_base;
  localparam int unsigned SR_IDLE = 32;
  localparam int unsigned SR_EXIT = 100;

  int unsigned next_set;
  int unsigned held_n;
  // Victims that reached the batch level: each becomes queued (D2) after the Level trigger its
  // allocation raised, or just before it, so it is held or not by pipeline timing
  int unsigned held_extra;

  function new(gib_tb_env env_i);
    super.new(env_i, "wbatch_regs");
    next_set   = 3;
    held_n     = 0;
    held_extra = 0;
  endfunction

  // A fresh dirty set of bank b, filled now, evicted later by hold()
  task dirty_set(int unsigned b, output int unsigned s);
    s = next_set++;
    fill_set_dirty(b, s, 100, "dirty set");
  endtask

  // One dirty eviction of set s of bank b (checked by the tag pipeline probe); with level_hit
  // it is the one that reaches the batch level, held or not by pipeline timing
  task evict(int unsigned b, int unsigned s, bit level_hit);
    longint ev0;
    ev0 = gib_tb_wbatch_obs::dirty_evictions[b];
    evict_one(b, s, 100 + nw, "evicting write");
    check(gib_tb_wbatch_obs::dirty_evictions[b] == ev0 + 1, $sformatf(
          "premise: the evicting write to set %0d of bank %0d made %0d dirty evictions, not 1",
          s,
          b,
          gib_tb_wbatch_obs::dirty_evictions[b] - ev0
          ));
    if (level_hit) held_extra++;
    else held_n++;
  endtask

  task hold(int unsigned b, int unsigned s);
    evict(b, s, 1'b0);
  endtask

  task irq_pin(bit level, string what);
    bit seen;
    wait_irq(level, 8, seen);
    check(seen, $sformatf("%s: irq pin not %0d within 8 pclk cycles", what, level));
  endtask

  task reset_values();
    logic [31:0] v;
    rd_exp(R_WB_CTRL, 32'h0, '1, "WB_CTRL reset");
    rd_exp(R_WB_PARAM, {8'h0, 8'd16, 12'h0, 4'(hw)}, '1, "WB_PARAM reset");
    rd_exp(R_WB_HOLD, 32'h0001_0000, '1, "WB_HOLD reset");
    rd_exp(R_WB_WAKE_LIMIT, 32'h0, '1, "WB_WAKE_LIMIT reset");
    rd_exp(R_WB_STATUS, 32'h0, '1, "WB_STATUS reset");
    rd_exp(R_WB_CNT_CTRL, 32'h0, '1, "WB_CNT_CTRL reads 0");
    for (int unsigned i = 0; i < WC_NUM; i++)
      rd_exp(R_WB_CNT0 + 12'(4 * i), 32'h0, '1, {cnt_name(i), " reset"});
    reg_rd(R_IRQ_ENABLE, v);
    check(v[IRQ_WB_BIT] == 1'b0, $sformatf("IRQ_ENABLE bit 9 %0d after reset", v[IRQ_WB_BIT]));
    // write masks
    reg_wr_chk(R_WB_CTRL, 32'hFFFF_FFFF, 32'h0000_0007);
    reg_wr_chk(R_WB_CTRL, 32'h0, 32'h0);
    reg_wr_chk(R_WB_PARAM, 32'hFFFF_FFFF, 32'h00FF_000F);
    reg_wr_chk(R_WB_HOLD, 32'hFFFF_FFFF, 32'h000F_FFFF);
    reg_wr_chk(R_WB_WAKE_LIMIT, 32'hFFFF_FFFF, 32'h0000_FFFF);
    acc_err(1'b1, R_WB_STATUS, 32'h1, 4'hf, "write to WB_STATUS (RO)");
    acc_err(1'b1, R_WB_CNT0 + 12'(4 * WC_SR_ENTRIES), 32'h1, 4'hf, "write to WB_SR_ENTRIES (RO)");
    acc_err(1'b1, R_WB_CTRL, 32'h7, 4'h1, "partial write to WB_CTRL");
    acc_err(1'b0, R_WB_CTRL + 12'h2, 32'h0, 4'h0, "misaligned read of WB_CTRL");
    rd_exp(R_WB_CTRL, 32'h0, '1, "WB_CTRL after the refused partial write");
    reg_wr_chk(R_WB_PARAM, {8'h0, 8'd16, 12'h0, 4'(hw)}, {8'h0, 8'd16, 12'h0, 4'(hw)});
    reg_wr_chk(R_WB_HOLD, 32'h0001_0000, 32'h0001_0000);
    reg_wr_chk(R_WB_WAKE_LIMIT, 32'h0, 32'h0);
  endtask

  // mem_sr_allow never rises with WB_CTRL 0 (the memory model would enter after SR_IDLE)
  task allow_off_check();
    env.mem_sr.clear_counts();
    env.cycles(20 * SR_IDLE);
    check(env.mem_sr.allow_cycles == 0 && env.mem_sr.entries == 0, $sformatf(
          "mem_sr_allow high with WB_CTRL 0 (%s)", env.mem_sr.summary()));
  endtask

  task counters_vs_model(string what);
    read_wb_counters();
    gib_dv_log::info(name, {what, ":", wb_counters_str()});
    gib_dv_log::info(name, {what, ": model ", env.mem_sr.summary()});
    check(wbc[WC_SR_ENTRIES] == longint'(env.mem_sr.entries), $sformatf(
          "%s: WB_SR_ENTRIES %0d, the model %0d", what, wbc[WC_SR_ENTRIES], env.mem_sr.entries));
    check(
        wbc[WC_SR_CYCLES] <= env.mem_sr.residency + 2 * env.mem_sr.entries + 2 &&
          wbc[WC_SR_CYCLES] + 2 * env.mem_sr.entries + 2 >= env.mem_sr.residency,
        $sformatf(
        "%s: WB_SR_CYCLES %0d, the model %0d", what, wbc[WC_SR_CYCLES], env.mem_sr.residency));
    check(
        wbc[WC_ALLOW] <= env.mem_sr.allow_cycles + 2 * env.mem_sr.entries + 4 &&
          wbc[WC_ALLOW] + 2 * env.mem_sr.entries + 4 >= env.mem_sr.allow_cycles,
        $sformatf(
        "%s: WB_ALLOW_CYCLES %0d, the model %0d", what, wbc[WC_ALLOW], env.mem_sr.allow_cycles));
    check(wbc[WC_HELD] >= longint'(held_n) && wbc[WC_HELD] <= longint'(held_n + held_extra),
          $sformatf(
          "%s: WB_HELD %0d, the test held %0d victims (%0d more may be)",
          what,
          wbc[WC_HELD],
          held_n,
          held_extra
          ));
  endtask

  task drains();
    int unsigned        s0;
    int unsigned        s1;
    int unsigned        s2;
    int unsigned        s3;
    int unsigned        s4;
    int unsigned        bank_b;
    int unsigned        lv;
    logic        [31:0] v;
    int                 idx;
    logic        [31:0] st;
    longint             t0;
    longint             t1;
    bank_b = env.cfg.num_banks - 1;
    lv     = (nv >= 2) ? 2 : 1;
    dirty_set(0, s0);
    dirty_set(bank_b, s1);
    dirty_set(0, s2);
    dirty_set(0, s3);
    dirty_set(0, s4);
    reg_wr_chk(R_WB_CTRL, 32'h0, 32'h0);
    wait_mem_awake_idle(20000, "counter start");
    env.cycles(10);
    clear_wb_counters();
    env.mem_sr.clear_counts();
    wb_setup(SR_EN | BATCH_EN, nv, 16, 0, 0);
    wait_sr(20000, "status");
    // two victims held in self-refresh: WB_STATUS
    hold(0, s0);
    hold(bank_b, s1);
    env.cycles(100);
    reg_rd(R_WB_STATUS, v);
    check(v[0] && v[1] && v[2] && v[13:8] == 6'd2 && v[31:14] == 0 && v[7:3] == 0, $sformatf(
          "WB_STATUS %08h with two victims held in self-refresh (ALLOW, ACTIVE, HOLD, HELD 2)", v));
    // Read drain
    one(0, env.seq.line(1'b0, la(bank_b, 40, 900), 8'h1), "read miss (Read drain)");
    wait_write(la(bank_b, s1, 100), 0, 5000, idx);
    check(idx >= 0, "Read drain: held victim not written back");
    // Level drain: LEVEL = 2 victims in bank 0 (one where the buffer has a single entry)
    reg_wr(R_WB_PARAM, {8'h0, 8'd16, 12'h0, 4'(lv)});
    wait_sr(20000, "level");
    if (lv > 1) hold(0, s2);
    evict(0, (lv > 1) ? s3 : s2, 1'b1);
    wait_write(la(0, (lv > 1) ? s3 : s2, 100), 0, 5000, idx);
    check(idx >= 0, "Level drain: held victims not written back");
    // Hold time drain
    reg_wr(R_WB_PARAM, {8'h0, 8'd16, 12'h0, 4'(nv)});
    reg_wr(R_WB_HOLD, 32'd1000);
    wait_sr(20000, "hold");
    hold(0, s4);
    wait_write(la(0, s4, 100), 0, 5000, idx);
    check(idx >= 0, "Hold drain: held victim not written back");
    // Forced drain: BATCH_EN cleared with a victim held
    reg_wr(R_WB_HOLD, 32'd0);
    dirty_set(0, s0);
    wait_sr(20000, "forced");
    hold(0, s0);
    env.cycles(100);
    reg_wr(R_WB_CTRL, SR_EN);
    wait_write(la(0, s0, 100), 0, 5000, idx);
    check(idx >= 0, "Forced drain: held victim not written back");
    // Forced drain by a maintenance writeback (never held) while a victim is held
    reg_wr(R_WB_CTRL, SR_EN | BATCH_EN);
    dirty_set(0, s0);
    dirty_set(bank_b, s1);
    wait_sr(20000, "maintenance");
    t0 = env.mem.cyc;
    hold(0, s0);
    env.cycles(100);
    reg_rd(R_WB_STATUS, v);
    check(v[0] && v[1] && v[2] && v[13:8] == 6'd1 && v[31:14] == 0 && v[7:3] == 0, $sformatf(
          "WB_STATUS %08h with a victim held before the clean (ALLOW, ACTIVE, HOLD, HELD 1)", v));
    check(mon_wb.writes_since(t0) == 0, "maintenance drain: a memory write before the clean");
    t1 = env.mem.cyc;
    maint_range(OP_CLEAN, la(bank_b, s1, 100), la(bank_b, s1, 100), "clean of one dirty line", st);
    check_status(st, 1'b1, "clean of one dirty line");
    // DONE comes only after the held victim's and the clean's writebacks have their responses
    idx = mon_wb.first_write(la(0, s0, 100), t1);
    check(idx >= 0, "maintenance drain: held victim not written back at the clean's DONE");
    idx = mon_wb.first_write(la(bank_b, s1, 100), t1);
    check(idx >= 0, "maintenance drain: the cleaned line not written back at DONE");
    // every counter against the test's counts, after the last self-refresh ended
    reg_wr_chk(R_WB_CTRL, 32'h0, 32'h0);
    wait_mem_awake_idle(20000, "counter read");
    env.cycles(20);
    counters_vs_model("after five drains");
    check_drain_counts(1, 1, 1, 2, "after five drains");
    check(wbc[WC_EAGER] == 0, "WB_EAGER_CLEANS counted with eager off");
    check(wbc[WC_SR_ENTRIES] >= 5, "premise: fewer than five self-refresh entries");
    clear_wb_counters();
    for (int unsigned i = 0; i < WC_NUM; i++)
      rd_exp(R_WB_CNT0 + 12'(4 * i), 32'h0, '1, {cnt_name(i), " after CLEAR"});
  endtask

  // Batching without self-refresh (BATCH_EN alone, DRAM awake and idle): a victim is held
  // with mem_sr_allow low (WB_STATUS: HOLD, HELD 1, no ALLOW or ACTIVE) until a read miss
  // drains it with DRAM awake; a second held victim, then SR_EN: mem_sr_allow rises over the
  // held victim and the memory enters self-refresh; BATCH_EN cleared drains it
  task batch_without_sr();
    int unsigned        s0;
    int unsigned        s1;
    int unsigned        x0;
    longint             t0;
    logic        [31:0] v;
    int                 idx;
    dirty_set(0, s0);
    dirty_set(0, s1);
    wb_setup(BATCH_EN, nv, 16, 0, 0);
    wait_mem_awake_idle(20000, "batching without self-refresh");
    env.cycles(100);
    x0 = env.mem_sr.entries;
    t0 = env.mem.cyc;
    hold(0, s0);
    env.cycles(2000);
    check(mon_wb.writes_since(t0) == 0, "BATCH_EN alone: the victim was not held");
    reg_rd(R_WB_STATUS, v);
    check(v[2] && v[13:8] == 6'd1 && !v[0] && !v[1], $sformatf(
          "WB_STATUS %08h with a victim held and self-refresh off (HOLD, HELD 1, no ALLOW)", v));
    one(0, env.seq.line(1'b0, la(0, 43, 900), 8'h4), "read miss, self-refresh off");
    wait_write(la(0, s0, 100), t0, 5000, idx);
    check(idx >= 0, "BATCH_EN alone: the read miss did not drain the held victim");
    check(env.mem_sr.entries == x0, "self-refresh entered with SR_EN 0");
    env.cycles(200);
    t0 = env.mem.cyc;
    hold(0, s1);
    env.cycles(200);
    reg_wr_chk(R_WB_CTRL, SR_EN | BATCH_EN, SR_EN | BATCH_EN);
    wait_sr(20000, "SR_EN set over a held victim");
    check(mon_wb.writes_since(t0) == 0, "SR_EN set: the held victim was written");
    reg_wr_chk(R_WB_CTRL, SR_EN, SR_EN);
    wait_write(la(0, s1, 100), t0, 5000, idx);
    check(idx >= 0, "BATCH_EN cleared: the held victim was not written back");
    reg_wr_chk(R_WB_CTRL, 32'h0, 32'h0);
  endtask

  task wake_event();
    logic [31:0] v;
    env.mem_sr.configure(1'b1, SR_IDLE, 400);
    wb_setup(SR_EN, hw, 16, 0, 1000);
    wait_sr(20000, "wake limit above the exit latency");
    one(0, env.seq.line(1'b0, la(0, 41, 900), 8'h2), "read miss, limit 1000");
    rd_exp(R_IRQ_RAW, 32'h0, 32'(1) << IRQ_WB_BIT, "IRQ_RAW bit 9 with the limit 1000");
    reg_wr_chk(R_WB_WAKE_LIMIT, 32'd100, 32'd100);
    wait_sr(20000, "wake limit 100");
    one(0, env.seq.line(1'b0, la(0, 42, 900), 8'h3), "read miss, limit 100");
    rd_exp(R_IRQ_RAW, 32'(1) << IRQ_WB_BIT, 32'(1) << IRQ_WB_BIT, "IRQ_RAW bit 9");
    rd_exp(R_IRQ_STATUS, 32'h0, 32'(1) << IRQ_WB_BIT, "IRQ_STATUS bit 9 while disabled");
    irq_pin(1'b0, "wake event disabled");
    reg_rd(R_IRQ_ENABLE, v);
    wr_ok(R_IRQ_ENABLE, v | (32'(1) << IRQ_WB_BIT), "enable the wake event");
    irq_pin(1'b1, "wake event enabled");
    wr_ok(R_IRQ_STATUS, 32'(1) << IRQ_WB_BIT, "W1C of the wake event");
    irq_pin(1'b0, "after W1C of the wake event");
    rd_exp(R_IRQ_RAW, 32'h0, 32'(1) << IRQ_WB_BIT, "IRQ_RAW bit 9 after W1C");
    reg_rd(R_IRQ_ENABLE, v);
    wr_ok(R_IRQ_ENABLE, v & ~(32'(1) << IRQ_WB_BIT), "disable the wake event");
    reg_wr_chk(R_WB_CTRL, 32'h0, 32'h0);
    env.mem_sr.configure(1'b1, SR_IDLE, SR_EXIT);
  endtask

  virtual task run();
    if (env.mem_sr == null) begin
      gib_dv_log::error(name, "no self-refresh model in the environment");
      return;
    end
    prefetch_off();
    env.set_full_speed();
    env.mem.set_latency(40, 40, 20, 20);
    env.mem.interleave = 1'b0;
    mem_sr_on(SR_IDLE, SR_EXIT);
    start_sr_flag();
    reset_values();
    allow_off_check();
    drains();
    batch_without_sr();
    wake_event();
    check(env.mem_sr.violations == 0, "the memory model saw a handshake violation");
    final_clean_and_image(name);
  endtask
endclass
