// gib_rsp_xbar_chk: protocol checker of gib_rsp_xbar, bound to every instance.
//
// Checks: per port, the read and write-done grants are one-hot subsets of the banks targeting
//   that port; a bank is granted by at most one port; a bank's return that is not taken stays
//   valid and stable (bank-side handshake); port-side ready is high at all times (the ports'
//   guarantee the crossbar relies on); a port's output is the granted bank's flit in the same
//   cycle (combinational path) and targets that port.
// Latency, handshakes: observes only.
module gib_rsp_xbar_chk #(
    parameter gib_pkg::cfg_t CFG = gib_pkg::CFG_DATACENTER_NVME
) (
    input logic                                                     clk,
    input logic                                                     rst_n,
    // Bank side
    input logic              [CFG.num_banks-1:0]                    rd_valid,
    input logic              [CFG.num_banks-1:0]                    rd_ready,
    input gib_pkg::rd_ret_t  [CFG.num_banks-1:0]                    rd_flit,
    input logic              [CFG.num_banks-1:0]                    wr_valid,
    input logic              [CFG.num_banks-1:0]                    wr_ready,
    input gib_pkg::wr_done_t [CFG.num_banks-1:0]                    wr_flit,
    // Arbitration
    input logic              [CFG.num_ports-1:0][CFG.num_banks-1:0] rd_req,
    input logic              [CFG.num_ports-1:0][CFG.num_banks-1:0] rd_grant,
    input logic              [CFG.num_ports-1:0][CFG.num_banks-1:0] wr_req,
    input logic              [CFG.num_ports-1:0][CFG.num_banks-1:0] wr_grant,
    // Port side
    input logic              [CFG.num_ports-1:0]                    port_rd_valid,
    input gib_pkg::rd_ret_t  [CFG.num_ports-1:0]                    port_rd_flit,
    input logic              [CFG.num_ports-1:0]                    port_rd_ready,
    input logic              [CFG.num_ports-1:0]                    port_wr_valid,
    input gib_pkg::wr_done_t [CFG.num_ports-1:0]                    port_wr_flit,
    input logic              [CFG.num_ports-1:0]                    port_wr_ready
);
  import gib_pkg::*;

  localparam int unsigned NP = CFG.num_ports;
  localparam int unsigned NB = CFG.num_banks;

  for (genvar p = 0; p < NP; p++) begin : g_port
    localparam logic [PORT_IDX_W-1:0] PORT_ID = PORT_IDX_W'(p);

    a_rd_grant_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rd_grant[p]))
    else $error("gib_rsp_xbar_chk: port %0d read grant not one-hot", p);

    a_wr_grant_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(wr_grant[p]))
    else $error("gib_rsp_xbar_chk: port %0d write-done grant not one-hot", p);

    a_rd_grant_requested :
    assert property (@(posedge clk) disable iff (!rst_n) (rd_grant[p] & ~rd_req[p]) == '0)
    else $error("gib_rsp_xbar_chk: port %0d read grant without a request", p);

    a_wr_grant_requested :
    assert property (@(posedge clk) disable iff (!rst_n) (wr_grant[p] & ~wr_req[p]) == '0)
    else $error("gib_rsp_xbar_chk: port %0d write-done grant without a request", p);

    a_rd_work_conserving :
    assert property (@(posedge clk) disable iff (!rst_n) port_rd_valid[p] == (rd_req[p] != '0))
    else $error("gib_rsp_xbar_chk: port %0d read output idle while a bank requests it", p);

    a_wr_work_conserving :
    assert property (@(posedge clk) disable iff (!rst_n) port_wr_valid[p] == (wr_req[p] != '0))
    else $error("gib_rsp_xbar_chk: port %0d write-done output idle while a bank requests it", p);

    a_rd_port_field :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_rd_valid[p] |-> (port_rd_flit[p].port == PORT_ID))
    else $error("gib_rsp_xbar_chk: port %0d got a read return of another port", p);

    a_wr_port_field :
    assert property (@(posedge clk) disable iff (!rst_n)
        port_wr_valid[p] |-> (port_wr_flit[p].port == PORT_ID))
    else $error("gib_rsp_xbar_chk: port %0d got a write done of another port", p);

    a_rd_ready_high :
    assert property (@(posedge clk) disable iff (!rst_n) port_rd_ready[p])
    else $error("gib_rsp_xbar_chk: port %0d read-return ready low", p);

    a_wr_ready_high :
    assert property (@(posedge clk) disable iff (!rst_n) port_wr_ready[p])
    else $error("gib_rsp_xbar_chk: port %0d write-done ready low", p);

    for (genvar b = 0; b < NB; b++) begin : g_mux
      a_rd_mux :
      assert property (@(posedge clk) disable iff (!rst_n)
          rd_grant[p][b] |-> (port_rd_valid[p] && (port_rd_flit[p] == rd_flit[b])))
      else $error("gib_rsp_xbar_chk: port %0d read output is not bank %0d's flit", p, b);

      a_wr_mux :
      assert property (@(posedge clk) disable iff (!rst_n)
          wr_grant[p][b] |-> (port_wr_valid[p] && (port_wr_flit[p] == wr_flit[b])))
      else $error("gib_rsp_xbar_chk: port %0d write-done output is not bank %0d's flit", p, b);
    end
  end

  for (genvar b = 0; b < NB; b++) begin : g_bank
    logic [NP-1:0] rd_by_port;
    logic [NP-1:0] wr_by_port;

    always_comb begin
      for (int unsigned p = 0; p < NP; p++) begin
        rd_by_port[p] = rd_grant[p][b];
        wr_by_port[p] = wr_grant[p][b];
      end
    end

    a_rd_one_port :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        rd_by_port
    ) && (rd_ready[b] == (rd_by_port != '0)))
    else $error("gib_rsp_xbar_chk: bank %0d read ready does not match one port's grant", b);

    a_wr_one_port :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        wr_by_port
    ) && (wr_ready[b] == (wr_by_port != '0)))
    else $error("gib_rsp_xbar_chk: bank %0d write-done ready does not match one grant", b);

    a_rd_port_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        rd_valid[b] |-> (32'(rd_flit[b].port) < NP))
    else $error("gib_rsp_xbar_chk: bank %0d read return to a port that does not exist", b);

    a_wr_port_range :
    assert property (@(posedge clk) disable iff (!rst_n)
        wr_valid[b] |-> (32'(wr_flit[b].port) < NP))
    else $error("gib_rsp_xbar_chk: bank %0d write done to a port that does not exist", b);

    a_rd_bank_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        (rd_valid[b] && !rd_ready[b]) |=> (rd_valid[b] && $stable(
        rd_flit[b]
    )))
    else $error("gib_rsp_xbar_chk: bank %0d read return dropped or changed before taken", b);

    a_wr_bank_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        (wr_valid[b] && !wr_ready[b]) |=> (wr_valid[b] && $stable(
        wr_flit[b]
    )))
    else $error("gib_rsp_xbar_chk: bank %0d write done dropped or changed before taken", b);
  end

endmodule

bind gib_rsp_xbar gib_rsp_xbar_chk #(
    .CFG(CFG)
) u_gib_rsp_xbar_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .rd_valid     (rd_valid),
    .rd_ready     (rd_ready),
    .rd_flit      (rd_flit),
    .wr_valid     (wr_valid),
    .wr_ready     (wr_ready),
    .wr_flit      (wr_flit),
    .rd_req       (rd_req),
    .rd_grant     (rd_grant),
    .wr_req       (wr_req),
    .wr_grant     (wr_grant),
    .port_rd_valid(rd_grant_valid),
    .port_rd_flit (port_rd_flit),
    .port_rd_ready(unused_port_rd_ready),
    .port_wr_valid(wr_grant_valid),
    .port_wr_flit (port_wr_flit),
    .port_wr_ready(unused_port_wr_ready)
);
