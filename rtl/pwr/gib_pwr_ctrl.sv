// gib_pwr_ctrl: power and quiesce controller: bank and prefetcher clock gates, retention, way
// power, port and maintenance hold, AMBA Q-channel (device side).
//
// Function: one gib_pwr_gate per bank (early wake: any port's wake for the bank; direct wake:
//   bank_req valid, maintenance req_valid, an eager write-back pass offerable, another
//   bank's excl_arm valid, which this bank's exclusive monitor must take) and one for the
//   prefetcher (direct wake: prefetch events, pf_req valid); gib_pwr_seq for hold, drain,
//   clean, retention and wake time; gib_pwr_qch for the Q-channel states. QREQn is synchronised
//   by gib_sync_2ff. way_power_en = way_enable | ~way_off, registered, the same to every bank.
//   Port hold = sequencer hold, or QACCEPTn low, or any bank sweeping its tags. wb_flush (the
//   sequencer's register, quiesce states) makes the memory interface drain the held victims.
// Latency: port wake in k -> bank gate open from k + 1; QREQn low in q -> QACCEPTn low in q + 8
//   on a clean idle cache; retain low -> first gated edge after ret_wake_cycles + 1 cycles.
// Handshakes: levels toward ports and banks; four-phase Q-channel; four-phase q_clean_req /
//   q_clean_done; qactive = register OR port_req_waiting (unregistered).
module gib_pwr_ctrl #(
    parameter  string         CONFIG = "datacenter_nvme",
    parameter  gib_pkg::cfg_t CFG    = gib_pkg::cfg_by_name(CONFIG),
    localparam int unsigned   NB     = CFG.num_banks,
    localparam int unsigned   NP     = CFG.num_ports
) (
    // Free-running clock, reset, scan
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           test_en,
    // Banks: status in, retention and way power out
           gib_pwr_bank_if.ctrl                            bank_pwr            [NB],
    // Ports: hold out, busy and early wake in
           gib_pwr_port_if.ctrl                            port_pwr            [NP],
    input  logic                   [               NP-1:0] port_inflight,
    input  logic                   [               NP-1:0] port_req_waiting,
    // Direct wake causes and drain status (monitors)
           gib_bank_req_if.mon                             bank_req            [NB],
           gib_maint_if.mon                                maint               [NB],
    // An eager write-back pass may be offered (each bank's gib_bank_eager; 0 without banks)
    input  logic                   [               NB-1:0] bank_eager_wake = '0,
           gib_pf_req_if.mon                               pf_req,
           gib_pf_event_if.mon                             pf_event            [NB],
           gib_excl_arm_if.mon                             excl_arm            [NB],
    input  logic                                           pf_idle,
    // Gated clocks
    output logic                   [               NB-1:0] bank_gclk,
    output logic                                           pf_gclk,
    // Configuration
           gib_cfg_if.unit                                 cfg,
    // Maintenance engine
    input  logic                   [gib_pkg::MAX_WAYS-1:0] way_off,
    input  logic                                           maint_cmd_valid,
    input  logic                                           maint_busy,
    output logic                                           maint_hold,
    output logic                                           q_clean_req,
    input  logic                                           q_clean_done,
    // Q-channel
    input  logic                                           qreqn,
    output logic                                           qacceptn,
    output logic                                           qdeny,
    output logic                                           qactive,
    output gib_regs_pkg::q_state_e                         q_state,
    // Write-back batching: held victims drain during a quiesce
    output logic                                           wb_flush
);

  import gib_pkg::*;

  if (!cfg_check(CFG)) begin : g_cfg_check
    $error("gib_pwr_ctrl: illegal configuration");
  end

  localparam int unsigned IdleW = 8;  // = $bits(cfg_regs_t.cg_idle_cycles)
  localparam int unsigned RetIdleW = TIME_W;  // = $bits(cfg_regs_t.ret_idle_cycles)
  localparam int unsigned RetWakeW = 8;  // = $bits(cfg_regs_t.ret_wake_cycles)
  localparam int unsigned MinIdle = 2;  // smallest effective cg_idle_cycles

  // ---------------------------------------------------------------------------------------
  // Status collection
  // ---------------------------------------------------------------------------------------
  logic [NB-1:0] bank_idle;
  logic [NB-1:0] bank_clean;
  logic [NB-1:0] bank_init;
  logic [NB-1:0] bank_wake_early;  // any port's early wake for the bank
  logic [NB-1:0] bank_wake_now;  // flit, maintenance request, eager pass or monitor event
  logic [NB-1:0] bank_xarm;  // an exclusive monitor arm event from another bank
  logic [NB-1:0] excl_arm_v;
  logic [NB-1:0] bank_en;
  logic [NB-1:0] bank_closed;
  logic [NB-1:0] bank_maint_req;
  logic [NB-1:0] bank_flit;
  logic [NB-1:0] bank_pf_event;
  logic [NP-1:0] port_busy;
  logic          pf_wake_now;
  logic          pf_en;
  logic          pf_closed;

  for (genvar b = 0; b < NB; b++) begin : g_excl_arm
    assign excl_arm_v[b] = excl_arm[b].valid;
  end

  for (genvar b = 0; b < NB; b++) begin : g_bank_status
    logic [NP-1:0] wake_of_port;
    for (genvar p = 0; p < NP; p++) begin : g_port
      assign wake_of_port[p] = port_pwr[p].wake[b];
    end
    assign bank_idle[b]       = bank_pwr[b].idle;
    assign bank_clean[b]      = bank_pwr[b].clean;
    assign bank_init[b]       = bank_pwr[b].init_busy;
    assign bank_flit[b]       = bank_req[b].valid;
    assign bank_maint_req[b]  = maint[b].req_valid;
    assign bank_pf_event[b]   = pf_event[b].valid;
    assign bank_wake_early[b] = |wake_of_port;
    assign bank_xarm[b]       = |(excl_arm_v & ~(NB'(1'b1) << b));
    // Every way the bank can start work from idle: a flit, a maintenance request, an eager
    // pass that T1 may take in this cycle, or another bank's exclusive arm that its monitor
    // takes (fills, write responses and snoop answers reach only a bank that is not idle)
    assign bank_wake_now[b]   = bank_flit[b] || bank_maint_req[b] || bank_eager_wake[b] ||
        bank_xarm[b];
  end

  for (genvar p = 0; p < NP; p++) begin : g_port_status
    assign port_busy[p] = port_pwr[p].busy;
  end

  assign pf_wake_now = (|bank_pf_event) || pf_req.valid;

  // ---------------------------------------------------------------------------------------
  // Clock gates
  // ---------------------------------------------------------------------------------------
  logic force_off;

  for (genvar b = 0; b < NB; b++) begin : g_bank_gate
    gib_pwr_gate #(
        .IDLE_W  (IdleW),
        .MIN_IDLE(MinIdle)
    ) u_gate (
        .clk        (clk),
        .rst_n      (rst_n),
        .test_en    (test_en),
        .cg_enable  (cfg.regs.cg_enable),
        .idle_cycles(cfg.regs.cg_idle_cycles),
        .force_off  (force_off),
        .idle       (bank_idle[b]),
        .wake_early (bank_wake_early[b]),
        .wake_now   (bank_wake_now[b]),
        .gclk       (bank_gclk[b]),
        .en         (bank_en[b]),
        .closed     (bank_closed[b])
    );
  end

  gib_pwr_gate #(
      .IDLE_W  (IdleW),
      .MIN_IDLE(MinIdle)
  ) u_pf_gate (
      .clk        (clk),
      .rst_n      (rst_n),
      .test_en    (test_en),
      .cg_enable  (cfg.regs.cg_enable),
      .idle_cycles(cfg.regs.cg_idle_cycles),
      .force_off  (force_off),
      .idle       (pf_idle),
      .wake_early (1'b0),
      .wake_now   (pf_wake_now),
      .gclk       (pf_gclk),
      .en         (pf_en),
      .closed     (pf_closed)
  );

  // ---------------------------------------------------------------------------------------
  // Sequencer conditions
  // ---------------------------------------------------------------------------------------
  logic all_gated;
  logic quiet;
  logic drained;
  logic all_clean;
  logic any_waiting;
  logic any_init;

  assign any_init = |bank_init;
  assign all_gated = (&bank_closed) && pf_closed;
  // Nothing that would need a bank: long-idle retention may start and may continue
  assign quiet       = !(|port_busy) && !maint_cmd_valid && !maint_busy && !(|bank_wake_now) &&
      !pf_wake_now && !any_init;
  // Nothing in flight anywhere: quiesce may close the gates
  assign drained     = !(|port_inflight) && (&bank_idle) && !(|bank_wake_now) && !maint_busy &&
      pf_idle && !pf_wake_now && !any_init;
  assign all_clean = &bank_clean;
  assign any_waiting = |port_req_waiting;

  // ---------------------------------------------------------------------------------------
  // Q-channel: synchronizer, state machine, sequencer
  // ---------------------------------------------------------------------------------------
  logic qreqn_s;
  logic stop_req;
  logic exit_req;
  logic stop_done;
  logic deny;
  logic seq_ready;
  logic seq_hold;
  logic retain;
  logic waking;
  logic q_run;

  gib_sync_2ff #(
      .WIDTH      (1),
      .RESET_VALUE(1'b1)
  ) u_qreqn_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (qreqn),
      .q    (qreqn_s)
  );

  gib_pwr_qch u_qch (
      .clk      (clk),
      .rst_n    (rst_n),
      .qreqn_s  (qreqn_s),
      .stop_req (stop_req),
      .exit_req (exit_req),
      .stop_done(stop_done),
      .deny     (deny),
      .seq_ready(seq_ready && !any_init),
      .qacceptn (qacceptn),
      .qdeny    (qdeny),
      .q_state  (q_state)
  );

  assign q_run = (q_state == gib_regs_pkg::QS_RUN);

  gib_pwr_seq #(
      .RET_IDLE_W(RetIdleW),
      .RET_WAKE_W(RetWakeW)
  ) u_seq (
      .clk            (clk),
      .rst_n          (rst_n),
      .cg_enable      (cfg.regs.cg_enable),
      .ret_enable     (cfg.regs.ret_enable),
      .ret_idle_cycles(cfg.regs.ret_idle_cycles),
      .ret_wake_cycles(cfg.regs.ret_wake_cycles),
      .q_clean_first  (cfg.regs.q_clean_first),
      .q_deny_pending (cfg.regs.q_deny_pending),
      .lock_active    (cfg.regs.lock.car_en != '0),
      .all_gated      (all_gated),
      .quiet          (quiet),
      .drained        (drained),
      .all_clean      (all_clean),
      .any_waiting    (any_waiting),
      .q_run          (q_run),
      .stop_req       (stop_req),
      .exit_req       (exit_req),
      .stop_done      (stop_done),
      .deny           (deny),
      .seq_ready      (seq_ready),
      .q_clean_req    (q_clean_req),
      .q_clean_done   (q_clean_done),
      .hold           (seq_hold),
      .force_off      (force_off),
      .retain         (retain),
      .waking         (waking),
      .wb_flush       (wb_flush)
  );

  assign maint_hold = seq_hold;

  // ---------------------------------------------------------------------------------------
  // Port hold, QACTIVE, way power, retention
  // ---------------------------------------------------------------------------------------
  logic                qactive_q;
  logic [MAX_WAYS-1:0] way_pwr_q;
  logic [MAX_WAYS-1:0] way_pwr_d;
  logic [MAX_WAYS-1:0] cfg_ways;  // ways of the configuration

  for (genvar w = 0; w < MAX_WAYS; w++) begin : g_way
    assign cfg_ways[w] = (w < CFG.num_ways);
  end

  assign way_pwr_d = (cfg.regs.way_enable | ~way_off) & cfg_ways;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      qactive_q <= 1'b1;
      way_pwr_q <= cfg_ways;
    end else begin
      qactive_q <= (|port_busy) || !(&bank_idle) || any_init || !pf_idle || maint_cmd_valid ||
          maint_busy;
      way_pwr_q <= way_pwr_d;
    end
  end

  // Unregistered AXI address valids let QACTIVE rise while clk is stopped
  assign qactive = qactive_q || any_waiting;

  for (genvar p = 0; p < NP; p++) begin : g_port_hold
    assign port_pwr[p].hold = seq_hold || !qacceptn || any_init;
  end

  for (genvar b = 0; b < NB; b++) begin : g_bank_ctrl
    assign bank_pwr[b].retain       = retain;
    assign bank_pwr[b].way_power_en = way_pwr_q;
  end

  // Observed by the bound checkers only
  logic unused;
  assign unused = ^{bank_en, pf_en, waking};

endmodule
