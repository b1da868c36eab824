// gib_test_pwr_base: base class of the top-level power, retention and Q-channel tests.
//
// Function: adds to the maintenance test base the power registers of the register map
//   (CG_CTRL, RET_CTRL, Q_POLICY, staged and applied with CFG_APPLY; PWR_STATUS), the gated
//   clock observations of gib_tb_pwr_obs (probes gib_tb_pwr_probe and gib_tb_pwr_cov), the
//   Q-channel requester side with the controller rules of the AMBA Low Power Interface
//   Specification (QREQn falls only in Q_RUN, rises only once accepted or denied), the check
//   of the stopped state of the power controller specification (Q-channel, Quiesce sequence:
//   ports held, every bank idle and in retention, clean with the clean-first policy, memory
//   quiet) and the comparison of the memory image with the reference model.
// Latency, handshakes: Q-channel figures count cycles of clk: QREQn is driven after a rising
//   edge, so it is low from the cycle after that edge (cycle q); QACCEPTn is sampled at the
//   following rising edges, and a change seen at the edge ending cycle q + n is counted as n.
class gib_test_pwr_base extends gib_test_maint_base;
  localparam logic [11:0] R_CG_CTRL = 12'h054;
  localparam logic [11:0] R_RET_CTRL = 12'h058;
  // Reset values (register map)
  localparam logic [31:0] CG_CTRL_RESET = 32'h0000_0801;
  localparam logic [31:0] RET_CTRL_RESET = 32'h1000_1000;
  localparam logic [31:0] Q_POLICY_RESET = 32'h0000_0000;
  // Q_STATE encoding (PWR_STATUS[2:0])
  localparam int unsigned QS_RUN = 0;
  localparam int unsigned QS_REQUEST = 1;
  localparam int unsigned QS_STOPPED = 2;
  localparam int unsigned QS_EXIT = 3;
  localparam int unsigned QS_DENIED = 4;
  localparam int unsigned QS_CONTINUE = 5;
  // Quiesce outcomes
  localparam int Q_TIMEOUT = -1;
  localparam int Q_DENY = 0;
  localparam int Q_ACCEPT = 1;
  localparam int unsigned PF = gib_tb_pwr_obs::PF;

  int unsigned nb;
  bit          clean_first;  // the policy last applied
  bit          deny_pending;
  int unsigned wake_cycles;  // ret_wake_cycles last applied
  longint      mem_bytes_checked;

  function new(gib_tb_env env_i, string name_i);
    super.new(env_i, name_i);
    nb                = env.cfg.num_banks;
    clean_first       = 1'b0;
    deny_pending      = 1'b0;
    wake_cycles       = 16;
    mem_bytes_checked = 0;
  endfunction

  // Waits into the low phase of the next clk cycle, after the probes have sampled it
  task settle();
    @(negedge env.ctrl.clk);
    #(500ps);
  endtask

  // Clock gating, retention and quiesce policy, staged and applied in one CFG_APPLY write
  task set_power(bit cg_en, int unsigned cg_idle, bit ret_en, int unsigned ret_wake,
                 int unsigned ret_idle, bit clean_first_i, bit deny_pending_i);
    logic [31:0] cg;
    logic [31:0] ret;
    logic [31:0] qp;
    cg  = {16'h0, 8'(cg_idle), 7'h0, cg_en};
    ret = {16'(ret_idle), 8'(ret_wake), 7'h0, ret_en};
    qp  = {30'h0, deny_pending_i, clean_first_i};
    reg_wr_chk(R_CG_CTRL, cg, cg);
    reg_wr_chk(R_RET_CTRL, ret, ret);
    reg_wr_chk(R_Q_POLICY, qp, qp);
    reg_wr(R_CFG_APPLY, 32'h1);
    clean_first                 = clean_first_i;
    deny_pending                = deny_pending_i;
    wake_cycles                 = ret_wake;
    gib_tb_pwr_obs::wake_cycles = ret_wake;
    gib_info($sformatf(
             "power settings applied: CG_CTRL %08h RET_CTRL %08h Q_POLICY %08h", cg, ret, qp));
  endtask

  function void gib_info(string msg);
    gib_dv_log::info(name, msg);
  endfunction

  // Reset values of the power registers and of PWR_STATUS on an idle cache after reset
  task check_power_reset_values();
    logic [31:0] st;
    logic [31:0] banks;
    rd_exp(R_CG_CTRL, CG_CTRL_RESET, '1, "CG_CTRL reset value");
    rd_exp(R_RET_CTRL, RET_CTRL_RESET, '1, "RET_CTRL reset value");
    rd_exp(R_Q_POLICY, Q_POLICY_RESET, '1, "Q_POLICY reset value");
    banks = (32'h1 << nb) - 1;
    // Q_RUN, no retention, no tag sweep, every bank idle and clean, bits above NUM_BANKS 0
    reg_rd(R_PWR_STATUS, st);
    check(st[2:0] == 3'(QS_RUN), $sformatf(
          "PWR_STATUS.Q_STATE %0d after reset, expected Q_RUN", st[2:0]));
    check(st[7:4] == 4'h0, $sformatf("PWR_STATUS.RETAIN %h after reset, expected 0", st[7:4]));
    check(st[11:8] == 4'h0, $sformatf("PWR_STATUS.INIT_BUSY %h after the tag sweep", st[11:8]));
    check(st[15:12] == 4'(banks), $sformatf(
          "PWR_STATUS.IDLE %h on an idle cache, expected %h", st[15:12], banks));
    check(st[19:16] == 4'(banks), $sformatf(
          "PWR_STATUS.CLEAN %h after reset, expected %h", st[19:16], banks));
    check(st[31:20] == 0 && st[3] == 1'b0, $sformatf("PWR_STATUS reserved bits set: %08h", st));
  endtask

  // Waits until every bank has swept its tags and QACCEPTn is high out of reset
  task wait_run(int unsigned limit);
    int unsigned n;
    n = 0;
    while (!(env.qch.vif.qacceptn === 1'b1 && env.qch.vif.qdeny === 1'b0) && n < limit) begin
      @(posedge env.ctrl.clk);
      n++;
    end
    check(n < limit, $sformatf("QACCEPTn not high %0d cycles after the reset release", limit));
  endtask

  // Drives QREQn low (only in Q_RUN) and waits for QACCEPTn low or QDENY high. fig: cycles
  // from the first cycle with QREQn low to the first cycle with the answer.
  task quiesce(int unsigned timeout, string what, output int res, output longint fig);
    longint n;
    res = Q_TIMEOUT;
    fig = -1;
    @(posedge env.ctrl.clk);
    check(env.qch.vif.qacceptn === 1'b1 && env.qch.vif.qdeny === 1'b0, {
          what, ": QREQn to fall outside Q_RUN"});
    env.qch.vif.qreqn <= 1'b0;
    n = 0;
    while (n < timeout) begin
      @(posedge env.ctrl.clk);
      n++;
      if (env.qch.vif.qacceptn === 1'b0) begin
        res = Q_ACCEPT;
        fig = n - 1;
        return;
      end
      if (env.qch.vif.qdeny === 1'b1) begin
        res = Q_DENY;
        fig = n - 1;
        return;
      end
    end
    check(1'b0, $sformatf(
          "%s: no QACCEPTn low or QDENY high within %0d cycles of QREQn low", what, timeout));
  endtask

  // Drives QREQn high (after an accept or a denial) and waits for Q_RUN (QACCEPTn high and
  // QDENY low). fig: cycles from the first cycle with QREQn high to the first in Q_RUN.
  task unquiesce(int unsigned timeout, string what, output longint fig);
    longint n;
    fig = -1;
    @(posedge env.ctrl.clk);
    env.qch.vif.qreqn <= 1'b1;
    n = 0;
    while (n < timeout) begin
      @(posedge env.ctrl.clk);
      n++;
      if (env.qch.vif.qacceptn === 1'b1 && env.qch.vif.qdeny === 1'b0) begin
        fig = n - 1;
        return;
      end
    end
    check(1'b0, $sformatf("%s: no return to Q_RUN within %0d cycles of QREQn high", what, timeout));
  endtask

  // Whether check_mem_image compares line la (line address); a test that knows a line's latest
  // data to be outside the cache leaves it out
  virtual function bit mem_line_checked(longint la);
    return 1'b1;
  endfunction

  // Every byte of every touched line whose model value is exact equals the memory image
  function void check_mem_image(string what);
    longint q   [$];
    longint a;
    int     e;
    int     bad;
    longint n;
    env.model.touched_lines(q);
    bad = 0;
    n   = 0;
    foreach (q[i]) begin
      if (!mem_line_checked(q[i])) continue;
      for (int unsigned k = 0; k < 64; k++) begin
        a = (q[i] << 6) + k;
        e = env.model.expected_byte(a);
        if (e < 0) continue;
        n++;
        if (env.mem.peek(a) != 8'(e)) begin
          bad++;
          if (bad <= 5)
            check(1'b0, $sformatf(
                  "%s: memory byte %010h holds %02h, the model %02h (line not written back)",
                  what,
                  a,
                  env.mem.peek(
                      a
                  ),
                  e
                  ));
        end
      end
    end
    mem_bytes_checked += n;
    check(bad == 0, $sformatf("%s: %0d memory bytes differ from the model", what, bad));
    check(n > 0, {what, ": no byte of the memory image could be compared with the model"});
    gib_info($sformatf(
             "%s: memory image equals the model on %0d bytes of %0d lines", what, n, q.size()));
  endfunction

  // The stopped state (Q_STOPPED) for n cycles: QACCEPTn low and QDENY low throughout, no AR
  // or AW handshake on any port, memory quiet, PWR_STATUS Q_STOPPED with every bank in
  // retention and idle, and clean with the clean-first policy
  task check_stopped(int unsigned n, string what);
    logic        [31:0] st;
    logic        [31:0] banks;
    int unsigned        hs;
    bit                 pins_ok;
    bit                 mem_ok;
    banks   = (32'h1 << nb) - 1;
    hs      = 0;
    pins_ok = 1'b1;
    mem_ok  = 1'b1;
    fork
      begin
        for (int unsigned i = 0; i < n; i++) begin
          @(posedge env.ctrl.clk);
          foreach (env.masters[p]) begin
            if (env.masters[p].vif.arvalid && env.masters[p].vif.arready) hs++;
            if (env.masters[p].vif.awvalid && env.masters[p].vif.awready) hs++;
          end
          if (env.qch.vif.qacceptn !== 1'b0 || env.qch.vif.qdeny !== 1'b0) pins_ok = 1'b0;
          if (env.mem.busy()) mem_ok = 1'b0;
        end
      end
      begin
        reg_rd(R_PWR_STATUS, st);
      end
    join
    check(hs == 0, $sformatf("%s: %0d AR or AW handshakes at the ports in Q_STOPPED", what, hs));
    check(pins_ok, {what, ": QACCEPTn rose or QDENY rose in Q_STOPPED with QREQn low"});
    check(mem_ok, {what, ": memory read or write outstanding in Q_STOPPED"});
    check(st[2:0] == 3'(QS_STOPPED), $sformatf(
          "%s: PWR_STATUS.Q_STATE %0d in Q_STOPPED, expected %0d", what, st[2:0], QS_STOPPED));
    check(st[7:4] == 4'(banks), $sformatf(
          "%s: PWR_STATUS.RETAIN %h in Q_STOPPED, expected %h", what, st[7:4], banks));
    check(st[15:12] == 4'(banks), $sformatf(
          "%s: PWR_STATUS.IDLE %h in Q_STOPPED, expected %h", what, st[15:12], banks));
    settle();
    check(gib_tb_pwr_obs::retain, {what, ": bank retain low in Q_STOPPED"});
    for (int unsigned b = 0; b < nb; b++)
      check(gib_tb_pwr_obs::quiet_cycles(b) >= n, $sformatf(
            "%s: bank %0d clock ran in Q_STOPPED (last edge %0d cycles ago)",
            what,
            b,
            gib_tb_pwr_obs::quiet_cycles(
                b
            )
            ));
    if (clean_first) begin
      check(st[19:16] == 4'(banks), $sformatf(
            "%s: PWR_STATUS.CLEAN %h in Q_STOPPED with the clean-first policy, expected %h",
            what,
            st[19:16],
            banks
            ));
      check_mem_image(what);
    end
  endtask

  // Ports held: AR and AW handshakes on every port over the last n cycles
  task count_handshakes(int unsigned n, output int unsigned hs);
    hs = 0;
    for (int unsigned i = 0; i < n; i++) begin
      @(posedge env.ctrl.clk);
      foreach (env.masters[p]) begin
        if (env.masters[p].vif.arvalid && env.masters[p].vif.arready) hs++;
        if (env.masters[p].vif.awvalid && env.masters[p].vif.awready) hs++;
      end
    end
  endtask

  // Waits until unit u's clock has had no edge for n cycles; false after limit cycles
  task wait_gated(int unsigned u, int unsigned n, int unsigned limit, output bit ok);
    int unsigned k;
    k = 0;
    settle();
    while (gib_tb_pwr_obs::quiet_cycles(
        u
    ) < n && k < limit) begin
      settle();
      k++;
    end
    ok = gib_tb_pwr_obs::quiet_cycles(u) >= n;
  endtask

  function string unit_name(int unsigned u);
    return (u == PF) ? "prefetcher" : $sformatf("bank %0d", u);
  endfunction
endclass
