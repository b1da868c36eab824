// gib_tag_pipe: input selection and the four tag pipeline stages T1-T4 of one bank.
//
// Function: T1 picks one operation (fill, replay, scrub, new request, prefetch, in that order;
//   new requests and prefetches only while the replay queue can hold every request in flight)
//   and reads the set's tags in every way. T2 checks parity and compares tags. T3 selects the
//   hit way and checks hazards: an older op to the same set in T4-D2 that writes state, a lock,
//   a victim buffer match, a pending MSHR (merge as secondary target or replay), room in the
//   hit response buffers; it decides the action. T4 checks the line against the replay queue
//   (a new request joins behind a waiting one), selects the victim (partition-masked PLRU),
//   checks MSHR, data slot and victim buffer room, and executes: tag write, PLRU update, data
//   RAM read address, MSHR allocation, merge or release, victim allocation, replay write.
//   An op that writes tags at T4 leaves T1 idle in that cycle (blk); the bubble reaches T4
//   three cycles later, where the op's data RAM write (D3) takes the data RAM port.
// Latency: a request selected in cycle k (T1) is in T4 in cycle k+3 and in D1 in cycle k+4.
// Handshakes: *_pop take the selected source in T1. Nothing here waits: hazards replay.
module gib_tag_pipe #(
    parameter string         CONFIG     = "datacenter_nvme",
    parameter gib_pkg::cfg_t CFG        = gib_pkg::cfg_by_name(CONFIG),
    parameter int unsigned   BANK_INDEX = 0,
    parameter int unsigned   HIT_DEPTH  = 4
) (
    // Clock and reset
    input logic clk,
    input logic rst_n,
    input logic [gib_pkg::TIME_W-1:0] now,
    // Control
    input logic init_busy,
    input gib_pkg::cfg_regs_t regs,
    input logic [CFG.num_ways-1:0] way_live,
    // Sources
    input logic nq_valid,
    input gib_pkg::line_req_t nq_req,
    output logic nq_pop,
    input logic pq_valid,
    input gib_pkg::line_req_t pq_req,
    output logic pq_pop,
    input logic fq_valid,
    input logic [gib_pkg::MSHR_IDX_W-1:0] fq_idx,
    input gib_pkg::axi_resp_e fq_resp,
    input logic [gib_pkg::TIME_W-1:0] fq_lat,
    input logic [gib_pkg::LINE_ADDR_W-1:0] fq_line,
    output logic fq_pop,
    input logic rq_valid,
    input logic [gib_bank_pkg::RQ_IDX_W-1:0] rq_idx,
    input gib_pkg::line_req_t rq_req,
    input gib_bank_pkg::src_e rq_src,
    output logic rq_pop,
    input logic [gib_bank_pkg::RQ_IDX_W:0] rq_free_count,
    input logic sc_valid,
    input gib_bank_pkg::scrub_e sc_kind,
    input gib_pkg::line_req_t sc_req,
    input logic [gib_pkg::MAX_WAYS-1:0] sc_way_oh,
    output logic sc_pop,
    // Replay queue: write, free and line lookup at T4
    output logic rqw_valid,
    output logic rqw_has_entry,
    output logic [gib_bank_pkg::RQ_IDX_W-1:0] rqw_idx,
    output gib_pkg::line_req_t rqw_req,
    output gib_bank_pkg::src_e rqw_src,
    output gib_bank_pkg::wait_e rqw_wait,
    output logic [gib_bank_pkg::WAIT_IDX_W-1:0] rqw_wait_idx,
    output logic rqf_valid,
    output logic [gib_bank_pkg::RQ_IDX_W-1:0] rqf_idx,
    output logic [gib_pkg::LINE_ADDR_W-1:0] rqc_line,
    output logic rqc_excl_valid,
    output logic [gib_bank_pkg::RQ_IDX_W-1:0] rqc_excl_idx,
    input logic rqc_hit,
    input logic [gib_bank_pkg::RQ_IDX_W-1:0] rqc_idx,
    // Tag array
    output logic ta_rd_en,
    output logic [gib_pkg::cfg_set_w(CFG)-1:0] ta_rd_set,
    input logic [CFG.num_ways-1:0][gib_pkg::cfg_tag_entry_w(CFG)-1:0] ta_rd_entry,
    output logic [CFG.num_ways-1:0] ta_wr_en,
    output logic [gib_pkg::cfg_set_w(CFG)-1:0] ta_wr_set,
    output logic [CFG.num_ways-1:0][gib_pkg::cfg_tag_entry_w(CFG)-1:0] ta_wr_entry,
    // PLRU
    output logic [gib_pkg::cfg_set_w(CFG)-1:0] pl_set,
    output logic [CFG.num_ways-1:0] pl_allow,
    output logic [CFG.num_ways-1:0] pl_invalid,
    input logic pl_found,
    input logic [CFG.num_ways-1:0] pl_victim_oh,
    output logic pl_upd_en,
    output logic [gib_pkg::cfg_way_w(CFG)-1:0] pl_upd_way,
    output logic pl_upd_mru,
    // MSHR file: lookup (T3)
    output logic [gib_pkg::LINE_ADDR_W-1:0] mc_line,
    output logic [gib_pkg::cfg_set_w(CFG)-1:0] mc_set,
    input logic mc_hit,
    input logic [gib_pkg::MSHR_IDX_W-1:0] mc_idx,
    input logic mc_filling,
    input logic mc_install,
    input logic mc_room,
    input logic mc_pf,
    input logic [CFG.num_ways-1:0] mc_resv_ways,
    input logic [4:0] mc_free_count,
    input logic mc_slot_avail,
    // MSHR file: merge buffer read (T3), allocation, merge and fill (T4)
    output logic mb_rd_en,
    output logic [gib_pkg::MSHR_IDX_W-1:0] mb_rd_mshr,
    output logic ma_en,
    output logic ma_install,
    output logic [gib_pkg::cfg_way_w(CFG)-1:0] ma_way,
    output logic mm_en,
    output logic [gib_pkg::MSHR_IDX_W-1:0] mm_idx,
    output logic mf_en,
    output logic [gib_pkg::MSHR_IDX_W-1:0] mf_idx,
    input logic [gib_pkg::LINE_ADDR_W-1:0] mf_line,
    input logic [gib_pkg::cfg_set_w(CFG)-1:0] mf_set,
    input logic [gib_pkg::cfg_way_w(CFG)-1:0] mf_way,
    input logic mf_install,
    input logic mf_dirty,
    input logic mf_pf,
    input gib_pkg::insert_e mf_insert,
    input logic [gib_pkg::PC_W-1:0] mf_pc,
    input logic [gib_pkg::PART_IDX_W-1:0] mf_part,
    input logic [gib_pkg::TIME_W-1:0] mf_t_alloc,
    input logic [gib_pkg::LINE_BITS-1:0] mf_merged,
    // Victim buffer: lookup (T3) and allocation (T4)
    output logic [gib_pkg::LINE_ADDR_W-1:0] vc_line,
    input logic vc_hit,
    input logic [gib_pkg::VB_IDX_W-1:0] vc_idx,
    input logic vb_avail,
    output logic va_en,
    output logic [gib_pkg::LINE_ADDR_W-1:0] va_line,
    input logic [gib_pkg::VB_IDX_W-1:0] va_idx,
    // Data array read (T4)
    output logic da_rd_en,
    output logic [CFG.num_ways-1:0] da_rd_way_oh,
    output logic [gib_pkg::cfg_set_w(CFG)-1:0] da_rd_set,
    // Later stages: hazards and response credits
    input logic [1:0] post_sset,
    input logic [1:0][gib_pkg::SET_IDX_W-1:0] post_set,
    input logic [1:0] post_hr,
    input logic [1:0] post_hw,
    input logic [$clog2(HIT_DEPTH+1)-1:0] hr_count,
    input logic [$clog2(HIT_DEPTH+1)-1:0] hw_count,
    // Locks (atomics and maintenance engines): none held yet
    input logic lock_valid,
    input logic [gib_pkg::LINE_ADDR_W-1:0] lock_line,
    // To D1, and the T4 request for the MSHR file
    output gib_bank_pkg::op_t d1_op,
    output gib_pkg::line_req_t t4_req,
    // Events (T4)
    output logic pfe_valid,
    output gib_pkg::pf_event_t pfe,
    output logic pfe_useless_valid,
    output gib_pkg::pf_event_t pfe_useless,
    output logic err_valid,
    output gib_pkg::err_event_t err,
    output gib_pkg::bank_perf_t perf,
    output logic dirty_inc,
    output logic dirty_dec,
    // Status
    output logic busy
);

  import gib_pkg::*;
  import gib_bank_pkg::*;

  localparam int unsigned Ways = CFG.num_ways;
  localparam int unsigned SetW = cfg_set_w(CFG);
  localparam int unsigned TagW = cfg_tag_w(CFG);
  localparam int unsigned WayW = cfg_way_w(CFG);
  localparam int unsigned EntryW = cfg_tag_entry_w(CFG);
  localparam int unsigned HitCntW = $clog2(HIT_DEPTH + 1);
  // Tag entry fields
  localparam int unsigned EValid = TagW;
  localparam int unsigned EDirty = TagW + 1;
  localparam int unsigned EPf = TagW + 2;
  localparam int unsigned ELat = TagW + 3;
  localparam int unsigned EPar = TagW + 3 + TAG_LAT_W;

  if (!cfg_check(CFG)) begin : g_cfg_check
    $error("gib_tag_pipe: illegal configuration");
  end

  typedef logic [EntryW-1:0] entry_t;

  function automatic entry_t make_entry(logic [TagW-1:0] tag, logic valid, logic dirty, logic pf,
                                        logic [TAG_LAT_W-1:0] lat);
    entry_t e;
    e       = {1'b0, lat, pf, dirty, valid, tag};
    e[EPar] = ^e[EPar-1:0];
    return e;
  endfunction

  function automatic logic [TAG_LAT_W-1:0] sat_lat(logic [TIME_W-1:0] t);
    return (t > TIME_W'({TAG_LAT_W{1'b1}})) ? {TAG_LAT_W{1'b1}} : t[TAG_LAT_W-1:0];
  endfunction

  function automatic logic [SetW-1:0] set_idx(logic [LINE_ADDR_W-1:0] la);
    return SetW'(set_of(CFG, la));
  endfunction

  function automatic logic [TagW-1:0] tag_idx(logic [LINE_ADDR_W-1:0] la);
    return TagW'(tag_of(CFG, la));
  endfunction

  function automatic logic is_lookup(src_e s);
    return (s == SRC_NEW) || (s == SRC_PF) || (s == SRC_REFETCH);
  endfunction

  op_t                    t1;
  op_t                    s2_p;  // stage payloads
  op_t                    s3_p;
  op_t                    s4_p;
  logic                   s2_v;  // stage valid bits
  logic                   s3_v;
  logic                   s4_v;
  op_t                    s2_q;  // stage contents
  op_t                    s3_q;
  op_t                    s4_q;
  op_t                    s3_d;
  op_t                    s4_x;  // T4 op after T4 decisions

  // Per-way tag state carried T2 -> T3 -> T4
  entry_t [     Ways-1:0] e3_q;
  entry_t [     Ways-1:0] e4_q;
  logic   [     Ways-1:0] hit3_q;
  logic   [     Ways-1:0] val3_q;  // valid, parity good, not forced invalid
  logic   [     Ways-1:0] inv3_q;  // to invalidate at T4 (parity error or refetch)
  logic   [     Ways-1:0] perr3_q;
  logic   [     Ways-1:0] val4_q;
  logic   [     Ways-1:0] inv4_q;
  logic   [     Ways-1:0] perr4_q;
  logic   [     Ways-1:0] resv4_q;
  logic   [     Ways-1:0] hit4_q;
  logic                   hit_pf4_q;
  logic   [TAG_LAT_W-1:0] hit_lat4_q;
  logic                   mpf4_q;  // merge target MSHR holds a prefetch

  always_comb begin
    s2_q       = s2_p;
    s2_q.valid = s2_v;
    s3_q       = s3_p;
    s3_q.valid = s3_v;
    s4_q       = s4_p;
    s4_q.valid = s4_v;
  end

  // ---------------------------------------------------------------------------------------
  // T1: input selection and tag read
  // ---------------------------------------------------------------------------------------
  logic [1:0] entryless;
  logic       room;
  logic       t1_block;

  always_comb begin
    entryless = 2'(s2_q.valid && is_lookup(s2_q.src) && !s2_q.has_entry) +
        2'(s3_q.valid && is_lookup(s3_q.src) && !s3_q.has_entry) +
        2'(s4_q.valid && is_lookup(s4_q.src) && !s4_q.has_entry);
  end

  assign room     = rq_free_count > (RQ_IDX_W + 1)'(entryless);
  assign t1_block = init_busy || (s4_q.valid && s4_q.blk);

  always_comb begin
    t1     = '0;
    fq_pop = 1'b0;
    rq_pop = 1'b0;
    sc_pop = 1'b0;
    nq_pop = 1'b0;
    pq_pop = 1'b0;
    if (!t1_block) begin
      if (fq_valid) begin
        fq_pop           = 1'b1;
        t1.valid         = 1'b1;
        t1.src           = SRC_FILL;
        t1.mshr          = fq_idx;
        t1.fill_resp     = fq_resp;
        t1.fill_lat      = fq_lat;
        t1.req.line_addr = fq_line;
      end else if (rq_valid) begin
        rq_pop       = 1'b1;
        t1.valid     = 1'b1;
        t1.src       = rq_src;
        t1.req       = rq_req;
        t1.has_entry = 1'b1;
        t1.rq_idx    = rq_idx;
      end else if (sc_valid && (sc_kind == SCRUB_REWRITE || room)) begin
        sc_pop    = 1'b1;
        t1.valid  = 1'b1;
        t1.src    = (sc_kind == SCRUB_REWRITE) ? SRC_SCRUB : SRC_REFETCH;
        t1.req    = sc_req;
        t1.way_oh = sc_way_oh;
      end else if (nq_valid && room) begin
        nq_pop   = 1'b1;
        t1.valid = 1'b1;
        t1.src   = SRC_NEW;
        t1.req   = nq_req;
      end else if (pq_valid && room) begin
        pq_pop   = 1'b1;
        t1.valid = 1'b1;
        t1.src   = SRC_PF;
        t1.req   = pq_req;
      end
    end
    t1.set = SET_IDX_W'(set_idx(t1.req.line_addr));
  end

  assign ta_rd_en  = t1.valid && (t1.src != SRC_FILL);
  assign ta_rd_set = set_idx(t1.req.line_addr);

  // ---------------------------------------------------------------------------------------
  // T2: parity check and tag compare on all ways
  // ---------------------------------------------------------------------------------------
  logic [Ways-1:0] par_ok2;
  logic [Ways-1:0] val2;
  logic [Ways-1:0] hit2;
  logic [Ways-1:0] force2;

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      par_ok2[w] = !(^ta_rd_entry[w]);
      val2[w] = way_live[w] && par_ok2[w] && ta_rd_entry[w][EValid];
      hit2[w] = val2[w] && (ta_rd_entry[w][TagW-1:0] == tag_idx(s2_q.req.line_addr));
      // A refetch invalidates its way only while the line there is still clean
      force2[w] = (s2_q.src == SRC_REFETCH) && s2_q.way_oh[w] && hit2[w] && !ta_rd_entry[w][EDirty];
    end
  end

  always_ff @(posedge clk) begin
    e3_q <= ta_rd_entry;
    hit3_q <= hit2 & ~force2;
    val3_q <= val2 & ~force2;
    perr3_q <= way_live & ~par_ok2 & {Ways{is_lookup(s2_q.src) || s2_q.src == SRC_SCRUB}};
    inv3_q <= (way_live & ~par_ok2 & {Ways{is_lookup(s2_q.src) || s2_q.src == SRC_SCRUB}}) | force2;
  end

  // ---------------------------------------------------------------------------------------
  // T3: hit way, hazards, action
  // ---------------------------------------------------------------------------------------
  logic   [                           Ways-1:0] hit_oh3;
  logic                                         hit_any3;
  entry_t                                       hit_e3;
  logic                                         sset3;
  logic                                         lock3;
  logic                                         hr_ok3;
  logic                                         hw_ok3;
  logic                                         is_rd3;
  logic                                         is_wr3;
  logic                                         is_pf3;
  logic                                         is_atomic3;
  logic                                         is_exw3;
  logic                                         atomic_rd3;
  logic   [                          HitCntW:0] hr_use3;
  logic   [                          HitCntW:0] hw_use3;

  logic   [((Ways > 1) ? $clog2(Ways) : 1)-1:0] hit_enc_idx;
  gib_prio_enc #(
      .N(Ways)
  ) u_hit_enc (
      .in    (hit3_q),
      .found (hit_any3),
      .idx   (hit_enc_idx),
      .onehot(hit_oh3)
  );

  always_comb begin
    hit_e3 = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      if (hit_oh3[w]) hit_e3 = hit_e3 | e3_q[w];
    end
  end

  assign mc_line = s3_q.req.line_addr;
  assign mc_set  = SetW'(s3_q.set);
  assign vc_line = s3_q.req.line_addr;

  always_comb begin
    sset3 = (s4_q.valid && s4_q.sset && s4_q.set == s3_q.set);
    for (int unsigned i = 0; i < 2; i++) begin
      sset3 |= post_sset[i] && post_set[i] == s3_q.set;
    end
  end

  assign lock3 = lock_valid && (lock_line == s3_q.req.line_addr);

  always_comb begin
    hr_use3 = (HitCntW + 1)'(hr_count) + (HitCntW + 1)'(s4_q.valid && s4_q.hr) +
        (HitCntW + 1)'(post_hr[0]) + (HitCntW + 1)'(post_hr[1]);
    hw_use3 = (HitCntW + 1)'(hw_count) + (HitCntW + 1)'(s4_q.valid && s4_q.hw) +
        (HitCntW + 1)'(post_hw[0]) + (HitCntW + 1)'(post_hw[1]);
  end

  assign hr_ok3     = hr_use3 < (HitCntW + 1)'(HIT_DEPTH);
  assign hw_ok3     = hw_use3 < (HitCntW + 1)'(HIT_DEPTH);
  assign is_rd3     = (s3_q.req.op == OP_READ) || (s3_q.req.op == OP_EXCL_READ);
  assign is_wr3     = (s3_q.req.op == OP_WRITE);
  assign is_pf3     = (s3_q.req.op == OP_PREFETCH);
  assign is_atomic3 = (s3_q.req.op == OP_ATOMIC);
  assign is_exw3    = (s3_q.req.op == OP_EXCL_WRITE);
  assign atomic_rd3 = is_atomic3 && (s3_q.req.atop[5:4] != ATOP_TYPE_STORE);

  function automatic op_t replay(op_t o, wait_e w, logic [WAIT_IDX_W-1:0] i);
    op_t r;
    r           = o;
    r.act       = ACT_REPLAY;
    r.wait_kind = w;
    r.wait_idx  = i;
    return r;
  endfunction

  always_comb begin
    s3_d       = s3_q;
    s3_d.act   = ACT_NONE;
    s3_d.blk   = 1'b0;
    s3_d.sset  = 1'b0;
    s3_d.hr    = 1'b0;
    s3_d.hw    = 1'b0;
    s3_d.dirty = hit_e3[EDirty];
    s3_d.mshr  = (s3_q.src == SRC_FILL) ? s3_q.mshr : mc_idx;
    if (s3_q.valid) begin
      if (s3_q.src == SRC_FILL) begin
        s3_d.act  = ACT_FILL;
        s3_d.blk  = 1'b1;
        s3_d.sset = 1'b1;
      end else if (s3_q.src == SRC_SCRUB) begin
        if (sset3 || !(|(hit3_q & s3_q.way_oh[Ways-1:0]))) begin
          s3_d.act = ACT_DROP;
        end else begin
          s3_d.act  = ACT_SCRUB;
          s3_d.blk  = 1'b1;
          s3_d.sset = 1'b1;
        end
      end else if (sset3 || lock3) begin
        s3_d = replay(s3_d, WAIT_NONE, '0);
      end else if (is_exw3) begin
        if (hw_ok3) begin
          s3_d.act = ACT_RESP;
          s3_d.hw  = 1'b1;
        end else begin
          s3_d = replay(s3_d, WAIT_RSP, '0);
        end
      end else if (is_atomic3) begin
        if (hw_ok3 && (hr_ok3 || !atomic_rd3)) begin
          s3_d.act = ACT_RESP;
          s3_d.hw  = 1'b1;
          s3_d.hr  = atomic_rd3;
        end else begin
          s3_d = replay(s3_d, WAIT_RSP, '0);
        end
      end else if (vc_hit) begin
        if (is_pf3) s3_d.act = ACT_DROP;
        else s3_d = replay(s3_d, WAIT_VB, WAIT_IDX_W'(vc_idx));
      end else if (hit_any3) begin
        if (is_pf3) begin
          s3_d.act = ACT_DROP;
        end else if (is_wr3) begin
          if (hw_ok3) begin
            s3_d.act  = ACT_HIT_WRITE;
            s3_d.blk  = 1'b1;
            s3_d.sset = 1'b1;
            s3_d.hw   = 1'b1;
          end else begin
            s3_d = replay(s3_d, WAIT_RSP, '0);
          end
        end else if (hr_ok3) begin
          s3_d.act  = ACT_HIT_READ;
          s3_d.hr   = 1'b1;
          // The first demand hit to a prefetched line clears its prefetched bit
          s3_d.blk  = hit_e3[EPf];
          s3_d.sset = hit_e3[EPf];
        end else begin
          s3_d = replay(s3_d, WAIT_RSP, '0);
        end
      end else if (mc_hit) begin
        if (is_pf3) begin
          s3_d.act = ACT_DROP;
        end else if (!mc_filling && mc_room && (is_rd3 || mc_install)) begin
          s3_d.act  = ACT_MERGE;
          s3_d.sset = 1'b1;
        end else begin
          s3_d = replay(s3_d, WAIT_MSHR, WAIT_IDX_W'(mc_idx));
        end
      end else if (is_wr3 && s3_q.req.full_line) begin
        if (hw_ok3) begin
          s3_d.act  = ACT_FULL_WR;
          s3_d.blk  = 1'b1;
          s3_d.sset = 1'b1;
          s3_d.hw   = 1'b1;
        end else begin
          s3_d = replay(s3_d, WAIT_RSP, '0);
        end
      end else begin
        s3_d.act  = ACT_ALLOC;
        s3_d.blk  = 1'b1;
        s3_d.sset = 1'b1;
      end
      // Parity errors and refetches invalidate ways at T4 whatever the action
      if (|inv3_q) begin
        s3_d.blk  = 1'b1;
        s3_d.sset = 1'b1;
      end
    end
  end

  // Merge buffer read for a write merge (old bytes) or a fill (merged writes)
  assign mb_rd_en   = (s3_d.act == ACT_MERGE && is_wr3) || (s3_d.act == ACT_FILL);
  assign mb_rd_mshr = s3_d.mshr;

  always_ff @(posedge clk) begin
    e4_q       <= e3_q;
    val4_q     <= val3_q;
    inv4_q     <= inv3_q;
    perr4_q    <= perr3_q;
    resv4_q    <= mc_resv_ways;
    hit4_q     <= hit_oh3;
    hit_pf4_q  <= hit_e3[EPf];
    hit_lat4_q <= hit_e3[ELat+:TAG_LAT_W];
    mpf4_q     <= mc_pf;
  end

  // ---------------------------------------------------------------------------------------
  // T4: replay order, victim selection, resources, execution
  // ---------------------------------------------------------------------------------------
  logic   [Ways-1:0] en4;
  logic   [Ways-1:0] pmask4;
  logic   [Ways-1:0] allow1;
  logic   [Ways-1:0] allow2;
  logic   [Ways-1:0] vict_oh;
  logic              v_valid;
  logic              v_dirty;
  logic              v_pf;
  entry_t            v_e;
  logic              is_pf4;
  logic              is_rd4;
  logic              install4;
  logic              demand4;
  logic              join4;
  logic              mshr_ok4;
  logic              go4;
  act_e              act4;
  logic   [WayW-1:0] vict_idx;
  logic   [WayW-1:0] hit_idx4;
  logic   [TagW-1:0] fill_tag;
  logic   [Ways-1:0] mf_way_oh;

  assign is_pf4         = (s4_q.req.op == OP_PREFETCH);
  assign is_rd4         = (s4_q.req.op == OP_READ) || (s4_q.req.op == OP_EXCL_READ);
  assign install4       = !(is_rd4 && !s4_q.req.read_alloc);
  assign demand4        = (s4_q.src == SRC_NEW) || (s4_q.src == SRC_REFETCH);
  assign en4            = regs.way_enable[Ways-1:0] & way_live;
  assign pmask4         = regs.part_way_mask[s4_q.req.partition][Ways-1:0];
  assign allow1         = pmask4 & en4 & ~resv4_q;
  assign allow2         = en4 & ~resv4_q;

  assign rqc_line       = s4_q.req.line_addr;
  assign rqc_excl_valid = s4_q.has_entry;
  assign rqc_excl_idx   = s4_q.rq_idx;

  assign pl_set         = (s4_q.src == SRC_FILL) ? mf_set : SetW'(s4_q.set);
  assign pl_allow       = (|allow1) ? allow1 : allow2;
  assign pl_invalid     = ~val4_q;
  assign vict_oh        = pl_victim_oh;

  always_comb begin
    v_e = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      if (vict_oh[w]) v_e = v_e | e4_q[w];
    end
    v_valid = |(vict_oh & val4_q);
    v_dirty = v_valid && v_e[EDirty];
    v_pf    = v_valid && v_e[EPf];
  end

  logic            vict_enc_found;
  logic [Ways-1:0] vict_enc_onehot;
  gib_prio_enc #(
      .N(Ways)
  ) u_vict_enc (
      .in    (vict_oh),
      .found (vict_enc_found),
      .idx   (vict_idx),
      .onehot(vict_enc_onehot)
  );

  logic            hit4_enc_found;
  logic [Ways-1:0] hit4_enc_onehot;
  gib_prio_enc #(
      .N(Ways)
  ) u_hit4_enc (
      .in    (hit4_q),
      .found (hit4_enc_found),
      .idx   (hit_idx4),
      .onehot(hit4_enc_onehot)
  );

  assign join4 = s4_q.valid && is_lookup(s4_q.src) && !s4_q.has_entry && rqc_hit;
  assign mshr_ok4 = (is_pf4 ? (mc_free_count > 5'(CFG.mshr_demand_reserve)) :
                              (mc_free_count != '0)) && mc_slot_avail;

  // Final action at T4
  always_comb begin
    s4_x = s4_q;
    act4 = s4_q.act;
    go4  = 1'b0;
    if (s4_q.valid) begin
      if (join4 && act4 != ACT_DROP) begin
        if (is_pf4) begin
          s4_x.act = ACT_DROP;
        end else begin
          s4_x = replay(s4_q, WAIT_ENTRY, rqc_idx);
        end
      end else if (act4 == ACT_ALLOC) begin
        if (!mshr_ok4 || (install4 && !pl_found)) begin
          if (is_pf4) s4_x.act = ACT_DROP;
          else s4_x = replay(s4_q, WAIT_MSHR_ANY, '0);
        end else if (install4 && v_dirty && !vb_avail) begin
          if (is_pf4) s4_x.act = ACT_DROP;
          else s4_x = replay(s4_q, WAIT_VB_ANY, '0);
        end else begin
          go4 = 1'b1;
        end
      end else if (act4 == ACT_FULL_WR) begin
        if (!pl_found) begin
          s4_x = replay(s4_q, WAIT_MSHR_ANY, '0);
        end else if (v_dirty && !vb_avail) begin
          s4_x = replay(s4_q, WAIT_VB_ANY, '0);
        end else begin
          go4 = 1'b1;
        end
      end
    end
  end

  assign fill_tag = tag_idx(mf_line);

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) mf_way_oh[w] = (mf_way == WayW'(w));
  end

  // Tag writes, PLRU update, data read, MSHR and victim buffer actions
  always_comb begin
    ta_wr_en     = '0;
    ta_wr_set    = SetW'(s4_q.set);
    ta_wr_entry  = '0;
    pl_upd_en    = 1'b0;
    pl_upd_way   = hit_idx4;
    pl_upd_mru   = 1'b1;
    da_rd_en     = 1'b0;
    da_rd_way_oh = hit4_q;
    da_rd_set    = SetW'(s4_q.set);
    ma_en        = 1'b0;
    ma_install   = install4;
    ma_way       = vict_idx;
    mm_en        = 1'b0;
    mm_idx       = s4_q.mshr;
    mf_en        = 1'b0;
    mf_idx       = s4_q.mshr;
    va_en        = 1'b0;
    va_line      = line_of(CFG, LINE_ADDR_W'(v_e[TagW-1:0]), s4_q.set, BANK_IDX_W'(BANK_INDEX));
    dirty_inc    = 1'b0;
    dirty_dec    = 1'b0;
    if (s4_q.valid) begin
      if (is_lookup(s4_q.src) || s4_q.src == SRC_SCRUB) begin
        // A dirty line lost to a parity error is not subtracted from the dirty count: the
        // count may stay high (a clean cache then looks dirty), never low
        ta_wr_en = inv4_q;
      end
      case (s4_x.act)
        ACT_HIT_READ: begin
          da_rd_en  = 1'b1;
          pl_upd_en = 1'b1;
          if (hit_pf4_q) begin
            ta_wr_en[hit_idx4] = 1'b1;
            ta_wr_entry[hit_idx4] = make_entry(
              e4_q[hit_idx4][TagW-1:0],
              1'b1,
              e4_q[hit_idx4][EDirty],
              1'b0,
              e4_q[hit_idx4][ELat+:TAG_LAT_W]
            );
          end
        end
        ACT_HIT_WRITE: begin
          da_rd_en = !s4_q.req.full_line;
          pl_upd_en = 1'b1;
          ta_wr_en[hit_idx4] = 1'b1;
          ta_wr_entry[hit_idx4] = make_entry(e4_q[hit_idx4][TagW-1:0], 1'b1, 1'b1, 1'b0,
                                             e4_q[hit_idx4][ELat+:TAG_LAT_W]);
          dirty_inc = !e4_q[hit_idx4][EDirty];
        end
        ACT_SCRUB: begin
          da_rd_en     = 1'b1;
          da_rd_way_oh = s4_q.way_oh[Ways-1:0];
        end
        ACT_ALLOC: begin
          if (go4) begin
            ma_en = 1'b1;
            if (install4) begin
              // The victim leaves the tags now; a dirty one moves to the victim buffer
              if (v_valid) ta_wr_en[vict_idx] = 1'b1;
              ta_wr_entry[vict_idx] = '0;
              da_rd_en              = v_dirty;
              da_rd_way_oh          = vict_oh;
              va_en                 = v_dirty;
              dirty_dec             = v_dirty;
            end
          end
        end
        ACT_FULL_WR: begin
          if (go4) begin
            ta_wr_en[vict_idx]    = 1'b1;
            ta_wr_entry[vict_idx] = make_entry(tag_idx(s4_q.req.line_addr), 1'b1, 1'b1, 1'b0, '0);
            da_rd_en              = v_dirty;
            da_rd_way_oh          = vict_oh;
            va_en                 = v_dirty;
            pl_upd_en             = 1'b1;
            pl_upd_way            = vict_idx;
            dirty_inc             = !v_dirty;
          end
        end
        ACT_MERGE: begin
          mm_en = 1'b1;
        end
        ACT_FILL: begin
          mf_en     = 1'b1;
          ta_wr_set = mf_set;
          if (mf_install && s4_q.fill_resp == RESP_OKAY) begin
            ta_wr_en[mf_way] = 1'b1;
            ta_wr_entry[mf_way] =
                make_entry(fill_tag, 1'b1, mf_dirty, mf_pf, sat_lat(s4_q.fill_lat));
            pl_upd_en = 1'b1;
            pl_upd_way = mf_way;
            pl_upd_mru = !(mf_pf && mf_insert == INSERT_LRU);
            dirty_inc = mf_dirty;
          end
        end
        ACT_NONE, ACT_REPLAY, ACT_DROP, ACT_RESP: ;
        default:                                  ;
      endcase
    end
  end

  // Replay queue: write a replaying op, free the entry of a replayed op that went ahead
  assign rqw_valid     = s4_q.valid && s4_x.act == ACT_REPLAY;
  assign rqw_has_entry = s4_q.has_entry;
  assign rqw_idx       = s4_q.rq_idx;
  assign rqw_req       = s4_q.req;
  assign rqw_src       = (s4_q.src == SRC_REFETCH) ? SRC_NEW : s4_q.src;
  assign rqw_wait      = s4_x.wait_kind;
  assign rqw_wait_idx  = s4_x.wait_idx;
  assign rqf_valid     = s4_q.valid && s4_q.has_entry && s4_x.act != ACT_REPLAY;
  assign rqf_idx       = s4_q.rq_idx;

  assign t4_req        = s4_q.req;

  // Op handed to D1
  always_comb begin
    d1_op        = s4_x;
    d1_op.rd     = da_rd_en;
    d1_op.vb_wr  = va_en;
    d1_op.vb_idx = va_idx;
    d1_op.way_oh = '0;
    d1_op.st     = 1'b0;
    d1_op.hr     = s4_x.act == ACT_HIT_READ || (s4_x.act == ACT_RESP && s4_q.hr);
    d1_op.hw     = s4_x.act == ACT_HIT_WRITE || s4_x.act == ACT_FULL_WR || s4_x.act == ACT_RESP;
    d1_op.sset   = s4_q.sset && s4_x.act != ACT_REPLAY && s4_x.act != ACT_DROP;
    case (s4_x.act)
      ACT_HIT_READ, ACT_HIT_WRITE: d1_op.way_oh[Ways-1:0] = hit4_q;
      ACT_SCRUB: d1_op.way_oh[Ways-1:0] = s4_q.way_oh[Ways-1:0];
      ACT_ALLOC: d1_op.way_oh[Ways-1:0] = vict_oh;
      ACT_FULL_WR: d1_op.way_oh[Ways-1:0] = vict_oh;
      ACT_FILL: begin
        d1_op.way_oh[Ways-1:0] = mf_way_oh;
        d1_op.set              = SET_IDX_W'(mf_set);
        d1_op.req.line_addr    = mf_line;
        d1_op.req.data         = mf_merged;
      end
      ACT_NONE, ACT_REPLAY, ACT_DROP, ACT_MERGE, ACT_RESP: ;
      default: ;
    endcase
    d1_op.st = s4_x.act == ACT_HIT_WRITE || s4_x.act == ACT_SCRUB || (s4_x.act == ACT_FULL_WR &&
        go4) || (s4_x.act == ACT_FILL && mf_install && s4_q.fill_resp == RESP_OKAY);
    if (s4_x.act == ACT_ALLOC || s4_x.act == ACT_FULL_WR) d1_op.valid = s4_q.valid && go4;
  end

  // ---------------------------------------------------------------------------------------
  // Events at T4
  // ---------------------------------------------------------------------------------------
  logic [WayW-1:0] perr_idx;

  logic            perr_enc_found;
  logic [Ways-1:0] perr_enc_onehot;
  gib_prio_enc #(
      .N(Ways)
  ) u_perr_enc (
      .in    (perr4_q),
      .found (perr_enc_found),
      .idx   (perr_idx),
      .onehot(perr_enc_onehot)
  );

  always_comb begin
    pfe_valid             = 1'b0;
    pfe                   = '0;
    pfe.line_addr         = s4_q.req.line_addr;
    pfe.pc                = s4_q.req.pc;
    pfe.partition         = s4_q.req.partition;
    pfe.access_time       = now;
    pfe_useless_valid     = 1'b0;
    pfe_useless           = pfe;
    pfe_useless.kind      = PFE_PF_USELESS;
    pfe_useless.line_addr = va_line;
    perf                  = '0;
    if (s4_q.valid) begin
      case (s4_x.act)
        ACT_HIT_READ, ACT_HIT_WRITE: begin
          perf.hit    = demand4;
          pfe_valid   = demand4 && !s4_q.req.no_prefetch;
          pfe.kind    = hit_pf4_q ? PFE_PF_FIRST_HIT : PFE_DEMAND_HIT_NOPF;
          pfe.latency = TIME_W'(hit_lat4_q);
        end
        ACT_ALLOC, ACT_FULL_WR: begin
          if (go4) begin
            perf.miss = demand4;
            pfe_valid = demand4 && !s4_q.req.no_prefetch;
            pfe.kind = PFE_DEMAND_MISS;
            pfe_useless_valid = (install4 || s4_x.act == ACT_FULL_WR) && v_pf;
            pfe_useless.line_addr =
                line_of(CFG, LINE_ADDR_W'(v_e[TagW-1:0]), s4_q.set, BANK_IDX_W'(BANK_INDEX));
          end
        end
        ACT_MERGE: begin
          perf.miss = demand4;
          pfe_valid = demand4 && (mpf4_q || !s4_q.req.no_prefetch);
          pfe.kind  = mpf4_q ? PFE_PF_USEFUL : PFE_DEMAND_MISS;
        end
        ACT_FILL: begin
          perf.fill         = 1'b1;
          perf.fill_latency = s4_q.fill_lat;
          pfe_valid         = !mf_pf && s4_q.fill_resp == RESP_OKAY;
          pfe.kind          = PFE_DEMAND_FILL;
          pfe.line_addr     = mf_line;
          pfe.pc            = mf_pc;
          pfe.partition     = mf_part;
          pfe.access_time   = mf_t_alloc;
          pfe.latency       = s4_q.fill_lat;
        end
        ACT_DROP:                                  perf.pf_dropped = is_pf4;
        ACT_NONE, ACT_REPLAY, ACT_RESP, ACT_SCRUB: ;
        default:                                   ;
      endcase
    end
  end

  always_comb begin
    err_valid     = 1'b0;
    err           = '0;
    err.bank      = BANK_IDX_W'(BANK_INDEX);
    err.line_addr = s4_q.req.line_addr;
    if (s4_q.valid && (|perr4_q)) begin
      err_valid         = 1'b1;
      err.kind          = ERR_TAG_PARITY;
      err.way[WayW-1:0] = perr_idx;
    end else if (s4_q.valid && s4_q.src == SRC_FILL && s4_q.fill_resp != RESP_OKAY) begin
      err_valid     = 1'b1;
      err.kind      = ERR_MEM_READ;
      err.line_addr = mf_line;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Stage registers
  // ---------------------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_v <= 1'b0;
      s3_v <= 1'b0;
      s4_v <= 1'b0;
    end else begin
      s2_v <= t1.valid;
      s3_v <= s2_q.valid;
      s4_v <= s3_d.valid;
    end
  end

  // Stage payloads (datapath, no reset); the valid bits above are the only control state
  always_ff @(posedge clk) begin
    s2_p <= t1;
    s3_p <= s2_q;
    s4_p <= s3_d;
  end

  assign busy = s2_q.valid || s3_q.valid || s4_q.valid;

  // Configuration fields and carried request fields this stage does not use
  logic unused;
  assign unused = ^{regs};

  // Status outputs of common cells that this module does not need
  logic unused_cell_outputs;
  assign unused_cell_outputs = ^{hit_enc_idx, vict_enc_found, vict_enc_onehot, hit4_enc_found,
      hit4_enc_onehot, perr_enc_found, perr_enc_onehot};

endmodule
