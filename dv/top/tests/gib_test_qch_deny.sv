// gib_test_qch_deny: denial of a quiescence request while requests wait at the ports
// (Q_POLICY.DENY_PENDING; power controller specification, Quiesce sequence, Deny).
//
// Function: phase 1, DENY_PENDING set: every port issues a stream of reads and writes with
//   zero valid delays, so an AR or AW waits at the ports; QREQn low is answered with QDENY
//   high and QACCEPTn stays high (figure printed, at most DENY_MAX cycles); while QREQn stays
//   low the cache runs normally (handshakes go on at the ports, PWR_STATUS.Q_STATE reads
//   Q_DENIED, QDENY stays high, QACCEPTn stays high); QREQn high lowers QDENY (Q_CONTINUE,
//   then Q_RUN; figure printed) and the traffic completes with the model's data. Phase 2,
//   DENY_PENDING set, nothing waiting on an idle cache: the request is accepted, Q_STOPPED
//   checked, exit. Phase 3, DENY_PENDING clear with requests waiting: the request is accepted
//   after the in-flight work drains, the waiting requests stay held (no handshake, QACTIVE
//   high) and complete after the exit. QACTIVE is high under traffic. The Q-channel agent
//   checks the LPI handshake rules every cycle (AMBA Low Power Interface Specification,
//   Q-Channel, Handshake signaling rules). Ends with a read-back of every touched line.
// Latency, handshakes: zero valid delays and no backpressure on the ports; memory 20 to 60.
class gib_test_qch_deny extends gib_test_pwr_base;
  localparam int unsigned DENY_MAX = 64;
  localparam int unsigned STREAM = 60;  // bursts per port and phase

  function new(gib_tb_env env_i);
    super.new(env_i, "qch_deny");
  endfunction

  task start_streams(int unsigned n);
    for (int unsigned i = 0; i < n; i++)
      foreach (env.masters[p]) env.masters[p].issue(rand_txn(p, 1'b1));
  endtask

  function bit any_waiting();
    foreach (env.masters[p])
    if (env.masters[p].vif.arvalid === 1'b1 || env.masters[p].vif.awvalid === 1'b1) return 1'b1;
    return 1'b0;
  endfunction

  virtual task run();
    int                 res;
    longint             fig;
    longint             xfig;
    int unsigned        hs;
    bit                 pins_ok;
    logic        [31:0] st;
    env.set_full_speed();
    env.mem.set_latency(20, 60, 10, 40);
    build_conflict_lines(1);
    wait_run(4 * env.cfg.sets_per_bank + 100);
    set_power(1'b1, 8, 1'b0, 16, 4096, 1'b0, 1'b1);

    // Phase 1: denied while requests wait
    start_streams(STREAM);
    env.cycles(40);
    check(any_waiting(), "phase 1: no AR or AW waiting at any port before QREQn");
    check(env.qch.vif.qactive === 1'b1, "phase 1: QACTIVE low with traffic in flight");
    quiesce(2000, "phase 1", res, fig);
    check(res == Q_DENY, $sformatf(
          "DENY_PENDING set, requests waiting: the request was %s, not denied",
          (res == Q_ACCEPT) ? "accepted" : "not answered"
          ));
    if (res == Q_TIMEOUT) return;
    gib_info($sformatf("QREQn low to QDENY high %0d cycles with requests waiting", fig));
    check(fig <= DENY_MAX, $sformatf("QDENY %0d cycles after QREQn, more than %0d", fig, DENY_MAX));
    if (res == Q_DENY) begin
      pins_ok = 1'b1;
      fork
        count_handshakes(600, hs);
        begin
          repeat (600) begin
            @(posedge env.ctrl.clk);
            if (env.qch.vif.qdeny !== 1'b1 || env.qch.vif.qacceptn !== 1'b1) pins_ok = 1'b0;
          end
        end
        reg_rd(R_PWR_STATUS, st);
      join
      check(pins_ok, "Q_DENIED: QDENY fell or QACCEPTn fell while QREQn stayed low");
      check(hs > 0, "Q_DENIED: no AR or AW handshake at the ports in 600 cycles (traffic stopped)");
      check(st[2:0] == 3'(QS_DENIED), $sformatf(
            "PWR_STATUS.Q_STATE %0d while denied, expected Q_DENIED (%0d)", st[2:0], QS_DENIED));
      gib_info($sformatf("Q_DENIED: %0d AR and AW handshakes at the ports in 600 cycles", hs));
      unquiesce(200, "end of the denial", xfig);
      gib_info($sformatf("QREQn high to QDENY low %0d cycles", xfig));
    end else if (res == Q_ACCEPT) begin
      unquiesce(2000, "exit after a wrong accept", xfig);
    end
    env.wait_idle(400000, "phase 1 traffic");
    reg_rd(R_PWR_STATUS, st);
    check(st[2:0] == 3'(QS_RUN), $sformatf("PWR_STATUS.Q_STATE %0d after the denial", st[2:0]));

    // Phase 2: nothing waiting, DENY_PENDING set: accepted
    env.cycles(100);
    quiesce(2000, "phase 2", res, fig);
    check(res == Q_ACCEPT, "DENY_PENDING set, nothing waiting: the request was not accepted");
    if (res == Q_TIMEOUT) return;
    gib_info($sformatf(
             "nothing waiting: QREQn low to %s %0d cycles",
             (res == Q_ACCEPT) ? "QACCEPTn low" : "QDENY high",
             fig
             ));
    if (res == Q_ACCEPT) check_stopped(100, "phase 2");
    unquiesce(2000, "phase 2 exit", xfig);

    // Phase 3: DENY_PENDING clear, requests waiting: accepted after the drain, requests held
    set_power(1'b1, 8, 1'b0, 16, 4096, 1'b0, 1'b0);
    start_streams(STREAM);
    env.cycles(40);
    check(any_waiting(), "phase 3: no AR or AW waiting at any port before QREQn");
    quiesce(20000, "phase 3", res, fig);
    check(res == Q_ACCEPT, $sformatf(
          "DENY_PENDING clear, requests waiting: the request was %s, not accepted",
          (res == Q_DENY) ? "denied" : "not answered"
          ));
    if (res == Q_TIMEOUT) return;
    gib_info($sformatf("requests waiting, no denial: QREQn low to QACCEPTn low %0d cycles", fig));
    if (res == Q_ACCEPT) begin
      check(any_waiting(), "phase 3: no request left waiting in Q_STOPPED");
      check(env.qch.vif.qactive === 1'b1, "phase 3: QACTIVE low with requests waiting");
      check_stopped(200, "phase 3");
    end
    unquiesce(2000, "phase 3 exit", xfig);
    env.wait_idle(400000, "phase 3 traffic");
    env.readback(name);
  endtask
endclass
