// tb_gib_pwr_ctrl: unit testbench of the power and quiesce controller gib_pwr_ctrl.
//
// Function: the controller between behaviour models of the ports and the crossbar
//   (gib_pwr_tb_front), of every bank (gib_pwr_tb_bank, on its gated clock), of the
//   prefetcher (gib_pwr_tb_pf, on the prefetcher's gated clock) and of the maintenance engine
//   (gib_pwr_tb_maint), with the Q-channel agent, the reference model and monitor of
//   gib_pwr_tb_pkg and the bound checkers of dv/assert/pwr. The edges of every gated clock
//   output are counted. The test is chosen by +test=NAME, the seed by +seed=N, the
//   configuration by CONFIG. Ends with one line TEST PASSED or TEST FAILED: <first failure>;
//   a cycle watchdog (+max_cycles=N) ends a hung test.
// Latency, handshakes: see the models.
module tb_gib_pwr_ctrl #(
    parameter string CONFIG = "datacenter_nvme"
);
  import gib_dv_agents_pkg::*;
  import gib_pwr_tb_pkg::*;

  localparam gib_pkg::cfg_t CFG = gib_pkg::cfg_by_name(CONFIG);
  localparam int unsigned NB = CFG.num_banks;
  localparam int unsigned NP = CFG.num_ports;

  logic clk;
  logic rst_n;

  gib_pwr_tb_if tb (.clk(clk));
  gib_qch_if qch (
      .clk  (clk),
      .rst_n(rst_n)
  );
  gib_pwr_bank_if bank_pwr[NB] ();
  gib_pwr_port_if port_pwr[NP] ();
  gib_bank_req_if bank_req[NB] ();
  gib_maint_if maint[NB] ();
  gib_pf_req_if pf_req ();
  gib_pf_event_if pf_event[NB] ();
  gib_cfg_if cfg_if ();
  // Exclusive monitor arm events of the banks (a wake cause): never raised in this testbench
  gib_excl_arm_if excl_arm[NB] ();

  for (genvar b = 0; b < NB; b++) begin : g_excl_arm
    assign excl_arm[b].valid  = 1'b0;
    assign excl_arm[b].port   = '0;
    assign excl_arm[b].axi_id = '0;
  end

  logic [NP-1:0] port_inflight;
  logic [NP-1:0] port_req_waiting;
  logic [NB-1:0] bank_gclk;
  logic          pf_gclk;
  logic          pf_idle;
  logic          pf_active;
  logic          maint_cmd_valid;
  logic          maint_busy;
  logic          maint_hold;
  logic          q_clean_req;
  logic          q_clean_done;
  logic [NB-1:0] done_valid;
  logic [   3:0] done_port        [NB];
  logic [NB-1:0] bank_active;
  logic [NB-1:0] ev_valid;

  assign rst_n       = tb.rst_n;
  assign cfg_if.regs = tb.regs_q;
  always @(posedge clk) begin
    tb.regs_q      <= tb.regs;
    tb.way_off_q   <= tb.way_off;
    tb.maint_cmd_q <= tb.maint_cmd_cnt;
    tb.test_en_q   <= tb.test_en;
  end
  assign qch.qacceptn = tb.qacceptn;
  assign qch.qdeny    = tb.qdeny;
  assign qch.qactive  = tb.qactive;

  gib_pwr_ctrl #(
      .CONFIG(CONFIG)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .test_en         (tb.test_en_q),
      .bank_pwr        (bank_pwr),
      .port_pwr        (port_pwr),
      .port_inflight   (port_inflight),
      .port_req_waiting(port_req_waiting),
      .bank_req        (bank_req),
      .maint           (maint),
      .pf_req          (pf_req),
      .pf_event        (pf_event),
      .excl_arm        (excl_arm),
      .pf_idle         (pf_idle),
      .bank_gclk       (bank_gclk),
      .pf_gclk         (pf_gclk),
      .cfg             (cfg_if),
      .way_off         (tb.way_off_q),
      .maint_cmd_valid (maint_cmd_valid),
      .maint_busy      (maint_busy),
      .maint_hold      (maint_hold),
      .q_clean_req     (q_clean_req),
      .q_clean_done    (q_clean_done),
      .qreqn           (qch.qreqn),
      .qacceptn        (tb.qacceptn),
      .qdeny           (tb.qdeny),
      .qactive         (tb.qactive),
      .q_state         (tb.q_state),
      .wb_flush        ()
  );

  gib_pwr_tb_front #(
      .CFG(CFG)
  ) u_front (
      .clk             (clk),
      .rst_n           (rst_n),
      .tb              (tb),
      .port_pwr        (port_pwr),
      .port_inflight   (port_inflight),
      .port_req_waiting(port_req_waiting),
      .bank_req        (bank_req),
      .pf_req          (pf_req),
      .done_valid      (done_valid),
      .done_port       (done_port)
  );

  for (genvar b = 0; b < NB; b++) begin : g_bank
    longint unsigned taken;
    longint unsigned edges;
    longint unsigned sent;
    gib_pwr_tb_bank #(
        .IDX(b)
    ) u_bank (
        .gclk      (bank_gclk[b]),
        .rst_n     (rst_n),
        .tb        (tb),
        .req       (bank_req[b]),
        .maint     (maint[b]),
        .pf_event  (pf_event[b]),
        .pwr       (bank_pwr[b]),
        .done_valid(done_valid[b]),
        .done_port (done_port[b]),
        .active    (bank_active[b]),
        .taken     (taken)
    );
    always @(posedge bank_gclk[b]) edges <= edges + 1;
    always @(posedge clk) begin
      if (!rst_n) sent <= 0;
      else if (bank_req[b].valid) sent <= sent + 1;
    end
    initial edges = 0;
    assign tb.bank_edges[b]      = edges;
    assign tb.bank_taken[b]      = taken;
    assign tb.bank_sent[b]       = sent;
    assign tb.bank_idle[b]       = bank_pwr[b].idle;
    assign tb.bank_clean[b]      = bank_pwr[b].clean;
    assign tb.bank_init[b]       = bank_pwr[b].init_busy;
    assign tb.bank_retain[b]     = bank_pwr[b].retain;
    assign tb.bank_way_pwr[b]    = bank_pwr[b].way_power_en;
    assign tb.bank_active[b]     = bank_active[b];
    assign tb.bank_req_valid[b]  = bank_req[b].valid;
    assign tb.maint_req_valid[b] = maint[b].req_valid;
    assign tb.pf_event_valid[b]  = pf_event[b].valid;
    assign ev_valid[b]           = pf_event[b].valid;
  end
  for (genvar b = NB; b < gib_pkg::MAX_BANKS; b++) begin : g_nobank
    assign tb.bank_edges[b]      = 0;
    assign tb.bank_taken[b]      = 0;
    assign tb.bank_sent[b]       = 0;
    assign tb.bank_idle[b]       = 1'b0;
    assign tb.bank_clean[b]      = 1'b0;
    assign tb.bank_init[b]       = 1'b0;
    assign tb.bank_retain[b]     = 1'b0;
    assign tb.bank_way_pwr[b]    = '0;
    assign tb.bank_active[b]     = 1'b0;
    assign tb.bank_req_valid[b]  = 1'b0;
    assign tb.maint_req_valid[b] = 1'b0;
    assign tb.pf_event_valid[b]  = 1'b0;
  end

  for (genvar p = 0; p < NP; p++) begin : g_port
    assign tb.port_hold[p]     = port_pwr[p].hold;
    assign tb.port_busy[p]     = port_pwr[p].busy;
    assign tb.port_inflight[p] = port_inflight[p];
    assign tb.port_waiting[p]  = port_req_waiting[p];
    assign tb.port_wake[p]     = port_pwr[p].wake;
  end
  for (genvar p = NP; p < gib_pkg::MAX_PORTS; p++) begin : g_noport
    assign tb.port_hold[p]     = 1'b0;
    assign tb.port_busy[p]     = 1'b0;
    assign tb.port_inflight[p] = 1'b0;
    assign tb.port_waiting[p]  = 1'b0;
    assign tb.port_wake[p]     = '0;
    assign tb.fire_cnt[p]      = 0;
  end

  longint unsigned pf_taken;
  longint unsigned pf_edges;
  longint unsigned pf_sent;
  gib_pwr_tb_pf #(
      .NB(NB)
  ) u_pf (
      .gclk    (pf_gclk),
      .rst_n   (rst_n),
      .tb      (tb),
      .pf_event(pf_event),
      .pf_req  (pf_req),
      .idle    (pf_idle),
      .active  (pf_active),
      .taken   (pf_taken)
  );
  always @(posedge pf_gclk) pf_edges <= pf_edges + 1;
  initial pf_edges = 0;
  always @(posedge clk) begin
    automatic int unsigned n = 0;
    for (int b = 0; b < NB; b++) if (ev_valid[b]) n++;
    if (!rst_n) pf_sent <= 0;
    else pf_sent <= pf_sent + longint'(n);
  end
  assign tb.pf_idle      = pf_idle;
  assign tb.pf_active    = pf_active;
  assign tb.pf_req_valid = pf_req.valid;
  assign tb.pf_edges     = pf_edges;
  assign tb.pf_taken     = pf_taken;
  assign tb.pf_sent      = pf_sent;

  gib_pwr_tb_maint #(
      .NB(NB)
  ) u_maint (
      .clk            (clk),
      .rst_n          (rst_n),
      .tb             (tb),
      .maint          (maint),
      .maint_cmd_valid(maint_cmd_valid),
      .maint_busy     (maint_busy),
      .maint_hold     (maint_hold),
      .q_clean_req    (q_clean_req),
      .q_clean_done   (q_clean_done)
  );
  assign tb.maint_cmd_valid = maint_cmd_valid;
  assign tb.maint_busy      = maint_busy;
  assign tb.maint_hold      = maint_hold;
  assign tb.q_clean_req     = q_clean_req;
  assign tb.q_clean_done    = q_clean_done;
  assign tb.qreqn           = qch.qreqn;

  // Clock and cycle count (2 ns period)
  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end
  always @(posedge clk) tb.cycle <= tb.cycle + 1;

  gib_qch_agent  qagent;
  gib_pwr_tb_mon mon;
  gib_pwr_test   test;

  initial begin
    int unsigned seed;
    longint      max_cycles;
    string       tname;
    seed       = 1;
    max_cycles = 400000;
    tname      = "random";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("test=%s", tname));
    void'($urandom(seed));
    tb.cycle = 0;
    qagent   = new("qch", qch);
    mon      = new(tb, NB, NP, CFG.num_ways);
    test     = gib_pwr_tests::create(tname, tb, qagent, mon, CFG);
    if (test == null) begin
      $display("TEST FAILED: unknown test '%s'", tname);
      $finish;
    end
    $display("tb_gib_pwr_ctrl: test %s, config %s, seed %0d", tname, CONFIG, seed);
    test.init_tb();
    fork
      qagent.monitor();
      mon.run();
      begin
        test.run();
        repeat (4) @(posedge clk);
        test.finish();
        if (gib_dv_log::errors == 0) $display("TEST PASSED");
        else
          $display("TEST FAILED: %s (%0d failures)", gib_dv_log::first_error, gib_dv_log::errors);
        $finish;
      end
      begin
        repeat (int'(max_cycles)) @(posedge clk);
        $display("TEST FAILED: watchdog after %0d cycles", max_cycles);
        $finish;
      end
    join
  end
endmodule
