// gib_port_chk: bound checker of gib_port (slave port).
//
// Function: AXI handshake rules on every channel of the slave port (AMBA AXI specification,
//   section A3.2.1 "Handshake process": once VALID is high it stays high with its payload stable
//   until the handshake): AR, AW and W are the master's obligation, R and B the port's. The line
//   request output holds valid, flit and (with write data) wdata until ready, wdb_idx zero.
//   Returns and write done are never refused.
//   Read slots and write slots never overflow: an allocation takes a free slot, a return lands
//   in a busy slot on a half not yet received, a write done frees a busy write slot, and the
//   ordering table counters never wrap. Arbiter grants are one-hot. R bursts never interleave.
//   Atomics use their ID on both channels, seen from the AXI channels.
// Latency, handshakes: checker only (inputs); attached to every gib_port by the bind below.
module gib_port_chk #(
    parameter  string         CONFIG = "datacenter_nvme",
    parameter  gib_pkg::cfg_t CFG    = gib_pkg::cfg_by_name(CONFIG),
    localparam int unsigned   DW     = CFG.port_data_w,
    localparam int unsigned   RS     = CFG.rslots_per_port,
    localparam int unsigned   WS     = CFG.wslots_per_port,
    localparam int unsigned   IDT    = CFG.ids_tracked,
    localparam int unsigned   RS_W   = (RS > 1) ? $clog2(RS) : 1,
    localparam int unsigned   WS_W   = (WS > 1) ? $clog2(WS) : 1,
    localparam int unsigned   RCNT_W = $clog2(RS + 8) + 1,
    localparam int unsigned   WCNT_W = $clog2(WS + 1)
) (
    // Clock and reset
    input logic                                                        clk,
    input logic                                                        rst_n,
    // AXI write address channel
    input logic                                                        s_awvalid,
    input logic                                                        s_awready,
    input logic                 [      gib_pkg::SID_W-1:0]             s_awid,
    input logic                 [     gib_pkg::ADDR_W-1:0]             s_awaddr,
    input logic                 [  gib_pkg::AXI_LEN_W-1:0]             s_awlen,
    input logic                 [ gib_pkg::AXI_SIZE_W-1:0]             s_awsize,
    input logic                 [gib_pkg::AXI_BURST_W-1:0]             s_awburst,
    input logic                                                        s_awlock,
    input logic                 [gib_pkg::AXI_CACHE_W-1:0]             s_awcache,
    input logic                 [ gib_pkg::AXI_PROT_W-1:0]             s_awprot,
    input logic                 [     gib_pkg::USER_W-1:0]             s_awuser,
    input logic                 [ gib_pkg::AXI_ATOP_W-1:0]             s_awatop,
    // AXI write data channel
    input logic                                                        s_wvalid,
    input logic                                                        s_wready,
    input logic                 [                  DW-1:0]             s_wdata,
    input logic                 [                DW/8-1:0]             s_wstrb,
    input logic                                                        s_wlast,
    // AXI write response channel
    input logic                                                        s_bvalid,
    input logic                                                        s_bready,
    input logic                 [      gib_pkg::SID_W-1:0]             s_bid,
    input logic                 [ gib_pkg::AXI_RESP_W-1:0]             s_bresp,
    // AXI read address channel
    input logic                                                        s_arvalid,
    input logic                                                        s_arready,
    input logic                 [      gib_pkg::SID_W-1:0]             s_arid,
    input logic                 [     gib_pkg::ADDR_W-1:0]             s_araddr,
    input logic                 [  gib_pkg::AXI_LEN_W-1:0]             s_arlen,
    input logic                 [ gib_pkg::AXI_SIZE_W-1:0]             s_arsize,
    input logic                 [gib_pkg::AXI_BURST_W-1:0]             s_arburst,
    input logic                                                        s_arlock,
    input logic                 [gib_pkg::AXI_CACHE_W-1:0]             s_arcache,
    input logic                 [ gib_pkg::AXI_PROT_W-1:0]             s_arprot,
    input logic                 [     gib_pkg::USER_W-1:0]             s_aruser,
    // AXI read data channel
    input logic                                                        s_rvalid,
    input logic                                                        s_rready,
    input logic                 [      gib_pkg::SID_W-1:0]             s_rid,
    input logic                 [                  DW-1:0]             s_rdata,
    input logic                 [ gib_pkg::AXI_RESP_W-1:0]             s_rresp,
    input logic                                                        s_rlast,
    // Line requests, returns and write done
    input logic                                                        req_valid,
    input logic                                                        req_ready,
    input gib_pkg::line_req_t                                          req_flit,
    input gib_pkg::line_wdata_t                                        req_wdata,
    input logic                                                        ret_valid,
    input logic                                                        ret_ready,
    input gib_pkg::rd_ret_t                                            ret_flit,
    input logic                                                        done_valid,
    input logic                                                        done_ready,
    input gib_pkg::wr_done_t                                           done_flit,
    // Internal state of the bound port
    input logic                 [                  RS-1:0]             slot_busy,
    input logic                 [                  RS-1:0][       1:0] slot_fill,
    input logic                                                        alloc_fire,
    input logic                 [                RS_W-1:0]             slot_free,
    input logic                 [                  WS-1:0]             wslot_busy,
    input logic                                                        walloc_fire,
    input logic                 [                WS_W-1:0]             wslot_free,
    input logic                 [                 IDT-1:0][RCNT_W-1:0] rd_ent_cnt,
    input logic                 [                 IDT-1:0][WCNT_W-1:0] wr_ent_cnt,
    input logic                 [                     1:0]             req_grant
);

  localparam logic [RCNT_W-1:0] RCNT_MAX = '1;
  localparam logic [WCNT_W-1:0] WCNT_MAX = '1;

  // ---------------------------------------------------------------------------------------
  // AXI handshakes: valid held and payload stable until ready
  // ---------------------------------------------------------------------------------------
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_arvalid && !s_arready |=> s_arvalid && $stable(
      {s_arid, s_araddr, s_arlen, s_arsize, s_arburst, s_arlock, s_arcache, s_arprot, s_aruser}
  ));

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_awvalid && !s_awready |=> s_awvalid && $stable(
      {s_awid, s_awaddr, s_awlen, s_awsize, s_awburst, s_awlock, s_awcache, s_awprot, s_awuser,
       s_awatop}
  ));

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_wvalid && !s_wready |=> s_wvalid && $stable(
      {s_wdata, s_wstrb, s_wlast}
  ));

  a_r_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_rvalid && !s_rready |=> s_rvalid && $stable(
      {s_rid, s_rdata, s_rresp, s_rlast}
  ));

  a_b_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_bvalid && !s_bready |=> s_bvalid && $stable(
      {s_bid, s_bresp}
  ));

  // The beats of one read burst are not interleaved with another ID's beats (the port keeps a
  // burst together; AXI4 would allow interleaving, the cache does not use it).
  logic                      r_in_burst_q;
  logic [gib_pkg::SID_W-1:0] r_burst_id_q;
  logic                      r_interleave_bad_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r_in_burst_q       <= 1'b0;
      r_burst_id_q       <= '0;
      r_interleave_bad_q <= 1'b0;
    end else begin
      r_interleave_bad_q <= s_rvalid && s_rready && r_in_burst_q && (s_rid != r_burst_id_q);
      if (s_rvalid && s_rready) begin
        r_in_burst_q <= !s_rlast;
        r_burst_id_q <= s_rid;
      end
    end
  end

  a_r_no_interleave :
  assert property (@(posedge clk) disable iff (!rst_n) !r_interleave_bad_q);

  a_r_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({s_rvalid, s_bvalid}));

  // ---------------------------------------------------------------------------------------
  // Atomics use their ID on both channels (Ordering): seen from the AXI channels, an atomic is
  // outstanding from its AW handshake until its B and, if it returns data, its RLAST have been
  // taken; no AR or other AW of that ID is taken meanwhile, and an atomic is not taken while a
  // read or write of its ID is outstanding. Counts per ID of the outstanding reads and writes.
  // ---------------------------------------------------------------------------------------
  localparam int unsigned NID = 1 << gib_pkg::SID_W;
  localparam int unsigned OUT_W = 10;

  logic [NID-1:0][OUT_W-1:0] rd_out_q;
  logic [NID-1:0][OUT_W-1:0] wr_out_q;
  logic [NID-1:0]            atom_r_q;
  logic [NID-1:0]            atom_b_q;
  logic                      aw_fire;
  logic                      ar_fire;
  logic                      rlast_fire;
  logic                      b_fire;
  logic                      aw_atomic;
  logic                      aw_rdata;
  logic                      ar_id_bad_q;
  logic                      aw_id_bad_q;
  logic                      atom_id_bad_q;

  assign aw_fire    = s_awvalid && s_awready;
  assign ar_fire    = s_arvalid && s_arready;
  assign rlast_fire = s_rvalid && s_rready && s_rlast;
  assign b_fire     = s_bvalid && s_bready;
  assign aw_atomic  = (s_awatop != '0);
  // AtomicLoad, AtomicSwap, AtomicCompare and the reserved encodings of type 11 return read
  // data (Port, Decision (atomics that return data))
  assign aw_rdata   = s_awatop[5];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_out_q      <= '0;
      wr_out_q      <= '0;
      atom_r_q      <= '0;
      atom_b_q      <= '0;
      ar_id_bad_q   <= 1'b0;
      aw_id_bad_q   <= 1'b0;
      atom_id_bad_q <= 1'b0;
    end else begin
      // An AR taken in the cycle its ID's atomic is taken would be outstanding with it
      ar_id_bad_q <= ar_fire && (atom_r_q[s_arid] || atom_b_q[s_arid] ||
          (aw_fire && aw_atomic && (s_awid == s_arid)));
      aw_id_bad_q <= aw_fire && !aw_atomic && (atom_r_q[s_awid] || atom_b_q[s_awid]);
      atom_id_bad_q <= aw_fire && aw_atomic && (atom_r_q[s_awid] || atom_b_q[s_awid] ||
          (rd_out_q[s_awid] != '0) || (wr_out_q[s_awid] != '0));
      // A response of an ID with an outstanding atomic belongs to that atomic (the rule keeps
      // the atomic the only transaction of its ID).
      if (rlast_fire) begin
        if (atom_r_q[s_rid]) atom_r_q[s_rid] <= 1'b0;
        else if (rd_out_q[s_rid] != '0) rd_out_q[s_rid] <= rd_out_q[s_rid] - 1'b1;
      end
      if (b_fire) begin
        if (atom_b_q[s_bid]) atom_b_q[s_bid] <= 1'b0;
        else if (wr_out_q[s_bid] != '0) wr_out_q[s_bid] <= wr_out_q[s_bid] - 1'b1;
      end
      if (ar_fire) begin
        rd_out_q[s_arid] <= rd_out_q[s_arid] + 1'b1 -
            OUT_W'(rlast_fire && (s_rid == s_arid) && !atom_r_q[s_rid]);
      end
      if (aw_fire && aw_atomic) begin
        atom_b_q[s_awid] <= 1'b1;
        atom_r_q[s_awid] <= aw_rdata;
      end else if (aw_fire) begin
        wr_out_q[s_awid] <= wr_out_q[s_awid] + 1'b1 -
            OUT_W'(b_fire && (s_bid == s_awid) && !atom_b_q[s_bid]);
      end
    end
  end

  // No AR and no other AW of an ID is taken while an atomic of that ID is outstanding
  a_id_ar_not_atomic :
  assert property (@(posedge clk) disable iff (!rst_n) !ar_id_bad_q);

  a_id_aw_not_atomic :
  assert property (@(posedge clk) disable iff (!rst_n) !aw_id_bad_q);

  // An atomic is taken only while its ID has no outstanding read, write or atomic
  a_id_atomic_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) !atom_id_bad_q);

  // ---------------------------------------------------------------------------------------
  // Line request output, returns and write done
  // ---------------------------------------------------------------------------------------
  a_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      req_flit
  ));

  a_req_known :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> !$isunknown(req_flit.op));

  // Write data travels beside the header of a flit with write data and is held with it; the
  // header's write data buffer index is zero before the bank (gib_line_req_if)
  a_req_wdata_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready && gib_pkg::op_has_wdata(
      req_flit.op
  ) |=> $stable(
      req_wdata
  ));

  a_req_wdata_known :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid && gib_pkg::op_has_wdata(
      req_flit.op
  ) |-> !$isunknown(
      req_wdata.strb
  ));

  a_req_wdb_idx_zero :
  assert property (@(posedge clk) disable iff (!rst_n) req_valid |-> (req_flit.wdb_idx == '0));

  a_ret_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ret_ready);

  a_done_ready :
  assert property (@(posedge clk) disable iff (!rst_n) done_ready);

  a_grant_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(req_grant));

  // ---------------------------------------------------------------------------------------
  // Slots and ordering table counters
  // ---------------------------------------------------------------------------------------
  // Each slot condition is captured by a flop at the clock edge (the values before the edge's
  // updates) and asserted on the flop, so the check does not depend on when the tool samples
  // the bound scope's internal registers.
  logic [RS_W-1:0] ret_slot;
  logic            rslot_alloc_bad_q;
  logic            rslot_ret_bad_q;
  logic            wslot_alloc_bad_q;
  logic            wslot_done_bad_q;

  assign ret_slot = ret_flit.rslot[RS_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rslot_alloc_bad_q <= 1'b0;
      rslot_ret_bad_q   <= 1'b0;
      wslot_alloc_bad_q <= 1'b0;
      wslot_done_bad_q  <= 1'b0;
    end else begin
      rslot_alloc_bad_q <= alloc_fire && slot_busy[slot_free];
      rslot_ret_bad_q   <= ret_valid && ((32'(ret_flit.rslot) >= RS) || !slot_busy[ret_slot] ||
          slot_fill[ret_slot][ret_flit.half]);
      wslot_alloc_bad_q <= walloc_fire && wslot_busy[wslot_free];
      wslot_done_bad_q  <= done_valid &&
          ((32'(done_flit.wslot) >= WS) || !wslot_busy[done_flit.wslot[WS_W-1:0]]);
    end
  end

  // An allocation takes a free read slot
  a_rslot_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) !rslot_alloc_bad_q);

  // A return lands in a busy slot, on a half that has not arrived yet
  a_rslot_ret_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !rslot_ret_bad_q);

  // A write slot allocation takes a free slot; a write done frees a busy one
  a_wslot_alloc_free :
  assert property (@(posedge clk) disable iff (!rst_n) !wslot_alloc_bad_q);

  a_wslot_done_busy :
  assert property (@(posedge clk) disable iff (!rst_n) !wslot_done_bad_q);

  // Only the slot fields of the return and write done flits are checked here.
  logic unused_flits;
  assign unused_flits = ^{ret_flit, done_flit};

  for (genvar e = 0; e < IDT; e++) begin : g_ent
    a_rd_cnt_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n) rd_ent_cnt[e] != RCNT_MAX);
    a_wr_cnt_no_wrap :
    assert property (@(posedge clk) disable iff (!rst_n) wr_ent_cnt[e] != WCNT_MAX);
  end

