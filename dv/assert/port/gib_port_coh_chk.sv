// gib_port_coh_chk: bound checker of the coherence side of a slave port (ACE subset).
//
// Function: from the port's pins (and its coherence enable) only, independent of its decode:
//   AC (the port's obligation) and CR, CD (the master's) hold VALID with a stable payload until
//   READY; a CR never comes without an AC it answers; CD beats only after a CR with
//   DataTransfer, a whole line of them, CDLAST on the last; snp_rsp_o and snp_req_i hold
//   valid with a stable flit (and data) until ready; one WACK at most per B taken, one RACK at
//   most per read completed (RLAST of an AR taken; an atomic's R data takes no RACK) while a
//   tracking read is outstanding, and the completion queue holds exactly the reads completed
//   and not yet acknowledged (an atomic's ID has no read outstanding beside it). Snoop filter
//   chapter, Deadlock freedom: a tracking read (ReadShared, ReadClean, ReadNotSharedDirty,
//   ReadUnique, CleanUnique, MakeUnique in a shareable domain) is accepted only while no read
//   of its ID is outstanding, no read spanning more than one line is outstanding and fewer
//   than T tracking reads wait for their RACK flit; a read spanning more than one line only
//   while no tracking read is outstanding. The tracking table's occupancy equals the tracking
//   reads accepted and not yet released. Transaction constraints: a coherent-port request that
//   breaks them is flagged (+ace_illegal_ok turns this check off for a test that does).
// Latency, handshakes: observes only; attached to every coherent gib_port by the bind below.
module gib_port_coh_chk #(
    parameter  string         CONFIG     = "datacenter_nvme",
    parameter  gib_pkg::cfg_t CFG        = gib_pkg::cfg_by_name(CONFIG),
    parameter  int unsigned   PORT_INDEX = 0,
    localparam int unsigned   DW         = CFG.port_data_w,
    localparam int unsigned   RACK_W     = gib_port_pkg::RACK_CNT_W
) (
    // Clock and reset
    input logic                                          clk,
    input logic                                          rst_n,
    // Coherence enabled on this coherent port
    input logic                                          coh_on,
    // AXI read address channel and its ACE extras
    input logic                                          s_arvalid,
    input logic                                          s_arready,
    input logic              [       gib_pkg::SID_W-1:0] s_arid,
    input logic              [      gib_pkg::ADDR_W-1:0] s_araddr,
    input logic              [   gib_pkg::AXI_LEN_W-1:0] s_arlen,
    input logic              [  gib_pkg::AXI_SIZE_W-1:0] s_arsize,
    input logic              [ gib_pkg::AXI_BURST_W-1:0] s_arburst,
    input logic              [   gib_pkg::ARSNOOP_W-1:0] s_arsnoop,
    input logic              [    gib_pkg::DOMAIN_W-1:0] s_ardomain,
    input logic              [       gib_pkg::BAR_W-1:0] s_arbar,
    // AXI write address channel (atomics with read data use R)
    input logic                                          s_awvalid,
    input logic                                          s_awready,
    input logic              [       gib_pkg::SID_W-1:0] s_awid,
    input logic              [  gib_pkg::AXI_ATOP_W-1:0] s_awatop,
    // R and B handshakes
    input logic                                          s_rvalid,
    input logic                                          s_rready,
    input logic              [       gib_pkg::SID_W-1:0] s_rid,
    input logic                                          s_rlast,
    input logic                                          s_bvalid,
    input logic                                          s_bready,
    // ACE acknowledges
    input logic                                          s_rack,
    input logic                                          s_wack,
    // Snoop channels
    input logic                                          s_acvalid,
    input logic                                          s_acready,
    input logic              [      gib_pkg::ADDR_W-1:0] s_acaddr,
    input logic              [   gib_pkg::ACSNOOP_W-1:0] s_acsnoop,
    input logic              [  gib_pkg::AXI_PROT_W-1:0] s_acprot,
    input logic                                          s_crvalid,
    input logic                                          s_crready,
    input logic              [    gib_pkg::CRRESP_W-1:0] s_crresp,
    input logic                                          s_cdvalid,
    input logic                                          s_cdready,
    input logic              [                   DW-1:0] s_cddata,
    input logic              [                DW/64-1:0] s_cdpoison,
    input logic                                          s_cdlast,
    // Snoop requests in, responses and RACKs out
    input logic                                          req_valid,
    input logic                                          req_ready,
    input gib_pkg::snp_req_t                             req_flit,
    input logic                                          rsp_valid,
    input logic                                          rsp_ready,
    input gib_pkg::snp_rsp_t                             rsp_flit,
    input logic              [   gib_pkg::LINE_BITS-1:0] rsp_data,
    // Tracking table and completion queue occupancies, the port's constraint decode
    input logic              [gib_port_pkg::MAX_TRK-1:0] trk_valid,
    input logic              [               RACK_W-1:0] rack_wait,
    input logic                                          ar_cviol,
    input logic                                          aw_cviol
);
  import gib_pkg::*;

  localparam int unsigned T = CFG.snp_trk_per_port;
  localparam int unsigned BPL = LINE_BITS / DW;
  localparam int unsigned NID = 1 << SID_W;

  localparam bit COH = (PORT_INDEX < CFG.coh_ports);

  logic illegal_ok;
  initial illegal_ok = $test$plusargs("ace_illegal_ok");

  // ---------------------------------------------------------------------------------------
  // Handshake stability
  // ---------------------------------------------------------------------------------------
  localparam int unsigned AC_W = ADDR_W + ACSNOOP_W + AXI_PROT_W;
  localparam int unsigned CD_W = DW + DW / 64 + 1;
  localparam int unsigned RSP_W = $bits(snp_rsp_t) + LINE_BITS;

  logic                        ac_wait_q;
  logic                        cr_wait_q;
  logic                        cd_wait_q;
  logic                        req_wait_q;
  logic                        rsp_wait_q;
  logic [            AC_W-1:0] ac_q;
  logic [        CRRESP_W-1:0] cr_q;
  logic [            CD_W-1:0] cd_q;
  logic [$bits(snp_req_t)-1:0] req_q;
  logic [           RSP_W-1:0] rsp_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ac_wait_q  <= 1'b0;
      cr_wait_q  <= 1'b0;
      cd_wait_q  <= 1'b0;
      req_wait_q <= 1'b0;
      rsp_wait_q <= 1'b0;
    end else begin
      ac_wait_q  <= s_acvalid && !s_acready;
      cr_wait_q  <= s_crvalid && !s_crready;
      cd_wait_q  <= s_cdvalid && !s_cdready;
      req_wait_q <= req_valid && !req_ready;
      rsp_wait_q <= rsp_valid && !rsp_ready;
    end
    ac_q  <= {s_acaddr, s_acsnoop, s_acprot};
    cr_q  <= s_crresp;
    cd_q  <= {s_cddata, s_cdpoison, s_cdlast};
    req_q <= req_flit;
    rsp_q <= {rsp_flit, rsp_data};
  end

  a_ac_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      ac_wait_q |-> s_acvalid && ({s_acaddr, s_acsnoop, s_acprot} == ac_q));
  a_cr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cr_wait_q |-> s_crvalid && (s_crresp == cr_q));
  a_cd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      cd_wait_q |-> s_cdvalid && ({s_cddata, s_cdpoison, s_cdlast} == cd_q));
  a_snp_req_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_wait_q |-> req_valid && (req_flit == req_q));
  a_snp_rsp_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      rsp_wait_q |-> rsp_valid && ({rsp_flit, rsp_data} == rsp_q));

  // ---------------------------------------------------------------------------------------
  // AC / CR / CD counts
  // ---------------------------------------------------------------------------------------
  logic        ac_fire;
  logic        cr_fire;
  logic        cd_fire;
  int unsigned ac_open_q;  // ACs without their CR
  logic        cd_allowed_q;  // a CR with DataTransfer waits for its CD beats
  int unsigned cd_beat_q;
  logic        cr_bad;
  logic        cd_bad;
  logic        cdlast_bad;

  assign ac_fire    = s_acvalid && s_acready;
  assign cr_fire    = s_crvalid && s_crready;
  assign cd_fire    = s_cdvalid && s_cdready;
  assign cr_bad     = cr_fire && (ac_open_q == 0) && !ac_fire;
  assign cd_bad     = cd_fire && !cd_allowed_q;
  assign cdlast_bad = cd_fire && cd_allowed_q && (s_cdlast != (cd_beat_q == BPL - 1));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ac_open_q    <= 0;
      cd_allowed_q <= 1'b0;
      cd_beat_q    <= 0;
    end else begin
      ac_open_q <= ac_open_q + 32'(ac_fire) - 32'(cr_fire && !cr_bad);
      if (cd_fire) begin
        cd_beat_q <= cd_beat_q + 1;
        if (s_cdlast) begin
          cd_allowed_q <= 1'b0;
          cd_beat_q    <= 0;
        end
      end
      if (cr_fire && s_crresp[CR_DATA_TRANSFER]) cd_allowed_q <= 1'b1;
    end
  end

  // CR count never exceeds AC count
  a_cr_after_ac :
  assert property (@(posedge clk) disable iff (!rst_n) !cr_bad);
  // CD beats only after a CR with DataTransfer, one line of them, CDLAST on the last
  a_cd_after_cr :
  assert property (@(posedge clk) disable iff (!rst_n) !cd_bad);
  a_cd_last :
  assert property (@(posedge clk) disable iff (!rst_n) !cdlast_bad);
  // ACSNOOP is one of the two snoops the cache sends, ACADDR line aligned, ACPROT 0
  a_ac_payload :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_acvalid |-> ((s_acsnoop == ACSNOOP_READ_CLEAN) || (s_acsnoop == ACSNOOP_CLEAN_INVALID)) &&
      (s_acaddr[LINE_OFF_W-1:0] == '0) && (s_acprot == '0));

  // ---------------------------------------------------------------------------------------
  // WACK and RACK counts
  // ---------------------------------------------------------------------------------------
  logic b_fire;
  logic rlast_fire;
  logic rd_done;  // the RLAST of a read (AR), not of an atomic, taken
  logic [NID-1:0] atom_open_q;  // per ID: an atomic with R data accepted, its RLAST not taken
  int unsigned b_open_q;  // B taken, WACK not yet seen
  int unsigned r_open_q;  // reads completed, RACK not yet seen

  assign b_fire     = s_bvalid && s_bready;
  assign rlast_fire = s_rvalid && s_rready && s_rlast;
  // An atomic's ID carries nothing else on R while it is outstanding (asserted below), so the
  // RLAST of an ID with an open atomic is the atomic's
  assign rd_done    = rlast_fire && !atom_open_q[s_rid];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      b_open_q <= 0;
      r_open_q <= 0;
    end else if (coh_on) begin
      b_open_q <= b_open_q + 32'(b_fire) - 32'(s_wack && (b_open_q != 0));
      r_open_q <= r_open_q + 32'(rd_done) - 32'(s_rack && (r_open_q != 0));
    end
  end

  // One WACK per B, after its handshake (ACE: in the next cycle at the earliest). RACK: a
  // master without an L1 may tie it high (Integration, coherent ports), which the port absorbs
  // (a RACK with no completed read waiting does nothing), so an excess RACK is not an error
  // here; while a tracking read waits for its RACK the RACKs must match the reads exactly.
  a_wack_per_b :
  assert property (@(posedge clk) disable iff (!rst_n) (coh_on && s_wack) |-> (b_open_q != 0));
  a_rack_per_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      (coh_on && s_rack && (trk_q != 0)) |-> (r_open_q != 0));
  // Completion queue: every read completed and not yet acknowledged, nothing else (an atomic
  // takes no room). The port pops it as r_open_q counts down, so the two stay equal.
  a_rack_queue :
  assert property (@(posedge clk) disable iff (!rst_n) !COH || (32'(rack_wait) == r_open_q));

  // ---------------------------------------------------------------------------------------
  // Tracking read acceptance (from the pins)
  // ---------------------------------------------------------------------------------------
  logic        [   NID-1:0][15:0] id_open_q;  // reads outstanding per ID (AR or atomic to RLAST)
  int unsigned                    multi_q;  // reads spanning more than one line outstanding
  int unsigned                    trk_q;  // tracking reads accepted, RACK flit not yet sent
  logic                           ar_fire;
  logic                           aw_rd_fire;
  logic                           ar_trk;
  logic                           ar_multi;
  logic                           rack_out;
  logic        [      15:0]       ar_bytes;
  logic        [ADDR_W-1:0]       ar_end;
  logic                           ar_legal;

  // A burst the port answers SLVERR anyway (AXI: a beat wider than the bus, a WRAP length
  // other than 2, 4, 8, 16 or an unaligned WRAP start) is no tracking read
  assign ar_legal = (s_arsize <= AXI_SIZE_W'($clog2(
      DW / 8
  ))) && (s_arburst != BURST_RSVD) &&
      ((s_arburst != BURST_WRAP) ||
       (((s_arlen == 8'd1) || (s_arlen == 8'd3) || (s_arlen == 8'd7) || (s_arlen == 8'd15)) &&
        ((s_araddr[LINE_OFF_W-1:0] & LINE_OFF_W'((7'd1 << s_arsize) - 7'd1)) == '0)));

  assign ar_fire = s_arvalid && s_arready;
  assign aw_rd_fire = s_awvalid && s_awready && s_awatop[5];
  assign ar_trk = coh_on && (s_arbar == '0) && ar_legal &&
      ((s_ardomain == DOMAIN_INNER_SHAREABLE) || (s_ardomain == DOMAIN_OUTER_SHAREABLE)) &&
      ((s_arsnoop == ARSNOOP_READ_SHARED) || (s_arsnoop == ARSNOOP_READ_CLEAN) ||
       (s_arsnoop == ARSNOOP_READ_NOT_SHARED_DIRTY) || (s_arsnoop == ARSNOOP_READ_UNIQUE) ||
       (s_arsnoop == ARSNOOP_CLEAN_UNIQUE) || (s_arsnoop == ARSNOOP_MAKE_UNIQUE)) &&
      (ar_bytes == 16'(LINE_BYTES)) && ((s_arburst == BURST_WRAP) ||
      ((s_arburst == BURST_INCR) && (s_araddr[LINE_OFF_W-1:0] == '0)));
  assign ar_bytes = (16'(s_arlen) + 16'd1) << s_arsize;
  assign ar_end = s_araddr + ADDR_W'(ar_bytes) - ADDR_W'(1);
  // Spans more than one line: an INCR burst crossing a line, a WRAP container above a line
  assign ar_multi = ((s_arburst == BURST_INCR) &&
      (s_araddr[ADDR_W-1:LINE_OFF_W] != ar_end[ADDR_W-1:LINE_OFF_W])) ||
      ((s_arburst == BURST_WRAP) && (ar_bytes > 16'(LINE_BYTES)));
  assign rack_out = rsp_valid && rsp_ready && (rsp_flit.kind == SNP_RSP_RACK);

  always_ff @(posedge clk) begin
    if (!rst_n || !COH) begin
      id_open_q <= '0;
      trk_q     <= 0;
    end else begin
      for (int unsigned i = 0; i < NID; i++) begin
        id_open_q[i] <= id_open_q[i] + 16'(ar_fire && (s_arid == SID_W'(i))) +
            16'(aw_rd_fire && (s_awid == SID_W'(i))) -
            16'(rlast_fire && (s_rid == SID_W'(i)) && (id_open_q[i] != 0));
      end
      trk_q <= trk_q + 32'(ar_fire && ar_trk) - 32'(rack_out && (trk_q != 0));
    end
  end

  // Atomics with R data open, by ID (for the RACK count above)
  always_ff @(posedge clk) begin
    if (!rst_n || !COH) begin
      atom_open_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NID; i++) begin
        if (rlast_fire && (s_rid == SID_W'(i))) atom_open_q[i] <= 1'b0;
        if (aw_rd_fire && (s_awid == SID_W'(i))) atom_open_q[i] <= 1'b1;
      end
    end
  end

  // Atomics use their ID on both channels: an atomic with R data is accepted only while its ID
  // has no read outstanding, and a read of its ID only after the atomic's RLAST
  a_atom_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) aw_rd_fire |-> (id_open_q[s_awid] == 0));
  a_read_id_no_atom :
  assert property (@(posedge clk) disable iff (!rst_n) ar_fire |-> !atom_open_q[s_arid]);

  // Multi-line reads leave at their RLAST: tracked per ID with a FIFO of marks would need the
  // burst order; here a count of multi-line reads per ID, released by the RLAST of that ID in
  // order (one ID's bursts complete in AR order).
  logic [NID-1:0][15:0] id_multi_q;  // per ID: bitmask FIFO of "multi" marks, oldest at bit 0
  logic [NID-1:0][ 4:0] id_depth_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !COH) begin
      id_multi_q <= '0;
      id_depth_q <= '0;
      multi_q    <= 0;
    end else begin
      int unsigned m;
      m = multi_q;
      for (int unsigned i = 0; i < NID; i++) begin
        logic [15:0] q;
        logic [ 4:0] d;
        q = id_multi_q[i];
        d = id_depth_q[i];
        if (rlast_fire && (s_rid == SID_W'(i)) && (d != 0)) begin
          if (q[0]) m = m - 1;
          q = q >> 1;
          d = d - 5'd1;
        end
        if (ar_fire && (s_arid == SID_W'(i)) && (d < 5'd16)) begin
          q[d[3:0]] = ar_multi;
          if (ar_multi) m = m + 1;
          d = d + 5'd1;
        end
        if (aw_rd_fire && (s_awid == SID_W'(i)) && (d < 5'd16)) begin
          q[d[3:0]] = 1'b0;
          d         = d + 5'd1;
        end
        id_multi_q[i] = q;
        id_depth_q[i] = d;
      end
      multi_q <= m;
    end
  end

  a_trk_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ar_fire && ar_trk) |-> (id_open_q[s_arid] == 0) && (multi_q == 0) && (trk_q < T));
  a_multi_accept :
  assert property (@(posedge clk) disable iff (!rst_n)
      (ar_fire && coh_on && ar_multi) |-> (trk_q == 0));
  // Tracking table occupancy: the tracking reads accepted and not yet released, at most T
  a_trk_occupancy :
  assert property (@(posedge clk) disable iff (!rst_n) ($countones(
      trk_valid
  ) == trk_q) && (trk_q <= T));

  // ---------------------------------------------------------------------------------------
  // Transaction constraints (the testbench never sends a violation)
  // ---------------------------------------------------------------------------------------
  a_ace_constraint_ar :
  assert property (@(posedge clk) disable iff (!rst_n || illegal_ok)
      !(s_arvalid && coh_on && ar_cviol));
  a_ace_constraint_aw :
  assert property (@(posedge clk) disable iff (!rst_n || illegal_ok)
      !(s_awvalid && coh_on && aw_cviol));

endmodule

bind gib_port gib_port_coh_chk #(
    .CFG       (CFG),
    .PORT_INDEX(PORT_INDEX)
) u_gib_port_coh_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .coh_on    (coh_on),
    .s_arvalid (s_arvalid),
    .s_arready (s_arready),
    .s_arid    (s_arid),
    .s_araddr  (s_araddr),
    .s_arlen   (s_arlen),
    .s_arsize  (s_arsize),
    .s_arburst (s_arburst),
    .s_arsnoop (s_arsnoop),
    .s_ardomain(s_ardomain),
    .s_arbar   (s_arbar),
    .s_awvalid (s_awvalid),
    .s_awready (s_awready),
    .s_awid    (s_awid),
    .s_awatop  (s_awatop),
    .s_rvalid  (s_rvalid),
    .s_rready  (s_rready),
    .s_rid     (s_rid),
    .s_rlast   (s_rlast),
    .s_bvalid  (s_bvalid),
    .s_bready  (s_bready),
    .s_rack    (s_rack),
    .s_wack    (s_wack),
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
    .req_valid (snp_req_i.valid),
    .req_ready (snp_req_i.ready),
    .req_flit  (snp_req_i.flit),
    .rsp_valid (snp_rsp_o.valid),
    .rsp_ready (snp_rsp_o.ready),
    .rsp_flit  (snp_rsp_o.flit),
    .rsp_data  (snp_rsp_o.data),
    .trk_valid (trk_valid),
    .rack_wait (rack_wait),
    .ar_cviol  (ar_cviol),
    .aw_cviol  (aw_cviol)
);
