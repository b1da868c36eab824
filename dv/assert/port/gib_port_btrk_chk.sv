// gib_port_btrk_chk: bound checker of gib_port_btrk (write ordering table, transactions, B).
//
// Function: an ID has at most one write ordering table entry (lookups one-hot or zero); a
//   claim takes a free write transaction and is accepted by the table; a write slot is
//   allocated only when one is free and for a valid transaction; a write done belongs to a
//   valid transaction and to a line formed for it and not yet done; a B is loaded only for a
//   complete transaction (last W beat taken, every line done).
// Latency, handshakes: checker only (inputs). Each condition is captured by a flop at the clock
//   edge (the values before the edge's updates) and asserted on the flop.
module gib_port_btrk_chk #(
    parameter  string         CONFIG = "datacenter_nvme",
    parameter  gib_pkg::cfg_t CFG    = gib_pkg::cfg_by_name(CONFIG),
    localparam int unsigned   IDT    = CFG.ids_tracked,
    localparam int unsigned   WS     = CFG.wslots_per_port,
    localparam int unsigned   WS_W   = (WS > 1) ? $clog2(WS) : 1,
    localparam int unsigned   LW     = gib_port_pkg::LINES_W
) (
    // Clock and reset
    input logic                                clk,
    input logic                                rst_n,
    // Ordering table lookups and claim
    input logic [             IDT-1:0]         match,
    input logic [             IDT-1:0]         ar_match,
    input logic                                claim_fire,
    input logic                                claim_ok,
    input logic                                wt_free_any,
    // Write transactions
    input logic [              WS-1:0]         wt_valid,
    input logic [              WS-1:0][LW-1:0] wt_lines,
    input logic [              WS-1:0][LW-1:0] wt_done,
    input logic [              WS-1:0]         wt_complete,
    // Write slots, write done and B
    input logic                                walloc_fire,
    input logic                                wslot_avail,
    input logic [gib_pkg::WSLOT_W-1:0]         walloc_wt,
    input logic                                done_valid,
    input logic [            WS_W-1:0]         done_wt,
    input logic                                b_load,
    input logic [            WS_W-1:0]         pop_wt
);

  // Lines formed and not yet done of the write done's transaction. The counters run modulo
  // 2^LINES_W (a FIXED burst of 256 beats forms 256 lines); at most WS + 2 lines are in flight
  // (write slots, the W collector's candidate and the request register), so the difference is
  // exact.
  logic [LW-1:0] pending_done;

  assign pending_done = wt_lines[done_wt] - wt_done[done_wt];

  logic match_bad_q;
  logic claim_bad_q;
  logic walloc_bad_q;
  logic done_bad_q;
  logic b_bad_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      match_bad_q  <= 1'b0;
      claim_bad_q  <= 1'b0;
      walloc_bad_q <= 1'b0;
      done_bad_q   <= 1'b0;
      b_bad_q      <= 1'b0;
    end else begin
      match_bad_q <= !$onehot0(match) || !$onehot0(ar_match);
      claim_bad_q <= claim_fire && !(claim_ok && wt_free_any);
      walloc_bad_q <= walloc_fire && (!wslot_avail || (32'(walloc_wt) >= WS) ||
          !wt_valid[WS_W'(walloc_wt)]);
      done_bad_q <= done_valid && (!wt_valid[done_wt] || (pending_done == '0) ||
          (32'(pending_done) > WS + 2));
      b_bad_q <= b_load && !wt_complete[pop_wt];
    end
  end

  // One entry per ID
  a_wr_match_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) !match_bad_q);

  // A claim is accepted by the table and takes a free write transaction
  a_wr_claim :
  assert property (@(posedge clk) disable iff (!rst_n) !claim_bad_q);

  // A write slot is allocated only when free, for a valid transaction
  a_wr_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) !walloc_bad_q);

  // A write done belongs to a valid transaction and to a line formed for it and not yet done
  a_wr_done :
  assert property (@(posedge clk) disable iff (!rst_n) !done_bad_q);

  // B only for a complete transaction
  a_wr_b_complete :
  assert property (@(posedge clk) disable iff (!rst_n) !b_bad_q);

endmodule

bind gib_port_btrk gib_port_btrk_chk #(
    .CFG(CFG)
) u_gib_port_btrk_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .match      (match),
    .ar_match   (ar_match),
    .claim_fire (claim_fire),
    .claim_ok   (claim_ok),
    .wt_free_any(wt_free_any),
    .wt_valid   (wt_valid_q),
    .wt_lines   (wt_lines_q),
    .wt_done    (wt_done_q),
    .wt_complete(wt_complete),
    .walloc_fire(walloc_fire),
    .wslot_avail(wslot_avail),
    .walloc_wt  (walloc_wt),
    .done_valid (done_valid),
    .done_wt    (done_wt),
    .b_load     (b_load),
    .pop_wt     (pop_wt)
);
