// tb_gib_rsp_xbar: unit testbench of the response crossbar gib_rsp_xbar.
//
// Function: one read-return and write-done source per bank (gib_rsp_xbar_tb_bank), port-side
//   readies held high as the ports guarantee, a scoreboard (gib_rsp_xbar_tb_sb) and the bound
//   checker gib_rsp_xbar_chk. Phases: random returns to random ports; every bank to one port at
//   once (both channels saturated, for the first and the last port); random traffic with late
//   halves 1 and a reset under traffic (banks' returns dropped with it); a drain in which every
//   generated return must have been delivered. Seed +seed=N (default 1), cycle watchdog
//   +max_cycles=N. Ends with TEST PASSED or TEST FAILED: <reason>.
// Latency, handshakes: sources are sampled at each rising edge and driven with non-blocking
//   assignments; the crossbar is combinational, so a return and its delivery share a cycle.
module tb_gib_rsp_xbar #(
    parameter string CONFIG = "datacenter_nvme"
);
  import gib_xbar_tb_pkg::*;

  localparam gib_pkg::cfg_t CFG = gib_pkg::cfg_by_name(CONFIG);
  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned NB = CFG.num_banks;

  logic clk;
  logic rst_n;

  gib_rd_ret_if bank_rd_if[NB] ();
  gib_wr_done_if bank_wr_if[NB] ();
  gib_rd_ret_if port_rd_if[NP] ();
  gib_wr_done_if port_wr_if[NP] ();

  logic                       brv_q [NB];
  gib_pkg::rd_ret_t           brf_q [NB];
  logic              [NB-1:0] brr_w;
  logic                       bwv_q [NB];
  gib_pkg::wr_done_t          bwf_q [NB];
  logic              [NB-1:0] bwr_w;
  logic              [NP-1:0] prv_w;
  gib_pkg::rd_ret_t           prf_w [NP];
  logic              [NP-1:0] pwv_w;
  gib_pkg::wr_done_t          pwf_w [NP];

  for (genvar b = 0; b < NB; b++) begin : g_bank
    assign bank_rd_if[b].valid = brv_q[b];
    assign bank_rd_if[b].flit  = brf_q[b];
    assign brr_w[b]            = bank_rd_if[b].ready;
    assign bank_wr_if[b].valid = bwv_q[b];
    assign bank_wr_if[b].flit  = bwf_q[b];
    assign bwr_w[b]            = bank_wr_if[b].ready;
  end
  for (genvar p = 0; p < NP; p++) begin : g_port
    assign prv_w[p]            = port_rd_if[p].valid;
    assign prf_w[p]            = port_rd_if[p].flit;
    assign port_rd_if[p].ready = 1'b1;
    assign pwv_w[p]            = port_wr_if[p].valid;
    assign pwf_w[p]            = port_wr_if[p].flit;
    assign port_wr_if[p].ready = 1'b1;
  end

  gib_rsp_xbar #(
      .CFG(CFG)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .bank_rd_i(bank_rd_if),
      .bank_wr_i(bank_wr_if),
      .port_rd_o(port_rd_if),
      .port_wr_o(port_wr_if)
  );

  gib_rsp_xbar_tb_bank bank       [NB];
  gib_rsp_xbar_tb_sb   sb;
  longint              cyc;
  longint              max_cycles;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  bit failed = 1'b0;

  // A failure ends the run; failed keeps the final verdict from printing TEST PASSED
  task automatic finish_fail(string why);
    if (!failed) $display("TEST FAILED: %s", why);
    failed = 1'b1;
    $finish;
  endtask

  bit models_ready = 1'b0;  // the objects exist (set by the initial block)

  // One clock cycle at a rising edge: sample, check, step the models, drive
  task automatic cycle();
    cyc++;
    for (int unsigned b = 0; b < NB; b++) begin
      sb.brv[b] = brv_q[b];
      sb.brr[b] = brr_w[b];
      sb.brf[b] = brf_q[b];
      sb.bwv[b] = bwv_q[b];
      sb.bwr[b] = bwr_w[b];
      sb.bwf[b] = bwf_q[b];
    end
    for (int unsigned p = 0; p < NP; p++) begin
      sb.prv[p] = prv_w[p];
      sb.prf[p] = prf_w[p];
      sb.pwv[p] = pwv_w[p];
      sb.pwf[p] = pwf_w[p];
    end
    if (rst_n) begin
      sb.check(cyc);
      for (int unsigned b = 0; b < NB; b++) begin
        bank[b].step(brv_q[b] && brr_w[b], bwv_q[b] && bwr_w[b]);
      end
    end
    for (int unsigned b = 0; b < NB; b++) begin
      brv_q[b] <= bank[b].rd_valid;
      brf_q[b] <= bank[b].rd_flit;
      bwv_q[b] <= bank[b].wr_valid;
      bwf_q[b] <= bank[b].wr_flit;
    end
    if (sb.errors >= 100000) finish_fail(sb.first_error);
    if (cyc >= max_cycles) finish_fail($sformatf("watchdog: %0d cycles", cyc));
  endtask

  // The per-cycle work runs at each rising edge from one always block, so that its body is
  // compiled once (a task with timing is expanded at every call site); the test sequence waits
  // for falling edges and changes knobs between rising edges.
  always @(posedge clk) begin
    if (models_ready) cycle();
  end

  task automatic run(int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  // Reset under traffic: the crossbar and the bank sources together, for n cycles
  task automatic reset_under_traffic(int unsigned n);
    rst_n <= 1'b0;
    for (int unsigned b = 0; b < NB; b++) bank[b].clear();
    sb.reset();
    run(n);
    rst_n <= 1'b1;
  endtask

  task automatic traffic(int port, int unsigned pct_lo, int unsigned pct_hi, int unsigned gap,
                         int unsigned n);
    for (int unsigned b = 0; b < NB; b++) begin
      bank[b].enable  = 1'b1;
      bank[b].port    = port;
      bank[b].rd_pct  = $urandom_range(pct_hi, pct_lo);
      bank[b].wr_pct  = $urandom_range(pct_hi, pct_lo);
      bank[b].gap_pct = gap;
    end
    run(n);
  endtask

  initial begin
    int unsigned seed;
    longint      rd_sent;
    longint      wr_sent;
    bit          busy;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 200000;
    void'($urandom(seed));
    $display("tb_gib_rsp_xbar: CONFIG %s, seed %0d", CONFIG, seed);
    cyc = 0;
    sb  = new(CFG);
    for (int unsigned b = 0; b < NB; b++) begin
      bank[b]  = new(CFG, b);
      brv_q[b] = 1'b0;
      brf_q[b] = '0;
      bwv_q[b] = 1'b0;
      bwf_q[b] = '0;
    end
    rst_n        = 1'b0;
    models_ready = 1'b1;
    run(5);
    rst_n <= 1'b1;

    traffic(-1, 20, 100, 0, 20000);
    traffic(0, 100, 100, 0, 6000);
    traffic(NP - 1, 100, 100, 0, 6000);
    traffic(-1, 60, 100, 30, 5000);
    reset_under_traffic(3);
    traffic(-1, 60, 100, 30, 5000);
    traffic(0, 30, 100, 20, 6000);

    // Drain: every generated return must leave its bank
    for (int unsigned b = 0; b < NB; b++) bank[b].enable = 1'b0;
    run(100);
    rd_sent = 0;
    wr_sent = 0;
    for (int unsigned b = 0; b < NB; b++) begin
      if (!bank[b].idle()) sb.error(cyc, $sformatf("bank %0d still holds a return", b));
      rd_sent += bank[b].rd_sent;
      wr_sent += bank[b].wr_sent;
    end
    if (rd_sent != sb.rd_delivered || wr_sent != sb.wr_delivered) begin
      sb.error(cyc, $sformatf(
               "banks handed over %0d/%0d, ports received %0d/%0d",
               rd_sent,
               wr_sent,
               sb.rd_delivered,
               sb.wr_delivered
               ));
    end
    if (sb.multi_bank_cycles == 0) sb.error(cyc, "no cycle with two banks returning to one port");
    $display("read transfers %0d, write dones %0d, cycles with several banks on a port %0d",
             sb.rd_delivered, sb.wr_delivered, sb.multi_bank_cycles);
    $display("longest wait: read %0d cycles (bound %0d), write done %0d cycles (bound %0d)",
             sb.max_rd_wait, 2 * NB, sb.max_wr_wait, NB);
    if (sb.errors != 0) begin
      $display("%0d errors", sb.errors);
      finish_fail(sb.first_error);
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end
endmodule
