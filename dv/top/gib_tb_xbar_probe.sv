// gib_tb_xbar_probe: probe of gib_req_xbar for the arbitration share tests.
//
// Function: bound to every gib_req_xbar (bind below). For the bank
//   gib_tb_xbar_stats::watch_bank it counts, every cycle, the port flits sent (grant with a
//   request credit) per port, and the sending cycles in which ports 0 and 1 both requested
//   the bank. With +xbar_trace_from=C +xbar_trace_len=N it prints, for N probe cycles from
//   cycle C, one line a cycle: the request, valid and grant vectors of the watched bank, its
//   request and write data credit counts (diagnosis only).
// Timing: samples at the rising clk edge.
module gib_tb_xbar_probe #(
    parameter int unsigned NP       = 2,
    parameter int unsigned NB       = 2,
    parameter int unsigned CREDIT_W = 3,
    parameter int unsigned WD_W     = 3
) (
    // Clock and reset of the bound crossbar
    input logic                        clk,
    input logic                        rst_n,
    // Per bank: port requests, valid head flits, grants, request credit held, credit counts
    input logic [NB-1:0][      NP-1:0] bank_port_req,
    input logic [NB-1:0][      NP-1:0] bank_port_valid,
    input logic [NB-1:0][      NP-1:0] bank_port_grant,
    input logic [NB-1:0]               credit_avail,
    input logic [NB-1:0][CREDIT_W-1:0] credit_count,
    input logic [NB-1:0][    WD_W-1:0] wd_credit_count
);
  longint trace_from;
  longint trace_len;
  initial begin
    if (!$value$plusargs("xbar_trace_from=%d", trace_from)) trace_from = -1;
    if (!$value$plusargs("xbar_trace_len=%d", trace_len)) trace_len = 0;
  end

  always @(posedge clk) begin
    int unsigned b;
    b = gib_tb_pkg::gib_tb_xbar_stats::watch_bank;
    gib_tb_pkg::gib_tb_xbar_stats::cycles++;
    if (rst_n && b < NB) begin
      if (credit_avail[b] && |bank_port_grant[b]) begin
        gib_tb_pkg::gib_tb_xbar_stats::sends++;
        if (NP > 1 && bank_port_req[b][0] && bank_port_req[b][1])
          gib_tb_pkg::gib_tb_xbar_stats::both_req++;
        for (int unsigned p = 0; p < NP; p++)
        if (bank_port_grant[b][p]) gib_tb_pkg::gib_tb_xbar_stats::grants[p]++;
      end
      if (trace_from >= 0 && gib_tb_pkg::gib_tb_xbar_stats::cycles >= trace_from &&
          gib_tb_pkg::gib_tb_xbar_stats::cycles < trace_from + trace_len)
        $display(
            "xbar bank %0d cycle %0d: valid %b req %b grant %b credit %0d wd_credit %0d",
            b,
            gib_tb_pkg::gib_tb_xbar_stats::cycles,
            bank_port_valid[b],
            bank_port_req[b],
            bank_port_grant[b] & {NP{credit_avail[b]}},
            credit_count[b],
            wd_credit_count[b]
        );
    end
  end
endmodule

bind gib_req_xbar gib_tb_xbar_probe #(
    .NP      (NP),
    .NB      (NB),
    .CREDIT_W(CREDIT_W),
    .WD_W    (WD_CREDIT_W)
) u_gib_tb_xbar_probe (
    .clk            (clk),
    .rst_n          (rst_n),
    .bank_port_req  (bank_port_req),
    .bank_port_valid(bank_port_valid),
    .bank_port_grant(bank_port_grant),
    .credit_avail   (credit_avail),
    .credit_count   (credit_count),
    .wd_credit_count(wd_credit_count)
);
