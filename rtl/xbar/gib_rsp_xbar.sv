// gib_rsp_xbar: response crossbar, bank read returns and write dones -> slave ports.
//
// Function: per port, a round-robin arbiter among the banks whose head return targets that port
//   (flit.port) picks one read return and, separately, one write done a cycle. A bank whose
//   return lost arbitration sees ready low and presents the same flit again (no loss); every
//   requesting bank is served within CFG.num_banks grants of its port (no starvation). After a
//   read return that is not its line's last (flit.last low: the first half of a whole line) the
//   port keeps that bank's grant for its next transfer if the bank presents it then, so
//   the two halves of a line reach the port back to back; the run is two transfers at most,
//   so the round-robin bound still holds.
// Latency: combinational (arbitration and AND-OR mux): port valid in the same cycle as the
//   bank's. Requests are registered: each bank drives valid and flit from its output queue's
//   registers, so arbitration sees registers only (with the half-lock and the arbiters' pointers).
// Handshakes: bank side valid/ready, ready the grant of registered requests, which a bank uses
//   only to advance its output queue; port side valid only (a port holds ready high, asserted).
module gib_rsp_xbar #(
    parameter string         CONFIG = "datacenter_nvme",
    parameter gib_pkg::cfg_t CFG    = gib_pkg::cfg_by_name(CONFIG)
) (
    // Clock and reset
    input logic              clk,
    input logic              rst_n,
    // Bank side: read returns and write dones
          gib_rd_ret_if.dst  bank_rd_i[CFG.num_banks],
          gib_wr_done_if.dst bank_wr_i[CFG.num_banks],
    // Port side: read returns and write dones (ready always high)
          gib_rd_ret_if.src  port_rd_o[CFG.num_ports],
          gib_wr_done_if.src port_wr_o[CFG.num_ports]
);
  import gib_pkg::*;

  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned NB = CFG.num_banks;
  localparam int unsigned BANK_SEL_W = cfg_bank_w(CFG);
  localparam int unsigned RD_W = $bits(rd_ret_t);
  localparam int unsigned WR_W = $bits(wr_done_t);

  if (!cfg_check(CFG)) begin : g_cfg_error
    $error("gib_rsp_xbar: illegal configuration");
  end

  // ---------------------------------------------------------------------------------------
  // Bank side
  // ---------------------------------------------------------------------------------------
  logic     [NB-1:0] rd_valid;
  logic     [NB-1:0] rd_ready;
  rd_ret_t  [NB-1:0] rd_flit;
  logic     [NB-1:0] wr_valid;
  logic     [NB-1:0] wr_ready;
  wr_done_t [NB-1:0] wr_flit;
  // Port-side ready is not used: a port holds it high; the bound checker asserts that.
  logic     [NP-1:0] unused_port_rd_ready;
  logic     [NP-1:0] unused_port_wr_ready;

  for (genvar b = 0; b < NB; b++) begin : g_bank
    assign rd_valid[b]        = bank_rd_i[b].valid;
    assign rd_flit[b]         = bank_rd_i[b].flit;
    assign bank_rd_i[b].ready = rd_ready[b];
    assign wr_valid[b]        = bank_wr_i[b].valid;
    assign wr_flit[b]         = bank_wr_i[b].flit;
    assign bank_wr_i[b].ready = wr_ready[b];
  end

  // ---------------------------------------------------------------------------------------
  // Per port: requests, half-lock, arbiters, muxes
  // ---------------------------------------------------------------------------------------
  logic     [NP-1:0][        NB-1:0] rd_req;  // bank b's head read return targets port p
  logic     [NP-1:0][        NB-1:0] rd_req_arb;  // after the half-lock
  logic     [NP-1:0][        NB-1:0] rd_grant;
  logic     [NP-1:0][BANK_SEL_W-1:0] rd_grant_idx;
  logic     [NP-1:0]                 rd_grant_valid;
  logic     [NP-1:0]                 rd_grant_last;
  logic     [NP-1:0]                 lock_valid_q;  // half 0 of a whole line granted last
  logic     [NP-1:0][BANK_SEL_W-1:0] lock_idx_q;
  logic     [NP-1:0]                 lock_hit;
  logic     [NP-1:0][        NB-1:0] wr_req;
  logic     [NP-1:0][        NB-1:0] wr_grant;
  logic     [NP-1:0][BANK_SEL_W-1:0] unused_wr_grant_idx;
  logic     [NP-1:0]                 wr_grant_valid;
  logic     [NP-1:0][      RD_W-1:0] port_rd_data;
  rd_ret_t  [NP-1:0]                 port_rd_flit;
  wr_done_t [NP-1:0]                 port_wr_flit;
  logic     [NP-1:0][      WR_W-1:0] port_wr_data;

  logic     [NB-1:0][      RD_W-1:0] rd_bits;
  logic     [NB-1:0][      WR_W-1:0] wr_bits;

  for (genvar b = 0; b < NB; b++) begin : g_bank_bits
    assign rd_bits[b] = rd_flit[b];
    assign wr_bits[b] = wr_flit[b];
  end

  for (genvar p = 0; p < NP; p++) begin : g_port
    localparam logic [PORT_IDX_W-1:0] PORT_ID = PORT_IDX_W'(p);

    always_comb begin
      for (int unsigned b = 0; b < NB; b++) begin
        rd_req[p][b] = rd_valid[b] && (rd_flit[b].port == PORT_ID);
        wr_req[p][b] = wr_valid[b] && (wr_flit[b].port == PORT_ID);
      end
    end

    // Half-lock: the locked bank alone competes while it requests this port (its next transfer
    // is the line's other half: a bank's output queue offers a line's transfers in order).
    assign lock_hit[p]   = lock_valid_q[p] && rd_req[p][lock_idx_q[p]];
    assign rd_req_arb[p] = lock_hit[p] ? (NB'(1) << lock_idx_q[p]) : rd_req[p];

    // The port always takes the granted return, so the pointer advances on every grant.
    gib_rr_arbiter #(
        .N(NB)
    ) u_rd_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (rd_req_arb[p]),
        .advance    (1'b1),
        .grant      (rd_grant[p]),
        .grant_idx  (rd_grant_idx[p]),
        .grant_valid(rd_grant_valid[p])
    );

    gib_onehot_mux #(
        .N    (NB),
        .WIDTH(RD_W)
    ) u_rd_mux (
        .sel(rd_grant[p]),
        .in (rd_bits),
        .out(port_rd_data[p])
    );

    assign port_rd_flit[p]  = rd_ret_t'(port_rd_data[p]);
    assign rd_grant_last[p] = port_rd_flit[p].last;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        lock_valid_q[p] <= 1'b0;
        lock_idx_q[p]   <= '0;
      end else if (rd_grant_valid[p]) begin
        lock_valid_q[p] <= !rd_grant_last[p];
        lock_idx_q[p]   <= rd_grant_idx[p];
      end
    end

    gib_rr_arbiter #(
        .N(NB)
    ) u_wr_arb (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (wr_req[p]),
        .advance    (1'b1),
        .grant      (wr_grant[p]),
        .grant_idx  (unused_wr_grant_idx[p]),
        .grant_valid(wr_grant_valid[p])
    );

    gib_onehot_mux #(
        .N    (NB),
        .WIDTH(WR_W)
    ) u_wr_mux (
        .sel(wr_grant[p]),
        .in (wr_bits),
        .out(port_wr_data[p])
    );

    assign port_rd_o[p].valid      = rd_grant_valid[p];
    assign port_rd_o[p].flit       = port_rd_flit[p];
    assign port_wr_o[p].valid      = wr_grant_valid[p];
    assign unused_port_rd_ready[p] = port_rd_o[p].ready;
    assign unused_port_wr_ready[p] = port_wr_o[p].ready;
    assign port_wr_flit[p]         = wr_done_t'(port_wr_data[p]);
    assign port_wr_o[p].flit       = port_wr_flit[p];
  end

  // A bank's head flit targets one port, so at most one port grants it.
  always_comb begin
    rd_ready = '0;
    wr_ready = '0;
    for (int unsigned p = 0; p < NP; p++) begin
      rd_ready = rd_ready | rd_grant[p];
      wr_ready = wr_ready | wr_grant[p];
    end
  end

endmodule