endmodule

bind gib_port gib_port_chk #(
    .CFG(CFG)
) u_gib_port_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .s_awvalid  (s_awvalid),
    .s_awready  (s_awready),
    .s_awid     (s_awid),
    .s_awaddr   (s_awaddr),
    .s_awlen    (s_awlen),
    .s_awsize   (s_awsize),
    .s_awburst  (s_awburst),
    .s_awlock   (s_awlock),
    .s_awcache  (s_awcache),
    .s_awprot   (s_awprot),
    .s_awuser   (s_awuser),
    .s_awatop   (s_awatop),
    .s_wvalid   (s_wvalid),
    .s_wready   (s_wready),
    .s_wdata    (s_wdata),
    .s_wstrb    (s_wstrb),
    .s_wlast    (s_wlast),
    .s_bvalid   (s_bvalid),
    .s_bready   (s_bready),
    .s_bid      (s_bid),
    .s_bresp    (s_bresp),
    .s_arvalid  (s_arvalid),
    .s_arready  (s_arready),
    .s_arid     (s_arid),
    .s_araddr   (s_araddr),
    .s_arlen    (s_arlen),
    .s_arsize   (s_arsize),
    .s_arburst  (s_arburst),
    .s_arlock   (s_arlock),
    .s_arcache  (s_arcache),
    .s_arprot   (s_arprot),
    .s_aruser   (s_aruser),
    .s_rvalid   (s_rvalid),
    .s_rready   (s_rready),
    .s_rid      (s_rid),
    .s_rdata    (s_rdata),
    .s_rresp    (s_rresp),
    .s_rlast    (s_rlast),
    .req_valid  (req_o.valid),
    .req_ready  (req_o.ready),
    .req_flit   (req_o.flit),
    .req_wdata  (req_o.wdata),
    .ret_valid  (rd_ret_i.valid),
    .ret_ready  (rd_ret_i.ready),
    .ret_flit   (rd_ret_i.flit),
    .done_valid (wr_done_i.valid),
    .done_ready (wr_done_i.ready),
    .done_flit  (wr_done_i.flit),
    .slot_busy  (u_rob.slot_busy_q),
    .slot_fill  (u_rob.slot_fill_q),
    .alloc_fire (alloc_fire),
    .slot_free  (slot_free),
    .wslot_busy (u_btrk.ws_busy_q),
    .walloc_fire(walloc_fire),
    .wslot_free (wslot_free),
    .rd_ent_cnt (u_rob.ent_cnt_q),
    .wr_ent_cnt (u_btrk.ent_cnt_q),
    .req_grant  (arb_grant)
);
