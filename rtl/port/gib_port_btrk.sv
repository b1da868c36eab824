// gib_port_btrk: write ordering table, write transactions, write slots and the B channel.
//
// Function: each accepted AW takes a write transaction entry (CFG.wslots_per_port of them)
//   holding its line count, done count, merged response and W-complete flag; the ordering table
//   (CFG.ids_tracked entries, associative over the IDs in flight) links each ID's transactions
//   in AW order. A write slot is taken per line request and returned by its write done. A
//   transaction completes when its last W beat is taken and every line is done; the B stage
//   answers the complete head transaction of one ID a cycle (round robin over the IDs), so B
//   responses of one ID keep AW order and different IDs may pass each other.
// Latency: write done in cycle k (last line of a complete burst), BVALID in cycle k+2 (done
//   count register, then the B output register).
// Handshakes: wr_done_i.ready is high at all times; B is a valid/ready output register.
module gib_port_btrk #(
    parameter  string         CONFIG = "datacenter_nvme",
    parameter  gib_pkg::cfg_t CFG    = gib_pkg::cfg_by_name(CONFIG),
    localparam int unsigned   WS     = CFG.wslots_per_port,
    localparam int unsigned   WS_W   = (WS > 1) ? $clog2(WS) : 1
) (
    // Clock and reset
    input  logic                                         clk,
    input  logic                                         rst_n,
    // Claim from the AW stage
    input  logic               [     gib_pkg::SID_W-1:0] claim_id,
    input  logic                                         claim_atomic,  // needs a fresh ID
    output logic                                         claim_ok,
    output logic               [   gib_pkg::WSLOT_W-1:0] claim_wt,
    input  logic                                         claim_fire,
    input  gib_pkg::axi_resp_e                           claim_resp,    // initial response
    // ARID lookup: an atomic holds the ID on the write channel
    input  logic               [     gib_pkg::SID_W-1:0] ar_id,
    output logic                                         ar_id_atom,
    // Lines formed and last W beat of the transaction at the W collector's head
    input  logic                                         wline_fire,    // a line formed
    input  logic                                         wlast_fire,
    input  logic               [   gib_pkg::WSLOT_W-1:0] wlast_wt,
    // Write slot allocation (one a cycle, from the port's request arbiter)
    output logic                                         wslot_avail,
    output logic               [               WS_W-1:0] wslot_free,
    input  logic                                         walloc_fire,
    input  logic               [   gib_pkg::WSLOT_W-1:0] walloc_wt,
    // Write done from the response crossbar
           gib_wr_done_if.dst                            wr_done_i,
    // AXI write response channel
    output logic                                         s_bvalid,
    input  logic                                         s_bready,
    output logic               [     gib_pkg::SID_W-1:0] s_bid,
    output logic               [gib_pkg::AXI_RESP_W-1:0] s_bresp,
    // Status
    output logic                                         busy
);

  import gib_pkg::*;
  import gib_port_pkg::*;

  localparam int unsigned IDT = CFG.ids_tracked;
  localparam int unsigned IDX_W = (IDT > 1) ? $clog2(IDT) : 1;
  localparam int unsigned CNT_W = $clog2(WS + 1);

  generate
    if (!cfg_check(CFG)) begin : g_cfg_bad
      $error("gib_port_btrk: illegal configuration");
    end
    if (IDT > MAX_IDS) begin : g_ids_bad
      $error("gib_port_btrk: ids_tracked above %0d", MAX_IDS);
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------
  // Ordering table: an entry is valid while its chain holds a transaction (cnt != 0)
  logic      [  IDT-1:0][  SID_W-1:0] ent_id_q;
  logic      [  IDT-1:0][  CNT_W-1:0] ent_cnt_q;
  logic      [  IDT-1:0]              ent_atom_q;
  logic      [  IDT-1:0][   WS_W-1:0] ent_head_q;
  logic      [  IDT-1:0][   WS_W-1:0] ent_tail_q;
  logic      [  IDT-1:0]              ent_valid;
  // Write transactions
  logic      [   WS-1:0]              wt_valid_q;
  logic      [   WS-1:0][LINES_W-1:0] wt_lines_q;
  logic      [   WS-1:0][LINES_W-1:0] wt_done_q;
  logic      [   WS-1:0]              wt_wlast_q;
  axi_resp_e [   WS-1:0]              wt_resp_q;
  logic      [   WS-1:0][   WS_W-1:0] wt_next_q;
  // Write slots
  logic      [   WS-1:0]              ws_busy_q;
  logic      [   WS-1:0][   WS_W-1:0] ws_wt_q;
  // B output register
  logic                               bvalid_q;
  logic      [SID_W-1:0]              bid_q;
  axi_resp_e                          bresp_q;
  logic                               batom_q;  // the B of an atomic

  always_comb begin
    for (int unsigned e = 0; e < IDT; e++) ent_valid[e] = (ent_cnt_q[e] != '0);
  end

  // ---------------------------------------------------------------------------------------
  // Claim: lookup and free entries
  // ---------------------------------------------------------------------------------------
  logic [  IDT-1:0] match;
  logic [  IDT-1:0] match_oh;
  logic [  IDT-1:0] free_oh;
  logic [IDX_W-1:0] match_idx;
  logic [IDX_W-1:0] free_idx;
  logic             hit;
  logic             free_any;
  logic [   WS-1:0] wt_free_oh;
  logic [ WS_W-1:0] wt_free_idx;
  logic             wt_free_any;
  logic [IDX_W-1:0] claim_ent;

  always_comb begin
    for (int unsigned e = 0; e < IDT; e++) match[e] = ent_valid[e] && (ent_id_q[e] == claim_id);
  end

  gib_prio_enc #(
      .N(IDT)
  ) u_match_enc (
      .in    (match),
      .found (hit),
      .idx   (match_idx),
      .onehot(match_oh)
  );

  gib_prio_enc #(
      .N(IDT)
  ) u_free_enc (
      .in    (~ent_valid),
      .found (free_any),
      .idx   (free_idx),
      .onehot(free_oh)
  );

  gib_prio_enc #(
      .N(WS)
  ) u_wt_enc (
      .in    (~wt_valid_q),
      .found (wt_free_any),
      .idx   (wt_free_idx),
      .onehot(wt_free_oh)
  );

  // An atomic needs an ID not in use; a write joins its ID's chain unless an atomic holds it.
  // A transaction leaves its entry when its B is loaded into the output register; until that B
  // has been taken its ID still counts as in use (Ordering: atomics use their ID on both
  // channels), which the compare with the B register covers.
  logic b_same;

  assign b_same = bvalid_q && (bid_q == claim_id);
  assign claim_ok  = wt_free_any && (claim_atomic ? (!hit && !b_same && free_any) :
      (!(b_same && batom_q) && (hit ? !ent_atom_q[match_idx] : free_any)));

  // ARID lookup: a read waits while an atomic of its ID is outstanding here
  logic [IDT-1:0] ar_match;

  always_comb begin
    for (int unsigned e = 0; e < IDT; e++) begin
      ar_match[e] = ent_valid[e] && ent_atom_q[e] && (ent_id_q[e] == ar_id);
    end
  end

  assign ar_id_atom = (|ar_match) || (bvalid_q && batom_q && (bid_q == ar_id));
  assign claim_ent  = hit ? match_idx : free_idx;
  assign claim_wt   = WSLOT_W'(wt_free_idx);

  // ---------------------------------------------------------------------------------------
  // Write slots: lowest free slot
  // ---------------------------------------------------------------------------------------
  logic [  WS-1:0] ws_free_oh;
  logic            done_valid;
  logic [WS_W-1:0] done_slot;
  logic [WS_W-1:0] done_wt;

  gib_prio_enc #(
      .N(WS)
  ) u_ws_enc (
      .in    (~ws_busy_q),
      .found (wslot_avail),
      .idx   (wslot_free),
      .onehot(ws_free_oh)
  );

  assign wr_done_i.ready = 1'b1;
  assign done_valid      = wr_done_i.valid;
  assign done_slot       = wr_done_i.flit.wslot[WS_W-1:0];
  assign done_wt         = ws_wt_q[done_slot];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ws_busy_q <= '0;
    end else begin
      for (int unsigned s = 0; s < WS; s++) begin
        if (walloc_fire && wslot_free == WS_W'(s)) ws_busy_q[s] <= 1'b1;
        else if (done_valid && done_slot == WS_W'(s)) ws_busy_q[s] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (walloc_fire) ws_wt_q[wslot_free] <= WS_W'(walloc_wt);
  end

  // ---------------------------------------------------------------------------------------
  // B scheduler: complete head transactions, one ID per cycle, round robin
  // ---------------------------------------------------------------------------------------
  logic [   WS-1:0] wt_complete;
  logic [  IDT-1:0] ent_rdy;
  logic [  IDT-1:0] arb_grant;
  logic [IDX_W-1:0] arb_idx;
  logic             arb_valid;
  logic             b_load;
  logic [ WS_W-1:0] pop_wt;
  logic             pop_empty;

  always_comb begin
    for (int unsigned w = 0; w < WS; w++) begin
      wt_complete[w] = wt_valid_q[w] && wt_wlast_q[w] && (wt_done_q[w] == wt_lines_q[w]);
    end
    for (int unsigned e = 0; e < IDT; e++) begin
      ent_rdy[e] = ent_valid[e] && wt_complete[ent_head_q[e]];
    end
  end

  gib_rr_arbiter #(
      .N(IDT)
  ) u_b_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (ent_rdy),
      .advance    (b_load),
      .grant      (arb_grant),
      .grant_idx  (arb_idx),
      .grant_valid(arb_valid)
  );

  assign b_load    = arb_valid && (!bvalid_q || s_bready);
  assign pop_wt    = ent_head_q[arb_idx];
  assign pop_empty = b_load && (ent_cnt_q[arb_idx] == CNT_W'(1'b1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bvalid_q <= 1'b0;
    end else if (b_load) begin
      bvalid_q <= 1'b1;
    end else if (s_bready) begin
      bvalid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (b_load) begin
      bid_q   <= ent_id_q[arb_idx];
      bresp_q <= wt_resp_q[pop_wt];
      batom_q <= ent_atom_q[arb_idx];
    end
  end

  assign s_bvalid = bvalid_q;
  assign s_bid    = bid_q;
  assign s_bresp  = bresp_q;

  // ---------------------------------------------------------------------------------------
  // Ordering table update: claim appends at the tail, B pops the head
  // ---------------------------------------------------------------------------------------
  logic link;

  assign link = claim_fire && hit && !(pop_empty && arb_idx == claim_ent);

  logic [IDT-1:0][CNT_W-1:0] ent_cnt_d;
  logic [IDT-1:0]            ent_atom_d;
  logic [IDT-1:0][SID_W-1:0] ent_id_d;
  logic [IDT-1:0][ WS_W-1:0] ent_head_d;
  logic [IDT-1:0][ WS_W-1:0] ent_tail_d;

  always_comb begin
    ent_cnt_d  = ent_cnt_q;
    ent_atom_d = ent_atom_q;
    ent_id_d   = ent_id_q;
    ent_head_d = ent_head_q;
    ent_tail_d = ent_tail_q;
    for (int unsigned e = 0; e < IDT; e++) begin
      logic claim_e;
      logic pop_e;
      claim_e      = claim_fire && (claim_ent == IDX_W'(e));
      pop_e        = b_load && (arb_idx == IDX_W'(e));
      ent_cnt_d[e] = ent_cnt_q[e] + CNT_W'(claim_e) - CNT_W'(pop_e);
      if (claim_e && !ent_valid[e]) begin
        ent_atom_d[e] = claim_atomic;
        ent_id_d[e]   = claim_id;
      end
      if (claim_e && (!ent_valid[e] || (pop_e && pop_empty))) begin
        ent_head_d[e] = wt_free_idx;
        ent_tail_d[e] = wt_free_idx;
      end else begin
        if (claim_e) ent_tail_d[e] = wt_free_idx;
        if (pop_e) ent_head_d[e] = wt_next_q[pop_wt];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ent_cnt_q  <= '0;
      ent_atom_q <= '0;
    end else begin
      ent_cnt_q  <= ent_cnt_d;
      ent_atom_q <= ent_atom_d;
    end
  end

  // Pointers and IDs are meaningful only while their entry is valid: no reset.
  always_ff @(posedge clk) begin
    ent_id_q   <= ent_id_d;
    ent_head_q <= ent_head_d;
    ent_tail_q <= ent_tail_d;
  end

  // ---------------------------------------------------------------------------------------
  // Write transaction update
  // ---------------------------------------------------------------------------------------
  // A claim opens a transaction; lines are counted as the W collector forms them (a WRAP burst
  // starting inside a line visits that line twice), in the same cycle as the last W beat for
  // the last line, so a transaction is never seen complete before its last line is counted;
  // each write done counts one line and merges its response; the B load closes it. Both counts
  // run modulo 2^LINES_W (a FIXED burst forms one line per beat, up to 256): the comparison is
  // exact because at most wslots + 1 lines of a transaction are formed and not yet done.
  logic      [WS-1:0]              wt_valid_d;
  logic      [WS-1:0]              wt_wlast_d;
  logic      [WS-1:0][LINES_W-1:0] wt_lines_d;
  logic      [WS-1:0][LINES_W-1:0] wt_done_d;
  axi_resp_e [WS-1:0]              wt_resp_d;

  always_comb begin
    wt_valid_d = wt_valid_q;
    wt_wlast_d = wt_wlast_q;
    wt_lines_d = wt_lines_q;
    wt_done_d  = wt_done_q;
    wt_resp_d  = wt_resp_q;
    for (int unsigned w = 0; w < WS; w++) begin
      if (claim_fire && wt_free_idx == WS_W'(w)) begin
        wt_valid_d[w] = 1'b1;
        wt_wlast_d[w] = 1'b0;
        wt_lines_d[w] = '0;
        wt_done_d[w]  = '0;
        wt_resp_d[w]  = claim_resp;
      end else begin
        if (b_load && pop_wt == WS_W'(w)) wt_valid_d[w] = 1'b0;
        if (wlast_fire && WS_W'(wlast_wt) == WS_W'(w)) wt_wlast_d[w] = 1'b1;
        if (wline_fire && WS_W'(wlast_wt) == WS_W'(w)) begin
          wt_lines_d[w] = wt_lines_q[w] + LINES_W'(1'b1);
        end
        if (done_valid && done_wt == WS_W'(w)) begin
          wt_done_d[w] = wt_done_q[w] + LINES_W'(1'b1);
          wt_resp_d[w] = worst_resp(wt_resp_q[w], wr_done_i.flit.resp);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wt_valid_q <= '0;
      wt_wlast_q <= '0;
    end else begin
      wt_valid_q <= wt_valid_d;
      wt_wlast_q <= wt_wlast_d;
    end
  end

  // Counts and responses are meaningful only while the transaction is valid: no reset.
  always_ff @(posedge clk) begin
    wt_lines_q <= wt_lines_d;
    wt_done_q  <= wt_done_d;
    wt_resp_q  <= wt_resp_d;
    if (link) wt_next_q[ent_tail_q[claim_ent]] <= wt_free_idx;
  end

  // Transaction indices are WSLOT_W wide in the descriptors; only WS_W bits are used here.
  logic unused_signals;
  assign unused_signals = ^{wlast_wt, walloc_wt, match_oh, free_oh, wt_free_oh, ws_free_oh,
                            arb_grant};

  assign busy = (|wt_valid_q) || (|ws_busy_q) || bvalid_q;

endmodule
