// gib_test_perf_clock_gate: clock gate closing after the last activity, every bank and the
// prefetcher (requirements, Power timing: a bank is clock-gated within 16 idle cycles).
//
// Function: at the reset setting of CG_CTRL (gating on, 8 idle cycles; read back first), for
//   each bank in turn a read miss to a line of that bank (its fill trains the prefetcher),
//   then idle. The gates are observed through the probe gib_tb_pwr_probe of each unit's own
//   clock input, which is the gated clock of the power and quiesce controller. Figure per unit:
//   cycles from its last activity (the last cycle with its registered idle output low) to the
//   first cycle without a clock edge; printed, at most 16 (requirement), and equal to
//   max(cg_idle_cycles, 2) + 1 (power controller specification, Idle counter and gate enable:
//   closed 8 cycles after the unit first reports idle, 9 from its last activity). Each bank must
//   have been active and gated in its round, and the prefetcher active and gated at least once.
//   Then, on bank 0 or the last bank: cg_idle_cycles 20 (figure 21) and 0 (acts as 2, figure
//   3); with CG_ENABLE clear the clock never stops over 300 idle cycles. Ends with a read-back.
// Latency, handshakes: zero valid delays, memory latency 40 cycles.
class gib_test_perf_clock_gate extends gib_test_pwr_base;
  localparam int unsigned TARGET = 16;
  localparam int unsigned QUIET = 60;  // cycles without an edge that count as gated

  int unsigned pf_rounds;

  function new(gib_tb_env env_i);
    super.new(env_i, "perf_clock_gate");
    pf_rounds = 0;
  endfunction

  // One read miss to bank b, then idle; the closing figure of bank b (and of the prefetcher
  // when it worked) against lim; returns the bank's figure
  task one_round(int unsigned b, int unsigned tag, int unsigned lim, string what,
                 output longint fig);
    longint      t0;
    longint      a;
    longint      pf_fig;
    bit          ok;
    int unsigned p;
    fig = -1;
    p   = b % env.np;
    settle();
    t0 = gib_tb_pwr_obs::cyc;
    a  = env.line_addr(b, 8 + tag, 100 + tag);
    one(p, env.seq.line(1'b0, a, 8'(tag)), what);
    env.wait_idle(20000, what);
    wait_gated(b, QUIET, 5000, ok);
    check(ok, $sformatf(
          "%s: bank %0d clock never stopped for %0d cycles after its work", what, b, QUIET));
    if (!ok) return;
    check(gib_tb_pwr_obs::last_busy[b] >= t0, $sformatf(
          "%s: bank %0d idle output never low during its read miss", what, b));
    fig = gib_tb_pwr_obs::last_edge[b] + 1 - gib_tb_pwr_obs::last_busy[b];
    gib_info($sformatf("%s: bank %0d gate closed %0d cycles after its last activity", what, b, fig
             ));
    // the requirement's target is set at the default setting
    if (lim == 8)
      check(fig <= TARGET, $sformatf(
            "%s: bank %0d gated %0d cycles after its last activity, target at most %0d",
            what,
            b,
            fig,
            TARGET
            ));
    check(fig == lim + 1, $sformatf(
          "%s: bank %0d gated %0d cycles after its last activity, the specification gives %0d",
          what,
          b,
          fig,
          lim + 1
          ));
    // the prefetcher, when the fill gave it work
    wait_gated(PF, QUIET, 5000, ok);
    check(ok, $sformatf("%s: prefetcher clock never stopped for %0d cycles", what, QUIET));
    if (ok && gib_tb_pwr_obs::last_busy[PF] >= t0) begin
      pf_rounds++;
      pf_fig = gib_tb_pwr_obs::last_edge[PF] + 1 - gib_tb_pwr_obs::last_busy[PF];
      gib_info($sformatf(
               "%s: prefetcher gate closed %0d cycles after its last activity", what, pf_fig));
      if (lim == 8)
        check(pf_fig <= TARGET, $sformatf(
              "%s: prefetcher gated %0d cycles after its last activity, target at most %0d",
              what,
              pf_fig,
              TARGET
              ));
      check(pf_fig == lim + 1, $sformatf(
            "%s: prefetcher gated %0d cycles after its last activity, the specification gives %0d",
            what,
            pf_fig,
            lim + 1
            ));
    end
  endtask

  virtual task run();
    longint      fig;
    longint      worst;
    longint      e0;
    longint      t0;
    int unsigned gaps;
    longint      a;
    env.set_full_speed();
    env.mem.set_latency(40, 40, 20, 20);
    wait_run(4 * env.cfg.sets_per_bank + 100);
    rd_exp(R_CG_CTRL, CG_CTRL_RESET, '1, "CG_CTRL reset value");
    worst = -1;
    for (int unsigned b = 0; b < nb; b++) begin
      one_round(b, b, 8, "default setting", fig);
      if (fig > worst) worst = fig;
    end
    check(pf_rounds > 0, "the prefetcher never worked after a fill: its gate was not measured");
    gib_info($sformatf(
             "worst gate closing after the last activity %0d cycles over %0d banks (target <= %0d)",
             worst,
             nb,
             TARGET
             ));
    check(worst >= 0, "no gate closing was measured");
    // Other settings (power controller specification: lim = max(cg_idle_cycles, 2))
    set_power(1'b1, 20, 1'b0, 16, 4096, 1'b0, 1'b0);
    one_round(0, 10, 20, "cg_idle_cycles 20", fig);
    set_power(1'b1, 0, 1'b0, 16, 4096, 1'b0, 1'b0);
    one_round(nb - 1, 11, 2, "cg_idle_cycles 0", fig);
    // Gating off: the clock runs in every cycle while idle
    set_power(1'b0, 8, 1'b0, 16, 4096, 1'b0, 1'b0);
    a = env.line_addr(0, 30, 77);
    one(0, env.seq.line(1'b0, a, 8'h3), "gating off");
    env.wait_idle(20000, "gating off");
    settle();
    e0   = gib_tb_pwr_obs::edges[0];
    t0   = gib_tb_pwr_obs::cyc;
    gaps = 0;
    repeat (300) begin
      settle();
      if (gib_tb_pwr_obs::quiet_cycles(0) != 0) gaps++;
    end
    check(gaps == 0 && gib_tb_pwr_obs::edges[0] - e0 == gib_tb_pwr_obs::cyc - t0, $sformatf(
          "CG_ENABLE clear: bank 0 clock stopped in %0d of 300 idle cycles", gaps));
    set_power(1'b1, 8, 1'b0, 16, 4096, 1'b0, 1'b0);
    env.readback(name);
  endtask
endclass
