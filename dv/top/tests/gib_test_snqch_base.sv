// gib_test_snqch_base: base class of the top-level tests of quiesce, clock gating and
//   SNP_CTRL changes while snoop and grant entries are in use (Snoop filter and coherent ports
//   chapter, Quiesce, power and retention; Registers; Power and quiesce controller chapter,
//   Clock gates and Q-channel).
//
// Function: adds to the exclusive test base (L1 models, line images, maintenance): the power
//   registers (CG_CTRL, RET_CTRL, Q_POLICY applied with CFG_APPLY; PWR_STATUS); an event
//   monitor that records, in cycles of gib_tb_pwr_obs, the AC and CR handshakes and RACK pulses
//   of every coherent port, the B and last R handshakes of the DMA port, the falls and rises of
//   QACCEPTn and QDENY, and counts the cycles with QACCEPTn low, QDENY high and QACTIVE low; a
//   RACK of an L1 model withheld until the test releases it (the model's RACK delay: its next
//   RACK is made due after a far cycle); a DMA line write started without waiting; QREQn
//   driven low and high; the stopped state; a bank's clock edges over a wait and its gate
//   closing after it.
// Latency, handshakes: the monitor samples at falling clk edges (cycle c = gib_tb_pwr_obs::cyc
//   then: a handshake seen is the one at the edge ending cycle c); QREQn is driven after a
//   rising edge; every wait is bounded and fails its check when the bound passes.
class gib_test_snqch_base extends gib_test_excl_base;
  localparam logic [11:0] R_CG_CTRL = 12'h054;
  localparam logic [11:0] R_RET_CTRL = 12'h058;
  localparam int unsigned QS_REQUEST = 1;
  localparam int unsigned QS_STOPPED = 2;
  localparam int unsigned QS_DENIED = 4;
  localparam int Q_TIMEOUT = -1;
  localparam int Q_DENY = 0;
  localparam int Q_ACCEPT = 1;
  localparam int unsigned MOP_CLEAN_INVAL = 2;
  localparam int unsigned K_SNP_TIMEOUT = 1;
  localparam longint RACK_FAR = 64'd100_000_000;
  localparam int unsigned NCOH = gib_pkg::MAX_COH;
  localparam int unsigned HOLD = 300;
  localparam int unsigned L1_LIMIT = 5000;
  localparam int unsigned AC_LIMIT = 3000;
  localparam logic [31:0] TMO = 32'd200;
  localparam logic [1:0] SLVERR = 2'b10;
  // Event kinds of the monitor
  localparam int unsigned EV_AC = 0;
  localparam int unsigned EV_CR = 1;
  localparam int unsigned EV_RACK = 2;
  localparam int unsigned EV_DMA_B = 3;
  localparam int unsigned EV_DMA_RLAST = 4;
  localparam int unsigned EV_ACC_FALL = 5;
  localparam int unsigned EV_DENY_RISE = 6;

  typedef longint ev_q_t[$];

  // Events (cycles of gib_tb_pwr_obs::cyc)
  ev_q_t       ev_ac                                                 [NCOH];
  ev_q_t       ev_cr                                                 [NCOH];
  ev_q_t       ev_rack                                               [NCOH];

  ev_q_t       ev_dma_b;
  ev_q_t       ev_dma_rlast;
  ev_q_t       ev_acc_fall;
  ev_q_t       ev_acc_rise;
  ev_q_t       ev_deny_rise;
  ev_q_t       ev_deny_fall;
  longint      n_acc_low;
  longint      n_deny_high;
  longint      n_qactive_low;
  bit          mon_on;
  int unsigned nb;
  int unsigned cg_lim;  // max(cg_idle_cycles, 2) of the last setting

  function new(gib_tb_env env_i, string name_i);
    super.new(env_i, name_i);
    nb            = env.cfg.num_banks;
    n_acc_low     = 0;
    n_deny_high   = 0;
    n_qactive_low = 0;
    mon_on        = 1'b0;
    cg_lim        = 8;
  endfunction

  // ---- event monitor ----
  task monitor();
    bit     pa;
    bit     pd;
    longint c;
    pa = 1'b1;
    pd = 1'b0;
    forever begin
      @(negedge env.ctrl.clk);
      c = gib_tb_pwr_obs::cyc;
      for (int unsigned p = 0; p < nc; p++) begin
        if (env.l1_vif[p].active !== 1'b1) continue;
        if (env.l1_vif[p].acvalid === 1'b1 && env.l1_vif[p].acready === 1'b1) ev_ac[p].push_back(c);
        if (env.l1_vif[p].crvalid === 1'b1 && env.l1_vif[p].crready === 1'b1) ev_cr[p].push_back(c);
        if (env.l1_vif[p].rack === 1'b1) ev_rack[p].push_back(c);
      end
      if (env.masters[dma_port()].vif.bvalid === 1'b1 &&
          env.masters[dma_port()].vif.bready === 1'b1)
        ev_dma_b.push_back(c);
      if (env.masters[dma_port()].vif.rvalid === 1'b1 &&
          env.masters[dma_port()].vif.rready === 1'b1 && env.masters[dma_port()].vif.rlast === 1'b1)
        ev_dma_rlast.push_back(c);
      if (env.qch.vif.qacceptn === 1'b0) n_acc_low++;
      if (env.qch.vif.qdeny === 1'b1) n_deny_high++;
      if (env.qch.vif.qactive !== 1'b1) n_qactive_low++;
      if (pa && env.qch.vif.qacceptn === 1'b0) ev_acc_fall.push_back(c);
      if (!pa && env.qch.vif.qacceptn === 1'b1) ev_acc_rise.push_back(c);
      if (!pd && env.qch.vif.qdeny === 1'b1) ev_deny_rise.push_back(c);
      if (pd && env.qch.vif.qdeny === 1'b0) ev_deny_fall.push_back(c);
      pa = (env.qch.vif.qacceptn !== 1'b0);
      pd = (env.qch.vif.qdeny === 1'b1);
    end
  endtask

  task start_monitor();
    if (mon_on) return;
    mon_on = 1'b1;
    fork
      monitor();
    join_none
  endtask

  function longint now();
    return gib_tb_pwr_obs::cyc;
  endfunction

  // ---- power registers (Register block chapter, CG_CTRL, RET_CTRL, Q_POLICY, CFG_APPLY) ----
  task set_power(int unsigned cg_idle, bit clean_first, bit deny_pending);
    logic [31:0] cg;
    logic [31:0] qp;
    cg = {16'h0, 8'(cg_idle), 7'h0, 1'b1};
    qp = {30'h0, deny_pending, clean_first};
    reg_wr_chk(R_CG_CTRL, cg, cg);
    reg_wr_chk(R_RET_CTRL, 32'h1000_1000, 32'h1000_1000);
    reg_wr_chk(R_Q_POLICY, qp, qp);
    reg_wr(R_CFG_APPLY, 32'h1);
    cg_lim = (cg_idle < 2) ? 2 : cg_idle;
    gib_dv_log::info(
        name, $sformatf(
        "power settings applied: CG_CTRL %08h, RET_CTRL 10001000, Q_POLICY %08h", cg, qp));
  endtask

  // Every coherent port given to its L1 model, prefetcher off, the DMA port at full speed, the
  // monitor on; waits for the end of the reset tag sweep (QACCEPTn high), then the power
  // settings with CG_IDLE_CYCLES cg_idle
  task power_start(int unsigned cg_idle);
    int unsigned n;
    setup(4'hF);
    prefetch_off();
    env.set_full_speed();
    l1_knobs();
    start_monitor();
    n = 0;
    while (env.qch.vif.qacceptn !== 1'b1 && n < 20000) begin
      env.cycles(1);
      n++;
    end
    check(env.qch.vif.qacceptn === 1'b1, "QACCEPTn not high after the reset tag sweep");
    env.cycles(50);
    set_power(cg_idle, 1'b0, 1'b0);
  endtask

  // The snoop counters read into prev and the L1s' snoop counts marked: the start of a case
  task begin_case(output longint prev[SC_NUM]);
    read_snp_counters();
    prev = snc;
    mark();
  endtask

  // ---- L1 models ----
  // The L1 of port p (every coherent port driven by its model) with the knobs of these tests:
  // short snoop answer delays, no silent evictions
  function void l1_knobs();
    for (int unsigned p = 0; p < nc; p++) begin
      if (env.l1[p] == null || !env.l1_vif[p].active) continue;
      env.l1[p].cr_delay_max     = 4;
      env.l1[p].silent_evict_pct = 0;
    end
  endfunction

  // The next RACK of L1 p is withheld: the model's RACK delay knob at 0 and its last RACK
  // made due at a far cycle, so the next one is due after it
  function void rack_hold(int unsigned p);
    env.l1[p].rack_delay_max = 0;
    env.l1[p].last_rack      = env.l1[p].cyc + RACK_FAR;
  endfunction

  // Every withheld RACK of L1 p leaves, one a cycle from the next one; later reads get their
  // RACK as before
  function void rack_release(int unsigned p);
    gib_ace_l1 l;
    l = env.l1[p];
    for (int unsigned i = 0; i < l.rack_due.size(); i++) l.rack_due[i] = l.cyc + 1 + longint'(i);
    l.last_rack      = l.cyc + longint'(l.rack_due.size());
    l.rack_delay_max = 3;
  endfunction

  // L1 0 loads from line y (ReadShared, a miss) with its RACK withheld while memory answers
  // the line's fill SLVERR (an error range of the memory model, removed once memory has
  // taken that one read): the load completes with SLVERR, nothing installed, and the bank
  // holds an error read entry until the RACK (Snoop filter chapter, Snoop and grant entries)
  task err_read_hold(longint y, string what, output bit ok);
    gib_ace_l1_op o;
    int unsigned  r0;
    rack_hold(0);
    env.l1[0].rd_err_ok = 1'b1;
    r0                  = mem_reads(y);
    env.mem.add_error_range(y, y + 63, 2, 1'b0);
    o = env.l1[0].queue_op(gib_ace_l1_op::OP_LOAD, y + 8, 8, '0);
    for (int unsigned i = 0; i < 5000 && mem_reads(y) == r0; i++) env.cycles(1);
    check(mem_reads(y) == r0 + 1, $sformatf(
          "%s: %0d memory reads of the line, expected 1", what, mem_reads(y) - r0));
    void'(env.mem.err_lo.pop_back());
    void'(env.mem.err_hi.pop_back());
    void'(env.mem.err_resp.pop_back());
    void'(env.mem.err_on_wr.pop_back());
    void'(env.mem.err_on_rd.pop_back());
    wait_l1_op(0, o, 5000, {what, ": load"}, ok);
    env.l1[0].rd_err_ok = 1'b0;
    if (!ok) return;
    gib_dv_log::info(name, $sformatf("%s: load answered %0d", what, o.resp));
    check(o.resp == 2'b10, $sformatf("%s: load answered %0d, expected SLVERR", what, o.resp));
    expect_state(0, y, gib_ace_l1::L1_I, {what, ": after the error answer"});
  endtask

  // L1 0 holds line x UniqueDirty with bytes init (a whole-line store)
  task hold_dirty(longint x, logic [511:0] init, string what, output bit ok);
    gib_ace_l1_op o;
    o = env.l1[0].queue_op(gib_ace_l1_op::OP_STORE_LINE, x, 64, init);
    wait_l1_op(0, o, L1_LIMIT, {what, ": line store"}, ok);
    if (!ok) return;
    expect_state(0, x, gib_ace_l1::L1_UD, {what, ": after the line store"});
    env.cycles(20);
  endtask

  // L1 0 holds line x UniqueDirty (random bytes init) and holds its next snoop answer; the case
  // starts (prev, m_cr, m_b: the counters and the CR and DMA B events so far); a DMA partial
  // write of x (random bytes d under strobes be, never the first 8 bytes, always the last 8,
  // ID id) snoops L1 0 (CleanInvalid), then 20 cycles pass; t is the write, still waiting
  task held_write(longint x, logic [7:0] id, string what, output logic [511:0] init,
                  output logic [511:0] d, output logic [63:0] be, output longint prev[SC_NUM],
                  output int unsigned m_cr, output int unsigned m_b,
                  output gib_dv_agents_pkg::gib_axi_txn t, output bit ok);
    longint c;
    init = rand_line();
    hold_dirty(x, init, what, ok);
    if (!ok) return;
    begin_case(prev);
    env.l1[0].inj_hold_n = 1;
    d                    = rand_line();
    be                   = rand_strb();
    be[7:0]              = 8'h00;
    be[63:56]            = 8'hFF;
    m_cr                 = ev_n(EV_CR, 0);
    m_b                  = ev_n(EV_DMA_B, 0);
    t                    = dma_write_start(x, d, be, id);
    wait_ev(EV_AC, 0, ev_n(EV_AC, 0), AC_LIMIT, {what, ": the snoop at L1 0"}, c);
    ok = c >= 0;
    if (!ok) return;
    env.cycles(20);
  endtask

  // SNP_TIMEOUT TMO; L1 0 holds line x UniqueDirty (random bytes init) and holds its next
  // snoop answer; the case starts (prev, m_cr: the counters and the CR events so far); a DMA
  // read of x (ID id) is answered SLVERR on every beat (the timeout), then 20 cycles pass
  task timeout_read(longint x, logic [7:0] id, string what, output logic [511:0] init,
                    output longint prev[SC_NUM], output int unsigned m_cr, output bit ok);
    gib_dv_agents_pkg::gib_axi_txn t;
    reg_wr_chk(R_SNP_TIMEOUT, TMO, TMO);
    init = rand_line();
    hold_dirty(x, init, what, ok);
    if (!ok) return;
    begin_case(prev);
    env.l1[0].inj_hold_n           = 1;
    // the reference model accepts SLVERR on this line (the test checks every beat itself)
    env.model.slverr_allowed[x>>6] = 1'b1;
    m_cr                           = ev_n(EV_CR, 0);
    t                              = env.seq.line(1'b0, x, id);
    env.masters[dma_port()].issue(t);
    wait_txn(t, 20 * TMO, {what, ": the DMA read"}, ok);
    if (!ok) return;
    foreach (t.rresp[i])
      check(t.rresp[i] == SLVERR, $sformatf(
            "%s: DMA read beat %0d answered %0d, expected SLVERR (timeout)", what, i, t.rresp[i]));
    env.cycles(20);
  endtask

  // After the late answer of the timeout case: L1 0 keeps SharedClean (one ReadClean), the
  // line reads the L1's dirty bytes init, the log shows the timeout (then cleared), SNP_TIMEOUT
  // back to its reset value, SNP_SENT and SNP_DIRTY moved by one since prev
  task timeout_end(longint x, logic [511:0] init, longint prev[SC_NUM], string state_what,
                   string read_what, string what);
    int unsigned rc[int unsigned];
    int unsigned ci[int unsigned];
    expect_state(0, x, gib_ace_l1::L1_SC, {what, state_what});
    rc[0] = 1;
    expect_snoops(rc, ci, what);
    dma_read_check(x, init, {what, read_what});
    check_log(1'b1, K_SNP_TIMEOUT, 0, x, what);
    clear_snoop_err(what);
    env.model.slverr_allowed.delete(x >> 6);
    reg_wr_chk(R_SNP_TIMEOUT, SNP_TIMEOUT_RESET, SNP_TIMEOUT_RESET);
    check_counts(prev, 1, 1, 0, what);
  endtask

  // The case starts (prev, m_rk: the counters and the RACK events so far); L1 0 loads from
  // line y with its RACK withheld: a ReadShared (a miss, then a hit under a grant) answered
  // memory's bytes, or with err its fill answered SLVERR (an error read entry); 30 cycles pass
  task rack_held_read(longint y, bit err, string what, output longint prev[SC_NUM],
                      output int unsigned m_rk, output bit ok);
    gib_ace_l1_op o;
    begin_case(prev);
    m_rk = ev_n(EV_RACK, 0);
    if (err) begin
      err_read_hold(y, what, ok);
      if (!ok) return;
    end else begin
      rack_hold(0);
      o = env.l1[0].queue_op(gib_ace_l1_op::OP_LOAD, y + 8, 8, '0);
      wait_l1_op(0, o, L1_LIMIT, {what, ": load"}, ok);
      if (!ok) return;
      check(o.data[63:0] == cur8(y + 8), $sformatf(
            "%s: load returned %016h, expected memory's %016h", what, o.data[63:0], cur8(y + 8)));
      expect_state(0, y, gib_ace_l1::L1_SC, {what, ": after the load"});
    end
    env.cycles(30);
  endtask

  // After the RACK of rack_held_read: a DMA write of 8 bytes (mask applied, ID id) to line y;
  // the grant is over and L1 0 a holder (it gets one CleanInvalid), or with err no holder was
  // recorded (no snoop); the line reads its image; SNP_SENT moved by the snoops since prev
  task rack_read_end(longint y, bit err, logic [63:0] mask, logic [7:0] id, string write_what,
                     longint prev[SC_NUM], string what);
    int unsigned        rc [int unsigned];
    int unsigned        ci [int unsigned];
    logic        [63:0] v;
    bit                 ok;
    v = cur8(y + 16) ^ mask;
    plain_write8(dma_port(), y + 16, v, id, {what, write_what}, ok);
    if (!err) begin
      expect_state(0, y, gib_ace_l1::L1_I, {what, ": after the DMA write"});
      ci[0] = 1;
    end
    expect_snoops(rc, ci, what);
    dma_read_check(y, img_line(y), {what, ": read-back"});
    check_counts(prev, err ? 0 : 1, 0, 0, what);
  endtask

  // Waits for operation o of L1 p, at most n cycles
  task wait_l1_op(int unsigned p, gib_ace_l1_op o, int unsigned n, string what, output bit ok);
    for (int unsigned i = 0; i < n && !o.done; i++) env.cycles(1);
    ok = o.done;
    check(ok, $sformatf(
          "%s: L1 %0d operation not done within %0d cycles (%s)", what, p, n, env.l1[p].state()));
  endtask

  // Events recorded so far of kind k (EV_*) at coherent port p (the other kinds ignore p)
  function int unsigned ev_n(int unsigned k, int unsigned p);
    case (k)
      EV_AC:        return ev_ac[p].size();
      EV_CR:        return ev_cr[p].size();
      EV_RACK:      return ev_rack[p].size();
      EV_DMA_B:     return ev_dma_b.size();
      EV_DMA_RLAST: return ev_dma_rlast.size();
      EV_ACC_FALL:  return ev_acc_fall.size();
      default:      return ev_deny_rise.size();
    endcase
  endfunction

  // The cycle of event m of kind k at port p, -1 if not recorded
  function longint ev_at(int unsigned k, int unsigned p, int unsigned m);
    if (ev_n(k, p) <= m) return -1;
    case (k)
      EV_AC:        return ev_ac[p][m];
      EV_CR:        return ev_cr[p][m];
      EV_RACK:      return ev_rack[p][m];
      EV_DMA_B:     return ev_dma_b[m];
      EV_DMA_RLAST: return ev_dma_rlast[m];
      EV_ACC_FALL:  return ev_acc_fall[m];
      default:      return ev_deny_rise[m];
    endcase
  endfunction

  // Waits until more than m events of kind k are recorded at port p, at most n cycles; the
  // cycle of event m (-1 if none)
  task wait_ev(int unsigned k, int unsigned p, int unsigned m, int unsigned n, string what,
               output longint c);
    for (int unsigned i = 0; i < n && ev_n(k, p) <= m; i++) env.cycles(1);
    c = ev_at(k, p, m);
    check(c >= 0, $sformatf("%s: not seen within %0d cycles", what, n));
  endtask

  // ---- DMA port ----
  // A whole-line write of the DMA port with strobes be, started without waiting
  function gib_dv_agents_pkg::gib_axi_txn dma_write_start(longint a, logic [511:0] d,
                                                          logic [63:0] be, logic [7:0] id);
    gib_dv_agents_pkg::gib_axi_txn t;
    int unsigned                   bw;
    bw = env.cfg.port_data_w / 8;
    t  = env.seq.line(1'b1, a, id);
    for (int unsigned i = 0; i < t.beats(); i++) begin
      t.wdata[i] = '0;
      t.wstrb[i] = '0;
      for (int unsigned j = 0; j < bw; j++) begin
        t.wdata[i][8*j+:8] = d[8*(i*bw+j)+:8];
        t.wstrb[i][j]      = be[i*bw+j];
      end
    end
    env.masters[dma_port()].issue(t);
    return t;
  endfunction

  // Waits at most n cycles for burst t
  task wait_txn(gib_dv_agents_pkg::gib_axi_txn t, int unsigned n, string what, output bit ok);
    for (int unsigned i = 0; i < n && t.t_done < 0; i++) env.cycles(1);
    ok = t.t_done >= 0;
    check(ok, $sformatf("%s: no response within %0d cycles", what, n));
  endtask

  // A whole-line DMA read, every word OKAY and the line bytewise against exp
  task dma_read_check(longint a, logic [511:0] exp, string what);
    logic [511:0] got;
    logic [  1:0] wr  [8];
    dma_read(a, got, wr, what);
    foreach (wr[w]) check(wr[w] == 2'b00, $sformatf("%s: word %0d answered %0d", what, w, wr[w]));
    gib_dv_log::info(name, $sformatf("%s: line %010h reads %0128h", what, a, got));
    check_line(got, exp, what);
  endtask

  // ---- Q-channel (requester side of the AMBA Low Power Interface Specification) ----
  task qreq(bit v);
    @(posedge env.ctrl.clk);
    env.qch.vif.qreqn <= v;
  endtask

  // Waits at most n cycles for QACCEPTn low or QDENY high
  task wait_q_answer(int unsigned n, string what, output int res);
    res = Q_TIMEOUT;
    for (int unsigned i = 0; i < n; i++) begin
      @(posedge env.ctrl.clk);
      if (env.qch.vif.qacceptn === 1'b0) begin
        res = Q_ACCEPT;
        break;
      end
      if (env.qch.vif.qdeny === 1'b1) begin
        res = Q_DENY;
        break;
      end
    end
    check(res != Q_TIMEOUT, $sformatf("%s: no QACCEPTn low or QDENY high within %0d cycles", what, n
          ));
    env.cycles(1);
  endtask

  // QREQn high after an accept or a denial; waits at most n cycles for Q_RUN
  task exit_q(int unsigned n, string what);
    bit ok;
    qreq(1'b1);
    ok = 1'b0;
    for (int unsigned i = 0; i < n && !ok; i++) begin
      @(posedge env.ctrl.clk);
      ok = env.qch.vif.qacceptn === 1'b1 && env.qch.vif.qdeny === 1'b0;
    end
    check(ok, $sformatf("%s: no return to Q_RUN within %0d cycles of QREQn high", what, n));
    env.cycles(2);
  endtask

  // n cycles in which an entry is still in use: QACCEPTn stays high, QDENY low (when no_deny)
  // and QACTIVE high; PWR_STATUS reads Q_REQUEST with bank b not idle
  task q_hold(int unsigned n, int unsigned b, bit no_deny, string what);
    longint        a0;
    longint        d0;
    longint        q0;
    logic   [31:0] st;
    a0 = n_acc_low;
    d0 = n_deny_high;
    q0 = n_qactive_low;
    env.cycles(n / 2);
    reg_rd(R_PWR_STATUS, st);
    env.cycles(n / 2);
    gib_dv_log::info(name, $sformatf(
                     "%s: over %0d cycles: QACCEPTn low in %0d, QDENY high in %0d, QACTIVE low %s",
                     what,
                     n,
                     n_acc_low - a0,
                     n_deny_high - d0,
                     $sformatf(
                         "in %0d; PWR_STATUS %08h", n_qactive_low - q0, st
                     )
                     ));
    check(n_acc_low == a0, $sformatf(
          "%s: QACCEPTn low in %0d cycles while an entry of bank %0d is in use",
          what,
          n_acc_low - a0,
          b
          ));
    if (no_deny)
      check(n_deny_high == d0, $sformatf(
            "%s: QDENY high in %0d cycles with no request waiting", what, n_deny_high - d0));
    check(n_qactive_low == q0, $sformatf(
          "%s: QACTIVE low in %0d cycles while bank %0d is not idle", what, n_qactive_low - q0, b));
    check(st[2:0] == 3'(QS_REQUEST), $sformatf(
          "%s: PWR_STATUS.Q_STATE %0d, expected Q_REQUEST", what, st[2:0]));
    check(!st[12+b], $sformatf(
          "%s: PWR_STATUS.IDLE %h: bank %0d idle with an entry in use", what, st[15:12], b));
  endtask

  // The stopped state: QACCEPTn low, QDENY low, PWR_STATUS Q_STOPPED with every bank idle and
  // in retention (and clean with the clean-first policy), no bank clock edge for 8 cycles
  task check_stopped(bit clean, string what);
    logic [31:0] st;
    logic [ 3:0] banks;
    banks = 4'((1 << nb) - 1);
    reg_rd(R_PWR_STATUS, st);
    gib_dv_log::info(name, $sformatf("%s: PWR_STATUS %08h in Q_STOPPED", what, st));
    check(env.qch.vif.qacceptn === 1'b0 && env.qch.vif.qdeny === 1'b0, {
          what, ": QACCEPTn not low or QDENY high in Q_STOPPED"});
    check(st[2:0] == 3'(QS_STOPPED), $sformatf(
          "%s: PWR_STATUS.Q_STATE %0d, expected Q_STOPPED", what, st[2:0]));
    check(st[7:4] == banks && st[15:12] == banks, $sformatf(
          "%s: PWR_STATUS.RETAIN %h and IDLE %h in Q_STOPPED, expected %h",
          what,
          st[7:4],
          st[15:12],
          banks
          ));
    if (clean)
      check(st[19:16] == banks, $sformatf(
            "%s: PWR_STATUS.CLEAN %h in Q_STOPPED with the clean-first policy", what, st[19:16]));
    for (int unsigned b = 0; b < nb; b++)
      check(gib_tb_pwr_obs::quiet_cycles(b) >= 8, $sformatf(
            "%s: bank %0d clock edge %0d cycles ago in Q_STOPPED",
            what,
            b,
            gib_tb_pwr_obs::quiet_cycles(
                b
            )
            ));
  endtask

  // ---- clock gates (Power and quiesce controller chapter, Idle counter and gate enable) ----
  task settle();
    @(negedge env.ctrl.clk);
    #(500ps);
  endtask

  // n cycles in which bank b has an entry in use: its clock has an edge at the end of every
  // cycle; every other bank (no work) is gated by the end, so gating is on
  task gate_open(int unsigned b, int unsigned n, string what);
    longint e0;
    longint c0;
    longint de;
    longint dc;
    settle();
    e0 = gib_tb_pwr_obs::edges[b];
    c0 = gib_tb_pwr_obs::cyc;
    repeat (n) settle();
    de = gib_tb_pwr_obs::edges[b] - e0;
    dc = gib_tb_pwr_obs::cyc - c0;
    gib_dv_log::info(name, $sformatf(
                     "%s: bank %0d had %0d clock edges in %0d cycles", what, b, de, dc));
    check(de == dc, $sformatf(
          "%s: bank %0d clock stopped in %0d of %0d cycles while its entry was in use",
          what,
          b,
          dc - de,
          dc
          ));
    for (int unsigned o = 0; o < nb; o++) begin
      if (o == b) continue;
      check(gib_tb_pwr_obs::quiet_cycles(o) >= longint'(n / 2), $sformatf(
            "%s: bank %0d (no work) had a clock edge %0d cycles ago: gating not on",
            what,
            o,
            gib_tb_pwr_obs::quiet_cycles(
                o
            )
            ));
    end
  endtask

  // After the entry of bank b is freed (the release event of cycle r): the gate closes, lim + 1
  // cycles after the bank's last activity (lim cycles after it first reports idle), the bank
  // busy until at least cycle r, and closed within lim + 1 + slack cycles of r
  task gate_after(int unsigned b, longint r, int unsigned slack, string what);
    int unsigned k;
    longint      fig;
    longint      close;
    k = 0;
    settle();
    while (gib_tb_pwr_obs::quiet_cycles(
        b
    ) < 40 && k < 5000) begin
      settle();
      k++;
    end
    check(gib_tb_pwr_obs::quiet_cycles(b) >= 40, $sformatf(
          "%s: bank %0d clock never stopped after the entry was freed", what, b));
    fig   = gib_tb_pwr_obs::last_edge[b] + 1 - gib_tb_pwr_obs::last_busy[b];
    close = gib_tb_pwr_obs::last_edge[b] + 1 - r;
    gib_dv_log::info(name, $sformatf(
                     "%s: bank %0d busy until cycle %0d, gated from %0d: %0d cycles after %s",
                     what,
                     b,
                     gib_tb_pwr_obs::last_busy[b],
                     gib_tb_pwr_obs::last_edge[b] + 1,
                     fig,
                     $sformatf(
                         "its last activity, %0d after the release at %0d", close, r
                     )
                     ));
    check(fig == longint'(cg_lim) + 1, $sformatf(
          "%s: bank %0d gated %0d cycles after its last activity, the chapter gives %0d",
          what,
          b,
          fig,
          cg_lim + 1
          ));
    check(gib_tb_pwr_obs::last_busy[b] >= r, $sformatf(
          "%s: bank %0d idle from cycle %0d, before its entry was freed (release at %0d)",
          what,
          b,
          gib_tb_pwr_obs::last_busy[b] + 1,
          r
          ));
    check(close <= longint'(cg_lim + 1 + slack), $sformatf(
          "%s: bank %0d gated %0d cycles after the release, bound %0d",
          what,
          b,
          close,
          cg_lim + 1 + slack
          ));
  endtask

  // SNP_SENT, SNP_DIRTY and SNP_BACKINV moved by sent, dirty and backinv since prev
  task check_counts(longint prev[SC_NUM], longint sent, longint dirty, longint backinv,
                    string what);
    env.cycles(20);
    read_snp_counters();
    gib_dv_log::info(name, {what, ":", snc_str()});
    check(snc_delta(prev, SC_SENT) == sent && snc_delta(prev, SC_DIRTY) == dirty && snc_delta(
          prev, SC_BACKINV) == backinv, $sformatf(
          "%s: SNP_SENT, SNP_DIRTY, SNP_BACKINV moved by %0d, %0d, %0d, expected %0d, %0d, %0d",
          what,
          snc_delta(
              prev, SC_SENT
          ),
          snc_delta(
              prev, SC_DIRTY
          ),
          snc_delta(
              prev, SC_BACKINV
          ),
          sent,
          dirty,
          backinv
          ));
  endtask

  // Clears the snoop error log and the snoop interrupt (W1C) after an expected timeout
  task clear_snoop_err(string what);
    wr_ok(R_SNP_ERR_LOG, 32'h8000_0000, {what, ": SNP_ERR_LOG W1C"});
    wr_ok(R_IRQ_STATUS, IRQ_SNOOP_MASK, {what, ": IRQ_STATUS W1C"});
    check_log(1'b0, 0, 0, 0, {what, ": after the W1C"});
  endtask

  function logic [511:0] mem_line(longint a);
    logic [511:0] v;
    for (int unsigned k = 0; k < 64; k++)
    v[8*k+:8] = gib_dv_agents_pkg::gib_axi_mem_slave::init_byte((a & ~longint'(63)) + k);
    return v;
  endfunction
endclass
