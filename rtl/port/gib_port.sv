// gib_port: AXI4 slave port (AXI5 atomics) of the cache: bursts to line requests and back.
//
// Function: AR stage and read splitter (gib_port_ar), read ordering table, reorder buffer and R
//   (gib_port_rob), AW stage (gib_port_aw), W collector (gib_port_wcol), write ordering table
//   and B (gib_port_btrk). Read and write line candidates take turns (round robin) for the one
//   request register behind req_o; a candidate is granted only when its read slot and/or write
//   slot is free, and the slot is allocated in the granting cycle, so a return never waits.
// Latency: AR handshake in cycle 0 -> req_o.valid in cycle 2 (registered); rd_ret_i.valid in
//   cycle k -> s_rvalid in cycle k+1; last write done in cycle k -> s_bvalid in cycle k+2.
// Handshakes: AXI valid/ready on every channel; req_o valid/ready (flit, and wdata beside a
//   flit with write data, held until taken); rd_ret_i and wr_done_i ready high at all times;
//   pwr.hold holds ARREADY and AWREADY low in the cycle it is high; pwr.inflight and pwr.wake
//   from registers.
// Ordering: one line request per line touched (FIXED: per beat; a FIXED exclusive: one), slots
//   allocated in AR and AW order. W before its AW waits (WREADY low). An atomic needs an ID
//   unused on both channels, and an AR or AW with that ID waits until it finishes. Unsupported
//   bursts, illegal atomics: SLVERR, no request (see gib_port_burst_dec, gib_port_aw).
// Coherence (ports below CFG.coh_ports, coh_en set): ACE kinds decoded in the AR and AW stages,
//   tracking table and RACK flits (gib_port_trk), snoop channels AC, CR, CD (gib_port_snp),
//   which share no logic with AR, R, AW, W, B; snp_rsp_o carries snoop responses and RACKs.
module gib_port #(
    parameter  string         CONFIG     = "datacenter_nvme",
    parameter  gib_pkg::cfg_t CFG        = gib_pkg::cfg_by_name(CONFIG),
    parameter  int unsigned   PORT_INDEX = 0,
    localparam int unsigned   DW         = CFG.port_data_w
) (
    // Clock and reset
    input  logic                                           clk,
    input  logic                                           rst_n,
    // AXI write address channel
    input  logic                                           s_awvalid,
    output logic                                           s_awready,
    input  logic                [      gib_pkg::SID_W-1:0] s_awid,
    input  logic                [     gib_pkg::ADDR_W-1:0] s_awaddr,
    input  logic                [  gib_pkg::AXI_LEN_W-1:0] s_awlen,
    input  logic                [ gib_pkg::AXI_SIZE_W-1:0] s_awsize,
    input  logic                [gib_pkg::AXI_BURST_W-1:0] s_awburst,
    input  logic                                           s_awlock,
    input  logic                [gib_pkg::AXI_CACHE_W-1:0] s_awcache,
    input  logic                [ gib_pkg::AXI_PROT_W-1:0] s_awprot,
    input  logic                [     gib_pkg::USER_W-1:0] s_awuser,
    input  logic                [ gib_pkg::AXI_ATOP_W-1:0] s_awatop,
    // AXI write data channel
    input  logic                                           s_wvalid,
    output logic                                           s_wready,
    input  logic                [                  DW-1:0] s_wdata,
    input  logic                [                DW/8-1:0] s_wstrb,
    input  logic                                           s_wlast,
    // AXI write response channel
    output logic                                           s_bvalid,
    input  logic                                           s_bready,
    output logic                [      gib_pkg::SID_W-1:0] s_bid,
    output logic                [ gib_pkg::AXI_RESP_W-1:0] s_bresp,
    // AXI read address channel
    input  logic                                           s_arvalid,
    output logic                                           s_arready,
    input  logic                [      gib_pkg::SID_W-1:0] s_arid,
    input  logic                [     gib_pkg::ADDR_W-1:0] s_araddr,
    input  logic                [  gib_pkg::AXI_LEN_W-1:0] s_arlen,
    input  logic                [ gib_pkg::AXI_SIZE_W-1:0] s_arsize,
    input  logic                [gib_pkg::AXI_BURST_W-1:0] s_arburst,
    input  logic                                           s_arlock,
    input  logic                [gib_pkg::AXI_CACHE_W-1:0] s_arcache,
    input  logic                [ gib_pkg::AXI_PROT_W-1:0] s_arprot,
    input  logic                [     gib_pkg::USER_W-1:0] s_aruser,
    // AXI read data channel
    output logic                                           s_rvalid,
    input  logic                                           s_rready,
    output logic                [      gib_pkg::SID_W-1:0] s_rid,
    output logic                [                  DW-1:0] s_rdata,
    output logic                [ gib_pkg::AXI_RESP_W-1:0] s_rresp,
    output logic                                           s_rlast,
    // ACE extras of the AR, AW and R channels (coherent ports; others ignore or drive 0)
    input  logic                [  gib_pkg::ARSNOOP_W-1:0] s_arsnoop,
    input  logic                [   gib_pkg::DOMAIN_W-1:0] s_ardomain,
    input  logic                [      gib_pkg::BAR_W-1:0] s_arbar,
    input  logic                [  gib_pkg::AWSNOOP_W-1:0] s_awsnoop,
    input  logic                [   gib_pkg::DOMAIN_W-1:0] s_awdomain,
    input  logic                [      gib_pkg::BAR_W-1:0] s_awbar,
    output logic                [gib_pkg::RRESP_COH_W-1:0] s_rresp_coh,
    input  logic                                           s_rack,
    input  logic                                           s_wack,
    // ACE snoop address channel
    output logic                                           s_acvalid,
    input  logic                                           s_acready,
    output logic                [     gib_pkg::ADDR_W-1:0] s_acaddr,
    output logic                [  gib_pkg::ACSNOOP_W-1:0] s_acsnoop,
    output logic                [ gib_pkg::AXI_PROT_W-1:0] s_acprot,
    // ACE snoop response channel
    input  logic                                           s_crvalid,
    output logic                                           s_crready,
    input  logic                [   gib_pkg::CRRESP_W-1:0] s_crresp,
    // ACE snoop data channel
    input  logic                                           s_cdvalid,
    output logic                                           s_cdready,
    input  logic                [                  DW-1:0] s_cddata,
    input  logic                [               DW/64-1:0] s_cdpoison,
    input  logic                                           s_cdlast,
    // Snoop requests from the snoop crossbar, snoop responses and RACKs to it
           gib_snp_req_if.dst                              snp_req_i,
           gib_snp_rsp_if.src                              snp_rsp_o,
    // SNP_CTRL.EN of this port (registered configuration)
    input  logic                                           coh_en,
    // Line requests to the request crossbar
           gib_line_req_if.src                             req_o,
    // Read returns and write done from the response crossbar
           gib_rd_ret_if.dst                               rd_ret_i,
           gib_wr_done_if.dst                              wr_done_i,
    // Power: hold, busy, early wake
           gib_pwr_port_if.port                            pwr
);

  import gib_pkg::*;
  import gib_port_pkg::*;

  localparam int unsigned RSLOT_IDX_W = (CFG.rslots_per_port > 1) ? $clog2(CFG.rslots_per_port) : 1;
  localparam int unsigned WSLOT_IDX_W = (CFG.wslots_per_port > 1) ? $clog2(CFG.wslots_per_port) : 1;

  generate
    if (!cfg_check(CFG)) begin : g_cfg_bad
      $error("gib_port: illegal configuration");
    end
    if (PORT_INDEX >= CFG.num_ports) begin : g_port_bad
      $error("gib_port: PORT_INDEX %0d outside the configuration's ports", PORT_INDEX);
    end
    if (CFG.ids_tracked > MAX_IDS) begin : g_ids_bad
      $error("gib_port: ids_tracked above %0d", MAX_IDS);
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Read side
  // ---------------------------------------------------------------------------------------
  logic       [      SID_W-1:0] ar_claim_id;
  logic                         ar_claim_ok;
  logic       [      ENT_W-1:0] ar_claim_ent;
  logic                         ar_claim_fire;
  logic                         rd_cand_valid;
  logic                         rd_cand_noflit;
  line_req_t                    rd_cand_flit;
  slot_meta_t                   rd_cand_meta;
  logic       [      ENT_W-1:0] rd_cand_ent;
  logic                         rd_cand_take;
  logic                         ar_busy;
  logic       [  MAX_BANKS-1:0] ar_wake;
  logic                         at_offer;
  logic                         at_offer_rd;
  logic                         at_id_busy;
  logic                         at_id_atom;
  logic                         at_free;
  logic                         ar_id_atom;
  logic       [      ENT_W-1:0] at_claim_ent;
  logic                         at_claim_fire;
  logic                         slot_avail;
  logic                         slot_avail2;
  logic       [RSLOT_IDX_W-1:0] slot_free;
  logic                         alloc_fire;
  logic       [      ENT_W-1:0] alloc_ent;
  slot_meta_t                   alloc_meta;
  logic       [            1:0] alloc_halves;
  logic                         rob_busy;
  logic                         coh_on;
  logic                         nc_on;
  logic                         ar_id_hit;
  logic                         trk_free;
  logic       [  TRK_IDX_W-1:0] trk_free_idx;
  logic                         trk_any;
  logic                         multi_any;
  logic                         trk_alloc;
  logic       [LINE_ADDR_W-1:0] trk_line;
  logic                         multi_inc;
  logic                         ar_cviol;
  logic                         aw_cviol;
  logic                         rdone_valid;
  logic                         rdone_multi;
  logic                         rdone_trk;
  logic       [  TRK_IDX_W-1:0] rdone_trk_idx;
  logic                         start_ok;
  logic       [    MAX_TRK-1:0] trk_valid;  // tracking table entries (bound checker)
  logic       [ RACK_CNT_W-1:0] rack_wait;  // reads waiting for RACK (bound checker)

  // Coherence mode: a coherent port decodes the ACE fields while its enable is set; a port
  // that is not coherent gives its requests the channel's kind while coh_en (the OR of the
  // enables of every port) is set. With the enable clear every request is COH_NONE.
  assign coh_on = (PORT_INDEX < CFG.coh_ports) && coh_en;
  assign nc_on  = (PORT_INDEX >= CFG.coh_ports) && coh_en;

  gib_port_ar #(
      .CFG       (CFG),
      .PORT_INDEX(PORT_INDEX)
  ) u_ar (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_arvalid   (s_arvalid),
      .s_arready   (s_arready),
      .s_arid      (s_arid),
      .s_araddr    (s_araddr),
      .s_arlen     (s_arlen),
      .s_arsize    (s_arsize),
      .s_arburst   (s_arburst),
      .s_arlock    (s_arlock),
      .s_arcache   (s_arcache),
      .s_aruser    (s_aruser),
      .s_arsnoop   (s_arsnoop),
      .s_ardomain  (s_ardomain),
      .s_arbar     (s_arbar),
      .coh_on      (coh_on),
      .nc_on       (nc_on),
      .id_busy     (ar_id_hit),
      .trk_free    (trk_free),
      .trk_free_idx(trk_free_idx),
      .trk_any     (trk_any),
      .multi_any   (multi_any),
      .trk_alloc   (trk_alloc),
      .trk_line    (trk_line),
      .multi_inc   (multi_inc),
      .cviol       (ar_cviol),
      .hold        (pwr.hold),
      .claim_id    (ar_claim_id),
      .claim_ok    (ar_claim_ok),
      .claim_ent   (ar_claim_ent),
      .claim_fire  (ar_claim_fire),
      .cand_valid  (rd_cand_valid),
      .cand_noflit (rd_cand_noflit),
      .cand_flit   (rd_cand_flit),
      .cand_meta   (rd_cand_meta),
      .cand_ent    (rd_cand_ent),
      .cand_take   (rd_cand_take),
      .busy        (ar_busy),
      .wake        (ar_wake)
  );

  gib_port_rob #(
      .CFG(CFG)
  ) u_rob (
      .clk          (clk),
      .rst_n        (rst_n),
      .ar_claim_id  (ar_claim_id),
      .ar_claim_ok  (ar_claim_ok),
      .ar_id_hit    (ar_id_hit),
      .ar_claim_ent (ar_claim_ent),
      .ar_claim_fire(ar_claim_fire),
      .ar_id_atom   (ar_id_atom),
      .at_offer     (at_offer),
      .at_offer_rd  (at_offer_rd),
      .at_claim_id  (s_awid),
      .at_id_busy   (at_id_busy),
      .at_id_atom   (at_id_atom),
      .at_free      (at_free),
      .at_claim_ent (at_claim_ent),
      .at_claim_fire(at_claim_fire),
      .slot_avail   (slot_avail),
      .slot_free    (slot_free),
      .slot_avail2  (slot_avail2),
      .alloc_fire   (alloc_fire),
      .alloc_ent    (alloc_ent),
      .alloc_meta   (alloc_meta),
      .alloc_halves (alloc_halves),
      .rd_ret_i     (rd_ret_i),
      .s_rvalid     (s_rvalid),
      .s_rready     (s_rready),
      .s_rid        (s_rid),
      .s_rdata      (s_rdata),
      .s_rresp      (s_rresp),
      .s_rlast      (s_rlast),
      .s_rresp_coh  (s_rresp_coh),
      .rdone_valid  (rdone_valid),
      .rdone_multi  (rdone_multi),
      .rdone_trk    (rdone_trk),
      .rdone_trk_idx(rdone_trk_idx),
      .start_ok     (start_ok),
      .busy         (rob_busy)
  );

  // ---------------------------------------------------------------------------------------
  // Write side
  // ---------------------------------------------------------------------------------------
  logic                          wclaim_atomic;
  logic                          wclaim_ok;
  logic        [    WSLOT_W-1:0] wclaim_wt;
  logic                          wclaim_fire;
  axi_resp_e                     wclaim_resp;
  logic                          desc_valid;
  wr_desc_t                      desc;
  logic                          desc_pop;
  logic                          aw_busy;
  logic        [  MAX_BANKS-1:0] aw_wake;
  logic                          wline_fire;
  logic                          wlast_fire;
  logic        [    WSLOT_W-1:0] wlast_wt;
  logic                          wr_cand_valid;
  logic                          wr_cand_noflit;
  line_req_t                     wr_cand_flit;
  line_wdata_t                   wr_cand_wdata;
  logic                          wr_cand_rdata;
  slot_meta_t                    wr_cand_rmeta;
  logic        [      ENT_W-1:0] wr_cand_rd_ent;
  logic        [    WSLOT_W-1:0] wr_cand_wt;
  logic                          wr_cand_take;
  logic                          wcol_busy;
  logic        [  MAX_BANKS-1:0] wcol_wake;
  logic                          wslot_avail;
  logic        [WSLOT_IDX_W-1:0] wslot_free;
  logic                          walloc_fire;
  logic                          btrk_busy;

  gib_port_aw #(
      .CFG       (CFG),
      .PORT_INDEX(PORT_INDEX)
  ) u_aw (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_awvalid      (s_awvalid),
      .s_awready      (s_awready),
      .s_awid         (s_awid),
      .s_awaddr       (s_awaddr),
      .s_awlen        (s_awlen),
      .s_awsize       (s_awsize),
      .s_awburst      (s_awburst),
      .s_awlock       (s_awlock),
      .s_awuser       (s_awuser),
      .s_awatop       (s_awatop),
      .s_awsnoop      (s_awsnoop),
      .s_awdomain     (s_awdomain),
      .s_awbar        (s_awbar),
      .coh_on         (coh_on),
      .nc_on          (nc_on),
      .cviol          (aw_cviol),
      .hold           (pwr.hold),
      .wclaim_atomic  (wclaim_atomic),
      .wclaim_ok      (wclaim_ok),
      .wclaim_wt      (wclaim_wt),
      .wclaim_fire    (wclaim_fire),
      .wclaim_resp    (wclaim_resp),
      .rclaim_offer   (at_offer),
      .rclaim_offer_rd(at_offer_rd),
      .rclaim_busy    (at_id_busy),
      .rclaim_atom    (at_id_atom),
      .rclaim_free    (at_free),
      .rclaim_ent     (at_claim_ent),
      .rclaim_fire    (at_claim_fire),
      .desc_valid     (desc_valid),
      .desc           (desc),
      .desc_pop       (desc_pop),
      .busy           (aw_busy),
      .wake           (aw_wake)
  );

  gib_port_wcol #(
      .CFG       (CFG),
      .PORT_INDEX(PORT_INDEX)
  ) u_wcol (
      .clk        (clk),
      .rst_n      (rst_n),
      .desc_valid (desc_valid),
      .desc       (desc),
      .desc_pop   (desc_pop),
      .s_wvalid   (s_wvalid),
      .s_wready   (s_wready),
      .s_wdata    (s_wdata),
      .s_wstrb    (s_wstrb),
      .wline_fire (wline_fire),
      .wlast_fire (wlast_fire),
      .wlast_wt   (wlast_wt),
      .cand_valid (wr_cand_valid),
      .cand_noflit(wr_cand_noflit),
      .cand_flit  (wr_cand_flit),
      .cand_wdata (wr_cand_wdata),
      .cand_rdata (wr_cand_rdata),
      .cand_rmeta (wr_cand_rmeta),
      .cand_rd_ent(wr_cand_rd_ent),
      .cand_wt    (wr_cand_wt),
      .cand_take  (wr_cand_take),
      .busy       (wcol_busy),
      .wake       (wcol_wake)
  );

  gib_port_btrk #(
      .CFG(CFG)
  ) u_btrk (
      .clk         (clk),
      .rst_n       (rst_n),
      .claim_id    (s_awid),
      .claim_atomic(wclaim_atomic),
      .claim_ok    (wclaim_ok),
      .claim_wt    (wclaim_wt),
      .claim_fire  (wclaim_fire),
      .claim_resp  (wclaim_resp),
      .ar_id       (ar_claim_id),
      .ar_id_atom  (ar_id_atom),
      .wline_fire  (wline_fire),
      .wlast_fire  (wlast_fire),
      .wlast_wt    (wlast_wt),
      .wslot_avail (wslot_avail),
      .wslot_free  (wslot_free),
      .walloc_fire (walloc_fire),
      .walloc_wt   (wr_cand_wt),
      .wr_done_i   (wr_done_i),
      .s_bvalid    (s_bvalid),
      .s_bready    (s_bready),
      .s_bid       (s_bid),
      .s_bresp     (s_bresp),
      .busy        (btrk_busy)
  );

  // ---------------------------------------------------------------------------------------
  // Request arbitration and the request register
  // ---------------------------------------------------------------------------------------
  // A candidate is eligible when everything it takes in the granting cycle is free: the
  // request register (unless it carries no flit), a read slot (reads, atomics with read data,
  // error answers) and a write slot (write flits).
  // Deadlock hazard: while R is inside a burst whose next line has no slot yet, only that
  // burst's own drained slots can free (R may not leave the burst), and the read splitter is
  // working on that very burst. A write-side candidate taking a read slot (atomic with read
  // data, or an illegal one answered SLVERR) therefore needs two free slots, so it can never
  // take the last one and the splitter always gets a slot for the burst R is waiting on.
  logic              req_valid_q;
  line_req_t         req_flit_q;
  line_wdata_t       req_wdata_q;
  logic              req_wdata_load;
  logic              req_space;
  logic              rd_elig;
  logic              wr_elig;
  logic        [1:0] arb_req;
  logic        [1:0] arb_grant;
  logic              arb_idx;
  logic              arb_valid;
  logic              arb_fire;
  logic              req_load;
  line_req_t         req_next;

  assign req_space = !req_valid_q || req_o.ready;
  assign rd_elig = rd_cand_valid && slot_avail && (rd_cand_noflit || req_space);
  assign wr_elig   = wr_cand_valid && (wr_cand_noflit ? slot_avail2 :
      (req_space && wslot_avail && (!wr_cand_rdata || slot_avail2)));
  assign arb_req = {wr_elig, rd_elig};
  assign arb_fire = arb_valid;

  gib_rr_arbiter #(
      .N(2)
  ) u_req_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (arb_req),
      .advance    (arb_fire),
      .grant      (arb_grant),
      .grant_idx  (arb_idx),
      .grant_valid(arb_valid)
  );

  assign rd_cand_take = arb_grant[0];
  assign wr_cand_take = arb_grant[1];

  // Read slot allocation: the granted read line, error answer or atomic with read data
  assign alloc_fire = rd_cand_take || (wr_cand_take && (wr_cand_noflit || wr_cand_rdata));
  assign alloc_ent = rd_cand_take ? rd_cand_ent : wr_cand_rd_ent;
  assign alloc_meta = rd_cand_take ? rd_cand_meta : wr_cand_rmeta;
  // The bank returns the halves of the line that the flit's byte range touches
  assign alloc_halves = rd_cand_take ? rd_ret_halves(
      rd_cand_flit.byte_first, rd_cand_flit.byte_last
  ) : rd_ret_halves(
      wr_cand_flit.byte_first, wr_cand_flit.byte_last
  );
  assign walloc_fire = wr_cand_take && !wr_cand_noflit;

  always_comb begin
    req_load       = 1'b0;
    req_next       = rd_cand_flit;
    req_next.rslot = RSLOT_W'(slot_free);
    if (rd_cand_take) begin
      req_load = !rd_cand_noflit;
    end else if (wr_cand_take) begin
      req_load       = !wr_cand_noflit;
      req_next       = wr_cand_flit;
      req_next.wslot = WSLOT_W'(wslot_free);
      req_next.rslot = wr_cand_rdata ? RSLOT_W'(slot_free) : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid_q <= 1'b0;
    end else if (req_load) begin
      req_valid_q <= 1'b1;
    end else if (req_o.ready) begin
      req_valid_q <= 1'b0;
    end
  end

  // Write data and strobes are loaded with a write, exclusive write or atomic flit only; for
  // other flits wdata is don't-care (gib_line_req_if).
  assign req_wdata_load = wr_cand_take && !wr_cand_noflit;

  always_ff @(posedge clk) begin
    if (req_load) req_flit_q <= req_next;
  end

  always_ff @(posedge clk) begin
    if (req_wdata_load) req_wdata_q <= wr_cand_wdata;
  end

  assign req_o.valid = req_valid_q;
  assign req_o.flit  = req_flit_q;
  assign req_o.wdata = req_wdata_q;

  // ---------------------------------------------------------------------------------------
  // Power: busy, inflight and early wake
  // ---------------------------------------------------------------------------------------
  logic [MAX_BANKS-1:0] req_wake;
  logic                 inflight;

  always_comb begin
    req_wake = '0;
    if (req_valid_q) req_wake[bank_of(CFG, req_flit_q.line_addr)] = 1'b1;
  end

  // AxPROT is not used (no security partitioning), WLAST is implied by AWLEN, AWCACHE is not
  // carried (see the W collector).
  logic unused_inputs;
  assign unused_inputs = ^{s_awcache, s_awprot, s_arprot, s_wlast, arb_idx};

  // Every inflight term is a register output (FIFO occupancy, ordering table entries, slots,
  // candidate and request registers, B register): no path from the AXI inputs. An AR or AW
  // taken at an edge has its FIFO entry and ordering table entry from that edge, so inflight is
  // high from the cycle after the handshake; the ordering table entry is freed by the last R
  // beat or the B handshake.
  assign inflight      = ar_busy || rob_busy || aw_busy || wcol_busy || btrk_busy || req_valid_q;
  assign pwr.inflight  = inflight;
  assign pwr.wake      = ar_wake | aw_wake | wcol_wake | req_wake;
  assign pwr.busy      = s_arvalid || s_awvalid || inflight;

  // ---------------------------------------------------------------------------------------
  // Coherence: tracking table and RACK, snoop channels (coherent ports only)
  // ---------------------------------------------------------------------------------------
  // The snoop channels and the RACK path share no logic with AR, R, AW, W and B: a snoop is
  // answered without waiting for any of the port's own transactions.
  generate
    if (PORT_INDEX < CFG.coh_ports) begin : g_coh
      logic     rack_valid;
      snp_rsp_t rack_flit;
      logic     rack_take;

      gib_port_trk #(
          .CFG       (CFG),
          .PORT_INDEX(PORT_INDEX)
      ) u_trk (
          .clk          (clk),
          .rst_n        (rst_n),
          .coh_on       (coh_on),
          .alloc        (trk_alloc),
          .alloc_line   (trk_line),
          .free         (trk_free),
          .free_idx     (trk_free_idx),
          .any          (trk_any),
          .entries      (trk_valid),
          .multi_inc    (multi_inc),
          .multi_any    (multi_any),
          .rdone_valid  (rdone_valid),
          .rdone_multi  (rdone_multi),
          .rdone_trk    (rdone_trk),
          .rdone_trk_idx(rdone_trk_idx),
          .start_ok     (start_ok),
          .rack_wait    (rack_wait),
          .s_rack       (s_rack),
          .rack_valid   (rack_valid),
          .rack_flit    (rack_flit),
          .rack_take    (rack_take)
      );

      gib_port_snp #(
          .CFG       (CFG),
          .PORT_INDEX(PORT_INDEX)
      ) u_snp (
          .clk       (clk),
          .rst_n     (rst_n),
          .snp_req_i (snp_req_i),
          .s_acvalid (s_acvalid),
          .s_acready (s_acready),
          .s_acaddr  (s_acaddr),
          .s_acsnoop (s_acsnoop),
          .s_acprot  (s_acprot),
          .s_crvalid (s_crvalid),
          .s_crready (s_crready),
          .s_crresp  (s_crresp),
          .s_cdvalid (s_cdvalid),
          .s_cdready (s_cdready),
          .s_cddata  (s_cddata),
          .s_cdpoison(s_cdpoison),
          .s_cdlast  (s_cdlast),
          .rack_valid(rack_valid),
          .rack_flit (rack_flit),
          .rack_take (rack_take),
          .snp_rsp_o (snp_rsp_o)
      );

      // WACK needs no action: the port keeps no state for it (checked by gib_port_coh_chk)
      logic unused_coh;
      assign unused_coh = ^{s_wack, ar_cviol, aw_cviol, trk_valid, rack_wait};
    end else begin : g_nc
      // The tracking table's and the completion queue's occupancies are read only by the
      // bound checker of a coherent port
      logic unused_nc;
      assign unused_nc       = ^{trk_valid, rack_wait};
      // Not coherent: ACE inputs ignored, outputs zero, no snoop is ever routed here
      assign trk_free        = 1'b0;
      assign trk_free_idx    = '0;
      assign trk_any         = 1'b0;
      assign trk_valid       = '0;
      assign rack_wait       = '0;
      assign multi_any       = 1'b0;
      assign start_ok        = 1'b1;
      assign s_acvalid       = 1'b0;
      assign s_acaddr        = '0;
      assign s_acsnoop       = '0;
      assign s_acprot        = '0;
      assign s_crready       = 1'b0;
      assign s_cdready       = 1'b0;
      assign snp_req_i.ready = 1'b0;
      assign snp_rsp_o.valid = 1'b0;
      assign snp_rsp_o.flit  = '0;
      assign snp_rsp_o.data  = '0;

      logic unused_coh;
      assign unused_coh = ^{s_arsnoop, s_ardomain, s_arbar, s_awsnoop, s_awdomain, s_awbar,
                            s_rack, s_wack, s_acready, s_crvalid, s_crresp, s_cdvalid, s_cddata,
                            s_cdpoison, s_cdlast, snp_req_i.valid, snp_req_i.flit,
                            snp_rsp_o.ready, trk_alloc, trk_line, multi_inc, rdone_valid,
                            rdone_multi, rdone_trk, rdone_trk_idx, ar_cviol, aw_cviol};
    end
  endgenerate

endmodule
