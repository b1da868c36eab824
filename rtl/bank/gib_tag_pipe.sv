// gib_tag_pipe: the four tag pipeline stages T1-T4 of one bank, with its tag array and PLRU.
//
// Function: T1 (gib_tag_select) picks one operation (fill, replay, scrub, new request,
//   prefetch; lookups only while the replay queue can hold every lookup in flight) and reads
//   the set's tags in every way (gib_tag_array). T2 checks parity and compares tags. T3
//   (gib_tag_hazard) selects the hit way, checks the hazards and decides the action. T4
//   (gib_tag_exec) keeps per-line order against the replay queue, selects the victim (gib_plru),
//   checks MSHR, data slot and victim buffer room and executes; gib_tag_event forms the events.
//   An op that writes tags at T4 leaves T1 idle in that cycle (blk); the bubble reaches T4
//   three cycles later, where the op's data RAM write (D3) takes the data RAM port. The
//   atomics unit answers the T3 queries (line lock, lock entry, legality, fetch state,
//   monitor) of the T3 request, holds T1 in an atomic's write slot (at_t1_hold; an AtomicCompare
//   puts its dirty step there, at_dw_valid) and adds the
//   ways it protects to the ways a T4 victim selection may not take.
// Latency: a request selected in cycle k (T1) is in T4 in cycle k+3 and in D1 in cycle k+4.
//   init_busy is high from reset until the tag and PLRU sweeps have written every set.
// Handshakes: *_pop take the selected source in T1. Nothing here waits: hazards replay.
module gib_tag_pipe #(
    parameter string         CONFIG     = "datacenter_nvme",
    parameter gib_pkg::cfg_t CFG        = gib_pkg::cfg_by_name(CONFIG),
    parameter int unsigned   BANK_INDEX = 0,
    parameter int unsigned   HIT_DEPTH  = 4,
    parameter int unsigned   SC_DEPTH   = 4,
    parameter int unsigned   FR_CNT_W   = 3
) (
    // Clock and reset
    input logic clk,
    input logic rst_n,
    input logic [gib_pkg::TIME_W-1:0] now,
    // Control and power
    output logic init_busy,
    input gib_pkg::cfg_regs_t regs,
    input logic [CFG.num_ways-1:0] way_live,
    input logic retain,
    input logic [CFG.num_ways-1:0] way_power_en,
    input logic [CFG.num_ways-1:0] shut_pend,
    // Maintenance step unit: pass source, operation kind, outcome at T4
    input logic mt_valid,
    input logic [gib_pkg::LINE_ADDR_W-1:0] mt_line,
    input logic [gib_pkg::MAX_WAYS-1:0] mt_cov,
    output logic mt_pop,
    input gib_pkg::maint_op_e mt_op,
    input logic mt_line_mode,
    input logic mt_init,
    input logic mt_incl,
    input logic mt_fetched,
    input logic mt_eager,
    output gib_bank_pkg::mstep_res_t mres,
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
    input logic rq_snp,
    input gib_pkg::axi_resp_e rq_fresp,
    output logic rq_pop,
    input logic [gib_bank_pkg::RQ_IDX_W:0] rq_free_count,
    input logic sc_valid,
    input gib_bank_pkg::scrub_e sc_kind,
    input gib_pkg::line_req_t sc_req,
    input logic [gib_pkg::MAX_WAYS-1:0] sc_way_oh,
    output logic sc_pop,
    input logic [$clog2(SC_DEPTH+1)-1:0] sc_count,
    // Replay queue: write, free and line lookup at T4
    output logic rqw_valid,
    output logic rqw_has_entry,
    output logic [gib_bank_pkg::RQ_IDX_W-1:0] rqw_idx,
    output gib_pkg::line_req_t rqw_req,
    output gib_bank_pkg::src_e rqw_src,
    output gib_bank_pkg::wait_e rqw_wait,
    output logic rqw_snp,
    output logic [gib_bank_pkg::WAIT_IDX_W-1:0] rqw_wait_idx,
    output logic rqw_lock,
    output logic rqw_trk,
    output logic rqw_trk_new,
    output logic rqf_valid,
    output logic [gib_bank_pkg::RQ_IDX_W-1:0] rqf_idx,
    output logic [gib_pkg::LINE_ADDR_W-1:0] rqc_line,
    output logic rqc_excl_valid,
    output logic [gib_bank_pkg::RQ_IDX_W-1:0] rqc_excl_idx,
    input logic rqc_hit,
    input logic [gib_bank_pkg::RQ_IDX_W-1:0] rqc_idx,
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
    input gib_bank_pkg::bw_block_t bw_block,
    // MSHR file: allocation, merge and fill (T4)
    output logic ma_en,
    output logic ma_install,
    output logic [gib_pkg::cfg_way_w(CFG)-1:0] ma_way,
    input logic [gib_pkg::MSHR_IDX_W-1:0] ma_idx,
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
    input logic mf_no_pf,
    input logic [gib_bank_pkg::TGT_CNT_W-1:0] mf_ntgt,
    // Victim buffer: lookup (T3) and allocation (T4)
    output logic [gib_pkg::LINE_ADDR_W-1:0] vc_line,
    input logic vc_hit,
    input logic [gib_pkg::VB_IDX_W-1:0] vc_idx,
    input logic vc_kept,  // the matching entry is kept (a clean: its line stays valid)
    input logic vc_ready,  // the matching entry's line is in the output line RAM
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
    input logic [1:0] post_rf,
    input logic [$clog2(HIT_DEPTH+1)-1:0] hr_count,
    input logic [$clog2(HIT_DEPTH+1)-1:0] hw_count,
    input logic [FR_CNT_W-1:0] fr_free,
    // Lock: sets of the refetches queued in the scrub queue (looked up with the T3 set)
    output logic [gib_pkg::SET_IDX_W-1:0] lock_set,
    input logic sc_lock_hit,
    // Lock: the line of a refetch waiting in the replay queue (looked up with the T3 line)
    output logic [gib_pkg::LINE_ADDR_W-1:0] rql_line,
    output logic rql_excl_valid,
    output logic [gib_bank_pkg::RQ_IDX_W-1:0] rql_excl_idx,
    input logic rql_hit,
    input logic rql_own,  // the T3 op holds a line-locking entry itself
    // A refetch from the scrub queue is at T4: the requests its set lock turned away may try
    // again (replay queue)
    output logic rf_t4,
    // Atomics and exclusives unit: T1 hold, T3 queries and lock set, T4 victim exclusion,
    // lock cancel, atomic fetch and monitor update
    input logic at_t1_hold,
    input logic at_dw_valid,
    input logic [gib_pkg::LINE_ADDR_W-1:0] at_dw_line,
    input logic at_dw_dirty,
    output gib_pkg::line_req_t t3_req,
    input logic at_lk_hit,
    input logic [gib_bank_pkg::LOCK_ID_W-1:0] at_lk_id,
    input logic at_lk_free,
    input logic at_lk_free_t1,
    output logic at_t1_ok,
    input logic at_legal,
    input logic at_fa_failed,
    input logic at_fa_ready,
    input logic mx_armed,
    output logic at_lk_set_en,
    output logic [CFG.num_ways-1:0] at_lk_way_oh,
    output logic [gib_pkg::cfg_set_w(CFG)-1:0] at_vx_set,
    input logic [CFG.num_ways-1:0] at_vx_ways,
    output logic at_cancel,
    output logic at_fetch,
    output logic mx_arm_en,
    output logic mx_dis_en,
    output logic mx_keep_own,
    output logic [CFG.num_ways-1:0] mx_inv_en,
    output logic [CFG.num_ways-1:0][gib_pkg::LINE_ADDR_W-1:0] mx_inv_line,
    output logic mx_pset_en,
    output logic [gib_pkg::SET_IDX_W-1:0] mx_pset,
    // Snoop unit: line lock and trigger check (T3), locked ways, allocation, entry read and
    // free (T4), update pass request (T1), events (T4)
    output logic [gib_pkg::LINE_ADDR_W-1:0] snp_lk_line,
    input logic snp_lk_hit,
    input logic [gib_pkg::SNP_IDX_W-1:0] snp_lk_idx,
    output logic snp_tg_valid,
    output logic [gib_bank_pkg::RQ_IDX_W-1:0] snp_tg_idx,
    input logic snp_tg_to,
    output logic [gib_pkg::SET_IDX_W-1:0] snp_lw_set,
    input logic [CFG.num_ways-1:0] snp_lw_ways,
    input logic snp_avail,
    input logic [gib_pkg::SNP_IDX_W-1:0] snp_al_idx,
    output logic snp_al_en,
    output logic snp_al_grant,
    output logic snp_al_err,
    output logic [gib_pkg::LINE_ADDR_W-1:0] snp_al_line,
    output logic [gib_pkg::SET_IDX_W-1:0] snp_al_set,
    output logic [gib_pkg::WAY_IDX_W-1:0] snp_al_way,
    output logic [CFG.coh_ports-1:0] snp_al_tgt,
    output gib_pkg::snp_kind_e snp_al_kind,
    output logic [gib_pkg::PORT_IDX_W-1:0] snp_al_port,
    output logic snp_al_trig_valid,
    output logic [gib_bank_pkg::RQ_IDX_W-1:0] snp_al_trig_idx,
    input logic [gib_bank_pkg::RQ_IDX_W-1:0] rq_new_idx,
    output logic [gib_pkg::SNP_IDX_W-1:0] snp_rd_idx,
    input logic [gib_pkg::WAY_IDX_W-1:0] snp_rd_way,
    input logic [CFG.coh_ports-1:0] snp_rd_tgt,
    input logic [CFG.coh_ports-1:0] snp_rd_keep,
    input logic snp_rd_dirty,
    output logic snp_fr_en,
    input logic snp_up_valid,
    input logic [gib_pkg::SNP_IDX_W-1:0] snp_up_idx,
    input logic [gib_pkg::LINE_ADDR_W-1:0] snp_up_line,
    output logic snp_up_pop,
    output logic snp_ev_filtered,
    output logic snp_ev_backinv,
    output logic snp_ev_dperr,
    output logic [gib_pkg::LINE_ADDR_W-1:0] snp_ev_line,
    // To D1, and the T4 request for the MSHR file
    output gib_bank_pkg::op_t d1_op,
    output gib_pkg::line_req_t t4_req,
    output logic [gib_pkg::TIME_W-1:0] t4_now,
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
  // Tag entry fields
  localparam int unsigned EValid = TagW;
  localparam int unsigned EDirty = TagW + 1;

  if (!cfg_check(CFG)) begin : g_cfg_check
    $error("gib_tag_pipe: illegal configuration");
  end

  typedef logic [EntryW-1:0] entry_t;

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
  op_t                    s3_d;  // T3 decision

  // Per-way tag state carried T2 -> T3 -> T4
  entry_t [     Ways-1:0] e3_q;
  entry_t [     Ways-1:0] e4_q;
  logic   [     Ways-1:0] hit3_q;
  logic   [     Ways-1:0] val3_q;  // valid, parity good, not forced invalid
  logic   [     Ways-1:0] inv3_q;  // to invalidate at T4 (parity error or refetch)
  logic   [     Ways-1:0] perr3_q;
  logic   [     Ways-1:0] frc3_q;  // a refetch's way taken out of the hits (invalidate or keep)
  logic   [     Ways-1:0] val4_q;
  logic   [     Ways-1:0] inv4_q;
  logic   [     Ways-1:0] perr4_q;
  logic   [     Ways-1:0] keep4_q;  // a refetch's way kept: written back valid and clean
  logic   [     Ways-1:0] resv4_q;
  logic   [     Ways-1:0] hit4_q;
  logic                   hit_pf4_q;
  logic   [TAG_LAT_W-1:0] hit_lat4_q;
  logic                   mpf4_q;  // merge target MSHR holds a prefetch
  logic   [   TIME_W-1:0] now4_q;  // time of the T3 decision (a demand's access time)
  logic                   stale4_q;  // the T4 op's tag read was stale
  logic                   fetched4_q;  // the T4 atomic re-enters on the line it fetched
  // Set contents at T4 for the tag write: the T1 read, updated by the tag writes of the last
  // two cycles to the same set (only a fill, which never replays, can meet one: a lookup or a
  // scrub whose set was written after its T1 read is stale and writes no tags)
  entry_t [     Ways-1:0] e4_cur;
  entry_t [     Ways-1:0] w_word;  // set contents written this cycle
  entry_t [     Ways-1:0] w1_word_q;
  entry_t [     Ways-1:0] w2_word_q;
  logic   [     SetW-1:0] w1_set_q;
  logic   [     SetW-1:0] w2_set_q;
  logic                   w1_v_q;
  logic                   w2_v_q;
  logic                   lock3;
  logic                   rf_t2_set3;  // a refetch in T2 of the T3 set (behind the T3 op)
  logic                   rf_t4_set3;  // a refetch in T4 of the T3 set (ahead of the T3 op)
  logic                   rf_behind3;  // the T3 op is a refetch with another of its set in T2
  logic                   rf_t2_line3;  // the refetch in T2 is of the T3 line
  logic                   rf_t4_line3;  // the refetch in T4 is of the T3 line
  // Way lockdown: window check results (gib_lock_check)
  logic                   car3;
  logic                   lfill3;
  logic   [     Ways-1:0] win3;
  logic                   car4;
  logic                   lfill4;
  logic   [     Ways-1:0] win4;

  // T3 results
  logic   [     Ways-1:0] hit_oh3;
  logic                   hit_pf3;
  logic   [TAG_LAT_W-1:0] hit_lat3;
  logic                   stale3;
  logic                   rf_keep3;
  logic   [     Ways-1:0] keep3;  // the refetch's way to keep at T4 (if the read is not stale)

  // T4 results: the operation after the T4 decisions and the victim of an allocation
  op_t                    s4_x;
  logic                   go4;
  logic                   install4;
  logic                   v_valid;
  logic                   v_dirty;
  logic                   vict_pf4;

  // Tag array and PLRU
  logic                   ta_rd_en;
  logic   [     SetW-1:0] ta_rd_set;
  entry_t [     Ways-1:0] ta_rd_entry;
  logic   [     Ways-1:0] ta_wr_en;
  logic   [     SetW-1:0] ta_wr_set;
  entry_t [     Ways-1:0] ta_wr_entry;
  logic   [     SetW-1:0] pl_set;
  logic   [     Ways-1:0] pl_allow;
  logic   [     Ways-1:0] pl_invalid;
  logic                   pl_found;
  logic   [     Ways-1:0] pl_victim_oh;
  logic                   pl_upd_en;
  logic   [     WayW-1:0] pl_upd_way;
  logic                   pl_upd_mru;
  logic                   ta_init_busy;
  logic                   pl_init_busy;
  logic                   dr_init_busy;
  // Snoop filter directory: T3 and T4 copies of the set, T4 update
  localparam int unsigned DirW = cfg_dir_entry_w(CFG);
  logic [Ways-1:0][DirW-1:0] dir3;
  logic [Ways-1:0][DirW-1:0] dir4;
  logic                      dir_upd_en;
  logic [Ways-1:0]           dir_upd_mask;
  logic [Ways-1:0][DirW-1:0] dir_upd_entry;
  logic                      admit;

  always_comb begin
    s2_q       = s2_p;
    s2_q.valid = s2_v;
    s3_q       = s3_p;
    s3_q.valid = s3_v;
    s4_q       = s4_p;
    s4_q.valid = s4_v;
  end

  gib_tag_array #(
      .CFG(CFG)
  ) u_tag_array (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_en       (ta_rd_en),
      .rd_set      (ta_rd_set),
      .rd_entry    (ta_rd_entry),
      .wr_en       (ta_wr_en),
      .wr_set      (ta_wr_set),
      .wr_entry    (ta_wr_entry),
      .cur_entry   (e4_cur),
      .init_busy   (ta_init_busy),
      .retain      (retain),
      .way_power_en(way_power_en)
  );

  gib_plru #(
      .CFG(CFG)
  ) u_plru (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_busy(pl_init_busy),
      .retain   (retain),
      .rd_en    (ta_rd_en),
      .rd_set   (ta_rd_set),
      .sel_set  (pl_set),
      .allow    (pl_allow),
      .invalid  (pl_invalid),
      .found    (pl_found),
      .victim_oh(pl_victim_oh),
      .upd_en   (pl_upd_en),
      .upd_set  (pl_set),
      .upd_way  (pl_upd_way),
      .upd_mru  (pl_upd_mru)
  );

  gib_snp_dir #(
      .CFG(CFG)
  ) u_snp_dir (
      .clk      (clk),
      .rst_n    (rst_n),
      .init_busy(dr_init_busy),
      .retain   (retain),
      .rd_en    (ta_rd_en),
      .rd_set   (ta_rd_set),
      .dir3     (dir3),
      .dir4     (dir4),
      .upd_en   (dir_upd_en),
      .upd_set  (pl_set),
      .upd_mask (dir_upd_mask),
      .upd_entry(dir_upd_entry)
  );

  assign init_busy = ta_init_busy || pl_init_busy || dr_init_busy;

  // ---------------------------------------------------------------------------------------
  // T1: input selection and tag read
  // ---------------------------------------------------------------------------------------
  gib_tag_select #(
      .CFG     (CFG),
      .SC_DEPTH(SC_DEPTH),
      .FR_CNT_W(FR_CNT_W)
  ) u_select (
      .init_busy    (init_busy),
      .hold         (at_t1_hold),
      .at_free_t1   (at_lk_free_t1),
      .at_ok        (at_t1_ok),
      .dw_valid     (at_dw_valid),
      .dw_line      (at_dw_line),
      .s2_op        (s2_q),
      .s3_op        (s3_q),
      .s4_op        (s4_q),
      .post_rf      (post_rf),
      .fr_free      (fr_free),
      .fq_valid     (fq_valid),
      .fq_idx       (fq_idx),
      .fq_resp      (fq_resp),
      .fq_lat       (fq_lat),
      .fq_line      (fq_line),
      .fq_pop       (fq_pop),
      .rq_valid     (rq_valid),
      .rq_idx       (rq_idx),
      .rq_req       (rq_req),
      .rq_src       (rq_src),
      .rq_snp       (rq_snp),
      .rq_fresp     (rq_fresp),
      .rq_pop       (rq_pop),
      .rq_free_count(rq_free_count),
      .sc_valid     (sc_valid),
      .sc_kind      (sc_kind),
      .sc_req       (sc_req),
      .sc_way_oh    (sc_way_oh),
      .sc_pop       (sc_pop),
      .sc_count     (sc_count),
      .nq_valid     (nq_valid),
      .nq_req       (nq_req),
      .nq_pop       (nq_pop),
      .pq_valid     (pq_valid),
      .pq_req       (pq_req),
      .pq_pop       (pq_pop),
      .mt_valid     (mt_valid),
      .mt_line      (mt_line),
      .mt_cov       (mt_cov),
      .mt_pop       (mt_pop),
      .up_valid     (snp_up_valid),
      .up_idx       (snp_up_idx),
      .up_line      (snp_up_line),
      .up_pop       (snp_up_pop),
      .t1_op        (t1),
      .admit        (admit),
      .ta_rd_en     (ta_rd_en),
      .ta_rd_set    (ta_rd_set)
  );

  // ---------------------------------------------------------------------------------------
  // T2: parity check and tag compare on all ways
  // ---------------------------------------------------------------------------------------
  logic [Ways-1:0] par_ok2;
  logic [Ways-1:0] val2;
  logic [Ways-1:0] hit2;
  logic [Ways-1:0] force2;
  logic [Ways-1:0] perr2;
  logic [TagW-1:0] tag2;

  assign tag2 = TagW'(tag_of(CFG, s2_q.req.line_addr));

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) begin
      par_ok2[w] = !(^ta_rd_entry[w]);
      val2[w] = way_live[w] && par_ok2[w] && ta_rd_entry[w][EValid];
      hit2[w] = val2[w] && (ta_rd_entry[w][TagW-1:0] == tag2);
      // A refetch invalidates its way while the line there is still clean, or, for a write,
      // dirty by the write's own T4 (the line stays locked until then); a refetch replayed
      // after a stale tag read holds a replay entry and no way: it takes the hit way. A refetch
      // that kept its way for a snoop entry (snooped) wrote it back clean: a dirty line there
      // holds an L1's data written by an update pass, which replaced the uncorrectable word
      force2[w] = (s2_q.src == SRC_REFETCH) && (s2_q.way_oh[w] || s2_q.has_entry) && hit2[w] &&
          (!ta_rd_entry[w][EDirty] || (op_has_wdata(s2_q.req.op) && !s2_q.snooped));
    end
  end

  assign perr2 = way_live & ~par_ok2 & {Ways{src_is_lookup(s2_q.src) || s2_q.src == SRC_SCRUB}};

  always_ff @(posedge clk) begin
    if (s2_v) e3_q <= ta_rd_entry;
  end

  // Window check of way lockdown and cache-as-RAM: T2 compares, registered beside T3 and T4
  gib_lock_check #(
      .CFG(CFG)
  ) u_lock_check (
      .clk     (clk),
      .rst_n   (rst_n),
      .lock    (regs.lock),
      .line2   (s2_q.req.line_addr),
      .part2   (s2_q.req.partition),
      .set2    (SetW'(s2_q.set)),
      .entries2(ta_rd_entry),
      .val3    (val3_q),
      .car3    (car3),
      .lfill3  (lfill3),
      .win3    (win3),
      .car4    (car4),
      .lfill4  (lfill4),
      .win4    (win4)
  );

  // Per-way hit, valid, invalidate and parity flags steer tag writes and events: control
  // state, reset so that no write enable depends on an unknown after reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hit3_q  <= '0;
      val3_q  <= '0;
      perr3_q <= '0;
      inv3_q  <= '0;
      frc3_q  <= '0;
    end else begin
      hit3_q  <= hit2 & ~force2;
      val3_q  <= val2 & ~force2;
      perr3_q <= perr2;
      inv3_q  <= perr2 | force2;
      frc3_q  <= force2;
    end
  end

  // ---------------------------------------------------------------------------------------
  // T3: hit way, hazards, action
  // ---------------------------------------------------------------------------------------
  gib_tag_hazard #(
      .CFG      (CFG),
      .HIT_DEPTH(HIT_DEPTH),
      .SC_DEPTH (SC_DEPTH)
  ) u_hazard (
      .s3_op       (s3_q),
      .hit_ways    (hit3_q),
      .entries     (e3_q),
      .inv_ways    (inv3_q),
      .frc_ways    (frc3_q),
      .car         (car3),
      .dir_ents    (dir3),
      .snp_lk_hit  (snp_lk_hit),
      .snp_lk_idx  (snp_lk_idx),
      .snp_tg_to   (snp_tg_to),
      .coh_en      (regs.snoop.port_en[CFG.coh_ports-1:0]),
      .s4_op       (s4_q),
      .post_sset   (post_sset),
      .post_set    (post_set),
      .post_hr     (post_hr),
      .post_hw     (post_hw),
      .post_rf     (post_rf),
      .hr_count    (hr_count),
      .hw_count    (hw_count),
      .sc_count    (sc_count),
      .lock_hit    (lock3),
      .rf_behind   (rf_behind3),
      .at_lk_hit   (at_lk_hit),
      .at_lk_id    (at_lk_id),
      .at_lk_free  (at_lk_free),
      .at_legal    (at_legal),
      .at_fa_failed(at_fa_failed),
      .at_dw_dirty (at_dw_dirty),
      .mx_armed    (mx_armed),
      .at_lk_set_en(at_lk_set_en),
      .mt_op       (mt_op),
      .mt_line     (mt_line_mode),
      .mt_init     (mt_init),
      .mc_line     (mc_line),
      .mc_set      (mc_set),
      .mc_hit      (mc_hit),
      .mc_idx      (mc_idx),
      .mc_filling  (mc_filling),
      .mc_install  (mc_install),
      .mc_room     (mc_room),
      .vc_line     (vc_line),
      .vc_hit      (vc_hit),
      .vc_idx      (vc_idx),
      .vc_kept     (vc_kept),
      .vc_ready    (vc_ready),
      .s3_dec      (s3_d),
      .hit_oh      (hit_oh3),
      .hit_pf      (hit_pf3),
      .hit_lat     (hit_lat3),
      .stale       (stale3),
      .rf_keep     (rf_keep3)
  );

  assign keep3 = frc3_q & {Ways{rf_keep3}};

  // A stale tag read (older pass to the set) invalidates nothing: the op replays
  always_ff @(posedge clk) begin
    if (s3_v) begin
      e4_q       <= e3_q;
      hit_lat4_q <= hit_lat3;
      now4_q     <= now;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      val4_q     <= '0;
      inv4_q     <= '0;
      perr4_q    <= '0;
      keep4_q    <= '0;
      resv4_q    <= '0;
      hit4_q     <= '0;
      hit_pf4_q  <= 1'b0;
      mpf4_q     <= 1'b0;
      stale4_q   <= 1'b0;
      fetched4_q <= 1'b0;
    end else begin
      stale4_q   <= stale3;
      fetched4_q <= at_fa_ready;
      val4_q     <= val3_q;
      inv4_q     <= inv3_q & ~keep3 & {Ways{!stale3}};
      perr4_q    <= perr3_q & {Ways{!stale3}};
      keep4_q    <= keep3 & {Ways{!stale3}};
      resv4_q    <= mc_resv_ways;
      hit4_q     <= hit_oh3;
      hit_pf4_q  <= hit_pf3;
      mpf4_q     <= mc_pf;
    end
  end

  // ---------------------------------------------------------------------------------------
  // T4: replay order, victim selection, resources, execution, events
  // ---------------------------------------------------------------------------------------
  gib_tag_exec #(
      .CFG       (CFG),
      .BANK_INDEX(BANK_INDEX)
  ) u_exec (
      .s4_op            (s4_q),
      .entries          (e4_q),
      .val_ways         (val4_q),
      .inv_ways         (inv4_q),
      .perr_ways        (perr4_q),
      .keep_ways        (keep4_q),
      .resv_ways        (resv4_q | at_vx_ways),
      .hit_oh           (hit4_q),
      .hit_pf           (hit_pf4_q),
      .stale            (stale4_q),
      .lfill            (lfill4),
      .win_ways         (win4),
      .dir_ents         (dir4),
      .cur_entries      (e4_cur),
      .snp_avail        (snp_avail),
      .snp_al_idx       (snp_al_idx),
      .snp_al_en        (snp_al_en),
      .snp_al_grant     (snp_al_grant),
      .snp_al_err       (snp_al_err),
      .snp_al_line      (snp_al_line),
      .snp_al_way       (snp_al_way),
      .snp_al_tgt       (snp_al_tgt),
      .snp_al_kind      (snp_al_kind),
      .snp_al_trig_valid(snp_al_trig_valid),
      .snp_al_trig_idx  (snp_al_trig_idx),
      .rq_new_idx       (rq_new_idx),
      .snp_lk_ways      (snp_lw_ways),
      .snp_rd_way       (snp_rd_way),
      .snp_rd_tgt       (snp_rd_tgt),
      .snp_rd_keep      (snp_rd_keep),
      .snp_rd_dirty     (snp_rd_dirty),
      .snp_fr_en        (snp_fr_en),
      .dir_upd_en       (dir_upd_en),
      .dir_upd_mask     (dir_upd_mask),
      .dir_upd_entry    (dir_upd_entry),
      .snp_ev_filtered  (snp_ev_filtered),
      .snp_ev_backinv   (snp_ev_backinv),
      .snp_ev_dperr     (snp_ev_dperr),
      .rqw_snp          (rqw_snp),
      .regs             (regs),
      .way_live         (way_live),
      .shut_pend        (shut_pend),
      .mt_op            (mt_op),
      .mt_init          (mt_init),
      .mt_incl          (mt_incl),
      .mt_fetched       (mt_fetched),
      .mt_eager         (mt_eager),
      .mresv_ways       (resv4_q),
      .lock_ways        (at_vx_ways),
      .mres             (mres),
      .rqc_line         (rqc_line),
      .rqc_excl_valid   (rqc_excl_valid),
      .rqc_excl_idx     (rqc_excl_idx),
      .rqc_hit          (rqc_hit),
      .rqc_idx          (rqc_idx),
      .rqw_valid        (rqw_valid),
      .rqw_has_entry    (rqw_has_entry),
      .rqw_idx          (rqw_idx),
      .rqw_req          (rqw_req),
      .rqw_src          (rqw_src),
      .rqw_wait         (rqw_wait),
      .rqw_wait_idx     (rqw_wait_idx),
      .rqw_lock         (rqw_lock),
      .rqw_trk          (rqw_trk),
      .rqw_trk_new      (rqw_trk_new),
      .rqf_valid        (rqf_valid),
      .rqf_idx          (rqf_idx),
      .ta_wr_en         (ta_wr_en),
      .ta_wr_set        (ta_wr_set),
      .ta_wr_entry      (ta_wr_entry),
      .pl_set           (pl_set),
      .pl_allow         (pl_allow),
      .pl_invalid       (pl_invalid),
      .pl_found         (pl_found),
      .pl_victim_oh     (pl_victim_oh),
      .pl_upd_en        (pl_upd_en),
      .pl_upd_way       (pl_upd_way),
      .pl_upd_mru       (pl_upd_mru),
      .mc_free_count    (mc_free_count),
      .bw_block         (bw_block),
      .ma_en            (ma_en),
      .ma_install       (ma_install),
      .ma_way           (ma_way),
      .ma_idx           (ma_idx),
      .mm_en            (mm_en),
      .mm_idx           (mm_idx),
      .mf_en            (mf_en),
      .mf_idx           (mf_idx),
      .mf_line          (mf_line),
      .mf_set           (mf_set),
      .mf_way           (mf_way),
      .mf_install       (mf_install),
      .mf_dirty         (mf_dirty),
      .mf_pf            (mf_pf),
      .mf_insert        (mf_insert),
      .mf_ntgt          (mf_ntgt),
      .vb_avail         (vb_avail),
      .va_en            (va_en),
      .va_line          (va_line),
      .va_idx           (va_idx),
      .da_rd_en         (da_rd_en),
      .da_rd_way_oh     (da_rd_way_oh),
      .da_rd_set        (da_rd_set),
      .d1_op            (d1_op),
      .dec              (s4_x),
      .go               (go4),
      .install          (install4),
      .vict_valid       (v_valid),
      .vict_dirty       (v_dirty),
      .vict_pf          (vict_pf4),
      .dirty_inc        (dirty_inc),
      .dirty_dec        (dirty_dec),
      .at_cancel        (at_cancel),
      .at_fetch         (at_fetch),
      .mx_arm_en        (mx_arm_en),
      .mx_dis_en        (mx_dis_en),
      .mx_keep_own      (mx_keep_own),
      .mx_inv_en        (mx_inv_en),
      .mx_inv_line      (mx_inv_line),
      .mx_pset_en       (mx_pset_en),
      .mx_pset          (mx_pset)
  );

  always_comb begin
    e4_cur = e4_q;
    if (w2_v_q && w2_set_q == ta_wr_set) e4_cur = w2_word_q;
    if (w1_v_q && w1_set_q == ta_wr_set) e4_cur = w1_word_q;
    for (int unsigned w = 0; w < Ways; w++) begin
      w_word[w] = ta_wr_en[w] ? ta_wr_entry[w] : e4_cur[w];
    end
  end

  // The forwarded words carry tag state (valid, dirty) into every tag write of their set and
  // are reset with their valid bits: the selects above are by w1_v_q and w2_v_q, but a netlist
  // started from unknown values would otherwise carry unknown set numbers and entries through
  // the optimized select logic into the other ways of the first tag write after reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w1_v_q    <= 1'b0;
      w2_v_q    <= 1'b0;
      w1_word_q <= '0;
      w1_set_q  <= '0;
      w2_word_q <= '0;
      w2_set_q  <= '0;
    end else begin
      w1_v_q <= (ta_wr_en != '0) && !init_busy;
      w2_v_q <= w1_v_q;
      if (ta_wr_en != '0) begin
        w1_word_q <= w_word;
        w1_set_q  <= ta_wr_set;
      end
      if (w1_v_q) begin
        w2_word_q <= w1_word_q;
        w2_set_q  <= w1_set_q;
      end
    end
  end

  assign t4_req       = s4_q.req;

  // Snoop unit: T3 line lock and trigger check, T4 set, entry and allocation fields
  assign snp_lk_line  = s3_q.req.line_addr;
  assign snp_tg_valid = s3_q.valid && s3_q.has_entry;
  assign snp_tg_idx   = s3_q.rq_idx;
  assign snp_lw_set   = s4_q.set;
  assign snp_rd_idx   = s4_q.snp_idx;
  assign snp_al_set   = s4_q.set;
  assign snp_al_port  = s4_q.req.port;
  assign snp_ev_line  = s4_q.req.line_addr;

  // Atomics unit: the T3 request and hit way (lock set), the T4 set (victim exclusion)
  assign t3_req       = s3_q.req;
  assign at_lk_way_oh = hit_oh3;
  assign at_vx_set    = SetW'(s4_q.set);
  assign t4_now       = now4_q;

  gib_tag_event #(
      .CFG       (CFG),
      .BANK_INDEX(BANK_INDEX)
  ) u_event (
      .now              (now4_q),
      .s4_op            (s4_q),
      .act              (s4_x.act),
      .go               (go4),
      .install          (install4),
      .vict_pf          (vict_pf4),
      .vict_line        (va_line),
      .hit_pf           (hit_pf4_q),
      .hit_lat          (hit_lat4_q),
      .merge_pf         (mpf4_q),
      .fetched          (fetched4_q),
      .perr_ways        (perr4_q),
      .mf_line          (mf_line),
      .mf_pf            (mf_pf),
      .mf_pc            (mf_pc),
      .mf_part          (mf_part),
      .mf_t_alloc       (mf_t_alloc),
      .mf_no_pf         (mf_no_pf),
      .pfe_valid        (pfe_valid),
      .pfe              (pfe),
      .pfe_useless_valid(pfe_useless_valid),
      .pfe_useless      (pfe_useless),
      .err_valid        (err_valid),
      .err              (err),
      .perf             (perf)
  );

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

  // Stage payloads (datapath, no reset), written only with a valid operation; the valid bits
  // above are the only control state
  always_ff @(posedge clk) begin
    if (t1.valid) s2_p <= t1;
    if (s2_v) s3_p <= s2_q;
    if (s3_d.valid) s4_p <= s3_d;
  end

  // Locks (below): a refetch in T2 or T4 of the T3 set; the line lock is looked up with the T3
  // line, leaving out the op's own entry, so that the refetch itself is not stopped by it
  assign rf_t2_set3 = s2_q.valid && s2_q.src == SRC_REFETCH && s2_q.set == s3_q.set;
  assign rf_t4_set3 = s4_q.valid && s4_q.src == SRC_REFETCH && s4_q.set == s3_q.set;
  assign rf_t2_line3 = s2_q.req.line_addr == s3_q.req.line_addr;
  assign rf_t4_line3 = s4_q.req.line_addr == s3_q.req.line_addr;
  assign rql_line = s3_q.req.line_addr;
  assign rql_excl_valid = s3_q.has_entry;
  assign rql_excl_idx = s3_q.rq_idx;

  assign busy = s2_q.valid || s3_q.valid || s4_q.valid;

  // Lock: a refetch in the T3 set is queued (scrub queue) or in T2; one in T1 is still seen
  // in the scrub queue, which it leaves at the end of the cycle. A refetch in T4 locks the set
  // too (one whose tag read was stale invalidates nothing there and replays), and one waiting
  // in the replay queue locks its line (rql_hit), from the cycle after its T4 until its entry
  // is freed. Between two refetches of a set the one ahead goes first: a refetch in T3 is not
  // turned away by one behind it in T2 (else two refetches that each stay refetches, a stale
  // one and one keeping a way an L1 holds, would turn each other away at every pass); it acts
  // on its own way but allocates nothing while that one's line, another line of the set, may
  // still be dirty by its write's own T4 (rf_behind3: it replays unless it snoops first).
  // Among the requests of one line that hold line-locking entries the line locks' age order
  // alone decides (rql_hit), so a refetch of that line in T2 or T4 does not lock them: an
  // older entry would otherwise wait for that refetch's free while the refetch waits behind
  // its line lock
  assign lock_set = s3_q.set;
  assign rf_behind3 = rf_t2_set3 && !rf_t2_line3 && s3_q.src == SRC_REFETCH;
  assign lock3 = sc_lock_hit || rql_hit || (rf_t4_set3 && !(rql_own && rf_t4_line3)) ||
      (rf_t2_set3 && s3_q.src != SRC_REFETCH && !(rql_own && rf_t2_line3));
  // A refetch from the scrub queue (no replay entry yet) at T4 ends the set lock it held from
  // its scrub queue entry to its T4; a refetch replayed from the replay queue ends its locks
  // when T4 frees its entry, which the replay queue sees itself. Refetches that replay and are
  // turned away again therefore wake no one: no two waiting refetches can keep waking each
  // other, so every wake-up follows a scrub queue pop or a freed entry.
  assign rf_t4 = s4_q.valid && s4_q.src == SRC_REFETCH && !s4_q.has_entry;

  // The admission decision and the T4 outcome are observed by the bound checker and coverage
  logic unused;
  assign unused = ^{admit, s4_x, v_valid, v_dirty, car4, lfill3, win3};

endmodule
