// gib_test_perf_qaccept: QREQn low to QACCEPTn low on a clean idle cache (requirements, Power
// timing: QACCEPTn within 64 cycles of QREQn), then the exit and traffic again.
//
// Function: lines of every bank are read (clean lines cached), the cache is left idle until
//   every gate is closed. For each quiesce policy (Q_POLICY.CLEAN_FIRST 0, then 1; a clean
//   cache skips the clean): QREQn low; the figure, cycles from the first cycle with QREQn low
//   to the first with QACCEPTn low, is printed, at most 64 (requirement) and 8 or 9 (power
//   controller specification, Timing of QACCEPTn on a clean idle cache). In Q_STOPPED:
//   QACTIVE low with nothing waiting; a line read then waits at port 0 and raises QACTIVE
//   (combinational from ARVALID, Q-channel, QACTIVE); the stopped state is checked (no AR or
//   AW handshake, PWR_STATUS Q_STOPPED, every bank idle and in retention, memory quiet, no
//   bank clock edge). QREQn high: the exit figure (first cycle with QREQn high to the first
//   with QACCEPTn high) is printed and must cover the wake time: at least ret_wake_cycles + 1
//   and at most ret_wake_cycles + 7 (synchronizer, Q_EXIT, WAKE, wake time, QACCEPTn
//   register). The waiting read then completes as a hit with the model's data; random reads
//   and writes on every port and a read-back of every touched line end the test.
// Latency, handshakes: zero valid delays; Q-channel figures as in gib_test_pwr_base.
class gib_test_perf_qaccept extends gib_test_pwr_base;
  localparam int unsigned TARGET = 64;
  localparam int unsigned SPEC_MIN = 8;
  localparam int unsigned SPEC_MAX = 9;
  localparam int unsigned EXIT_SLACK = 7;

  function new(gib_tb_env env_i);
    super.new(env_i, "perf_qaccept");
  endfunction

  // Waits until every bank and the prefetcher have had no clock edge for n cycles
  task wait_all_gated(int unsigned n, string what);
    bit ok;
    for (int unsigned b = 0; b <= nb; b++) begin
      wait_gated((b == nb) ? PF : b, n, 5000, ok);
      check(ok, $sformatf("%s: %s clock never stopped", what, unit_name((b == nb) ? PF : b)));
    end
  endtask

  virtual task run();
    longint                        lines [$];
    longint                        fig;
    longint                        xfig;
    longint                        worst;
    int                            res;
    int unsigned                   r0;
    gib_dv_agents_pkg::gib_axi_txn t;
    bit                            ok;
    env.set_full_speed();
    env.mem.set_latency(40, 40, 20, 20);
    wait_run(4 * env.cfg.sets_per_bank + 100);
    for (int unsigned i = 0; i < 4 * nb; i++) begin
      lines.push_back(env.line_addr(i % nb, 40 + i, 300 + i));
      one(i % env.np, env.seq.line(1'b0, lines[i], 8'(i)), "clean line read");
    end
    worst = -1;
    for (int unsigned pol = 0; pol < 2; pol++) begin
      set_power(1'b1, 8, 1'b0, 16, 4096, pol[0], 1'b0);
      env.wait_idle(20000, "before the quiescence request");
      wait_all_gated(20, "clean idle cache");
      quiesce(1000, $sformatf("policy %0d", pol), res, fig);
      check(res == Q_ACCEPT, $sformatf(
            "policy %0d: quiescence request on a clean idle cache %s",
            pol,
            (res == Q_DENY) ? "denied" : "not answered"
            ));
      if (res != Q_ACCEPT) return;
      gib_info(
          $sformatf(
          "CLEAN_FIRST %0d: QREQn low to QACCEPTn low %0d cycles (target <= %0d)", pol, fig, TARGET
          ));
      if (fig > worst) worst = fig;
      check(fig <= TARGET, $sformatf(
            "CLEAN_FIRST %0d: QACCEPTn %0d cycles after QREQn, target at most %0d", pol, fig, TARGET
            ));
      check(fig >= SPEC_MIN && fig <= SPEC_MAX, $sformatf(
            "CLEAN_FIRST %0d: QACCEPTn %0d cycles after QREQn, the specification gives %0d to %0d",
            pol,
            fig,
            SPEC_MIN,
            SPEC_MAX
            ));
      env.cycles(2);
      check(env.qch.vif.qactive === 1'b0, "QACTIVE high in Q_STOPPED with no request waiting");
      // a read waits at port 0, held, and makes QACTIVE high
      r0 = mem_reads(lines[pol]);
      t  = env.seq.line(1'b0, lines[pol], 8'h40 + 8'(pol));
      env.masters[0].issue(t);
      env.cycles(3);
      check(env.qch.vif.qactive === 1'b1, "QACTIVE low in Q_STOPPED with an AR waiting");
      check_stopped(200, $sformatf("Q_STOPPED, policy %0d", pol));
      check(env.qch.vif.qactive === 1'b1, "QACTIVE low in Q_STOPPED with an AR waiting");
      unquiesce(1000, "exit", xfig);
      gib_info($sformatf(
               "CLEAN_FIRST %0d: QREQn high to QACCEPTn high %0d cycles (ret_wake_cycles %0d)",
               pol,
               xfig,
               wake_cycles
               ));
      check(xfig >= wake_cycles + 1 && xfig <= wake_cycles + EXIT_SLACK, $sformatf(
            "exit: QACCEPTn high %0d cycles after QREQn high, expected %0d to %0d (wake time)",
            xfig,
            wake_cycles + 1,
            wake_cycles + EXIT_SLACK
            ));
      env.masters[0].wait_idle(2000, ok);
      check(ok, "the read held in Q_STOPPED did not complete after the exit");
      check(mem_reads(lines[pol]) == r0, "the read held in Q_STOPPED missed: line not kept");
    end
    gib_info($sformatf("worst QREQn low to QACCEPTn low %0d cycles (target <= %0d)", worst, TARGET
             ));
    // traffic after the exits: random reads and writes on every port, checked by the model
    build_conflict_lines(1);
    random_traffic(20, 1'b1, "traffic after the exit");
    env.readback(name);
  endtask
endclass
