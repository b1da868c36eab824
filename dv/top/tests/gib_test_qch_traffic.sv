// gib_test_qch_traffic: repeated quiescence requests under random traffic with both policies.
//
// Function: first the reset values of CG_CTRL, RET_CTRL, Q_POLICY and PWR_STATUS. Then ROUNDS
//   rounds of random traffic on every port (random bursts with backpressure and random memory
//   latency, checked by the scoreboard); in each round, after a random delay, QREQn falls
//   under traffic with Q_POLICY.CLEAN_FIRST alternating 0 (dirty lines kept in retention) and 1
//   (whole-cache clean first). After each accept the stopped state is checked (power
//   controller specification, Quiesce sequence: no AR or AW handshake at any port, PWR_STATUS
//   Q_STOPPED with every bank idle and in retention, no bank clock edge, memory quiet; with
//   CLEAN_FIRST every bank clean and every byte of the memory image that the model knows
//   exactly equal to the model), then QREQn rises and the traffic completes. With +ret=1
//   gating and long-idle retention are enabled with a programmed wake time (RET_CTRL:
//   RET_WAKE_CYCLES 7, RET_IDLE_CYCLES 64) and rounds end with an idle gap long enough for
//   long-idle retention, which must be entered at least once; no bank clock edge may come in
//   retention or in the wake time after it. The test ends with a read-back of every touched
//   line, then a last clean-first quiesce (with +ret=1 requested in long-idle retention after
//   new dirty lines: the controller wakes and cleans first) and a comparison of the memory
//   image with the model: no dirty line lost.
// Latency, handshakes: random valid delays, backpressure and memory latency (20 to 200).
class gib_test_qch_traffic extends gib_test_pwr_base;
  localparam int unsigned ROUNDS = 6;
  localparam int unsigned RET_WAKE = 7;
  localparam int unsigned RET_IDLE = 64;

  bit          ret;
  int unsigned bursts;
  int unsigned accepts;
  int unsigned busy_rounds;  // rounds whose QREQn fell with bursts still in flight
  longint      fig_min;
  longint      fig_max;

  function new(gib_tb_env env_i);
    int unsigned v;
    super.new(env_i, "qch_traffic");
    if (!$value$plusargs("ret=%d", v)) v = 0;
    ret = (v != 0);
    if (!$value$plusargs("bursts=%d", bursts)) bursts = 30;
    accepts     = 0;
    busy_rounds = 0;
    fig_min     = -1;
    fig_max     = -1;
  endfunction

  task apply_policy(bit cf);
    if (ret) set_power(1'b1, 8, 1'b1, RET_WAKE, RET_IDLE, cf, 1'b0);
    else set_power(1'b1, 8, 1'b0, 16, 4096, cf, 1'b0);
  endtask

  // One quiescence request under traffic: accept, stopped state, exit
  task one_quiesce(string what, output bit ok);
    int     res;
    longint fig;
    longint xfig;
    ok = 1'b0;
    quiesce(50000, what, res, fig);
    check(res == Q_ACCEPT, $sformatf(
          "%s: the request was %s",
          what,
          (res == Q_DENY) ? "denied (DENY_PENDING clear)" : "not answered"
          ));
    if (res == Q_TIMEOUT) return;
    if (res == Q_ACCEPT) begin
      accepts++;
      if (fig_min < 0 || fig < fig_min) fig_min = fig;
      if (fig > fig_max) fig_max = fig;
      gib_info($sformatf(
               "%s: accepted %0d cycles after QREQn (CLEAN_FIRST %0d)", what, fig, clean_first));
      check_stopped(80, what);
    end
    unquiesce(2000, {what, " exit"}, xfig);
    ok = xfig >= 0;
  endtask

  virtual task run();
    bit          ok;
    int unsigned delay;
    longint      r0;
    wait_run(4 * env.cfg.sets_per_bank + 100);
    check_power_reset_values();
    set_random_timing();
    build_conflict_lines(env.cfg.num_ways / 2);
    for (int unsigned r = 0; r < ROUNDS; r++) begin
      apply_policy(r[0]);
      for (int unsigned i = 0; i < bursts; i++)
      foreach (env.masters[p]) env.masters[p].issue(rand_txn(p, 1'b1));
      delay = 50 + $urandom % 400;
      env.cycles(delay);
      if (!env.all_idle()) busy_rounds++;
      one_quiesce($sformatf("round %0d", r), ok);
      if (!ok) return;
      env.wait_idle(400000, $sformatf("round %0d traffic", r));
      if (ret) begin
        // long idle: every gate closes, then RET_IDLE cycles later the banks enter retention
        r0 = gib_tb_pwr_obs::retain_rises;
        env.cycles(RET_IDLE + 3000);
        check(gib_tb_pwr_obs::retain_rises > r0, $sformatf(
              "round %0d: no long-idle retention in %0d idle cycles", r, RET_IDLE + 3000));
      end
    end
    check(busy_rounds >= ROUNDS / 2, $sformatf(
          "only %0d of %0d quiescence requests came under traffic", busy_rounds, ROUNDS));
    gib_info($sformatf(
             "%0d rounds (%0d under traffic): %0d accepts in %0d to %0d cycles, %0d retentions",
             ROUNDS,
             busy_rounds,
             accepts,
             fig_min,
             fig_max,
             gib_tb_pwr_obs::retain_rises
             ));
    env.readback(name);
    // no dirty line lost: a last clean-first quiesce writes every dirty line to memory; with
    // retention it comes in long-idle retention with dirty lines, so the controller must wake
    // and clean first
    apply_policy(1'b1);
    if (ret) begin
      for (int unsigned i = 0; i < 2 * nb; i++) begin
        one(i % env.np, env.seq.line(1'b1, env.line_addr(i % nb, 60 + i, 700 + i), 8'(i)),
            "dirty line before the last retention");
      end
      r0 = gib_tb_pwr_obs::retain_rises;
      for (int unsigned n = 0; n < RET_IDLE + 3000 && gib_tb_pwr_obs::retain_rises == r0; n++) begin
        settle();
      end
      check(gib_tb_pwr_obs::retain_rises > r0 && gib_tb_pwr_obs::retain,
            "no long-idle retention before the last quiesce");
    end else env.cycles(50);
    one_quiesce("final clean-first quiesce", ok);
    check(gib_tb_pwr_obs::ret_edges == 0, $sformatf(
          "%0d bank clock edges while retain was high", gib_tb_pwr_obs::ret_edges));
    check(gib_tb_pwr_obs::wake_edges == 0, $sformatf(
          "%0d bank clock edges within the wake time after retain fell", gib_tb_pwr_obs::wake_edges
          ));
    gib_info($sformatf("memory image compared with the model on %0d bytes in all", mem_bytes_checked
             ));
  endtask
endclass
