// gib_bank: one cache bank: input queues, tag pipeline, arrays, MSHRs, victim buffer, replay.
//
// Function: line requests enter a credited demand or prefetch queue (gib_bank_in) as headers;
//   write data goes into the write data buffer (gib_bank_wdb, its own credits). Pipeline T1-T4
//   (gib_tag_pipe, with the tag array and PLRU), D1-D2 (gib_bank_post), D3 data write
//   (gib_data_array); MSHR file, victim buffer, replay queue, response buffers (gib_bank_rsp).
//   The atomics and exclusives unit (gib_atomic_unit) locks the line of an atomic at T3,
//   computes the new line from the atomic's D2 and stages its write at A3 (three cycles after
//   D2, in a slot that T1 leaves free), and holds the exclusive monitor (looked up at T3,
//   updated at T4; arms go to the other banks on excl_arm_o). The step unit gib_bank_maint
//   runs maint_i's operations as step passes in the tag pipeline (after scrubs, before new
//   requests). Error (data ECC, tag parity) and prefetch events leave gib_bank_evt one a cycle.
//   Snoop filter: directory in the tag pipeline, snoop and grant entries in gib_snp_unit.
// Latency: req_i.valid in cycle k -> T1 in k (empty queue) -> read hit half 0 on rd_ret_o in
//   k+6, half 1 in k+7; an atomic hit answers like a read hit and writes its line in k+9.
//   Credit pulse one cycle after removal, write data credit one cycle after the buffer entry
//   is freed.
// Handshakes: req_i credited (request and write data credits); rd_ret_o, wr_done_o, miss_o,
//   wb_o valid/ready; fill_i, wb_done_i, excl_arm_i valid only. pf_event_o, err_o, perf_o,
//   excl_arm_o registered pulses; pwr.idle, pwr.clean registered; pwr.init_busy in the sweep.
module gib_bank #(
    parameter string         CONFIG     = "datacenter_nvme",
    parameter gib_pkg::cfg_t CFG        = gib_pkg::cfg_by_name(CONFIG),
    parameter int unsigned   BANK_INDEX = 0
) (
    // Clock and reset
    input  logic                                                       clk,
    input  logic                                                       rst_n,
    input  logic                  [               gib_pkg::TIME_W-1:0] now,
    // Requests from the crossbar
           gib_bank_req_if.bank                                        req_i,
    // Responses
           gib_rd_ret_if.src                                           rd_ret_o,
           gib_wr_done_if.src                                          wr_done_o,
    // Memory interface
           gib_miss_req_if.src                                         miss_o,
           gib_fill_if.dst                                             fill_i,
           gib_wb_if.src                                               wb_o,
           gib_mem_wr_done_if.dst                                      wb_done_i,
    output logic                                                       vb_high_water,
    // Write-back batching (gib_mem_sr): hold and eager permission in, victim status out
    input  logic                                                       wb_hold,
    input  logic                                                       eager_ok,
    output logic                                                       vb_queued,
    output logic                                                       vb_level,
    output logic                                                       vb_forced,
    output logic                                                       vb_probe,
    output logic                                                       vb_full,
    output logic                  [$clog2(gib_pkg::MAX_VICTIMS+1)-1:0] vb_held_inc,
    output logic                  [$clog2(gib_pkg::MAX_VICTIMS+1)-1:0] vb_held_cnt,
    // Victim entries in use (allocated until their write response), for a clean's completion
    output logic                  [          gib_pkg::MAX_VICTIMS-1:0] vb_in_use,
    output logic                                                       eager_wrote,
    // An eager pass may be offered: a direct wake cause of the bank's clock gate
    output logic                                                       eager_wake,
    // Prefetcher events
           gib_pf_event_if.src                                         pf_event_o,
    // Maintenance engine
           gib_maint_if.bank                                           maint_i,
    // Power and configuration
           gib_pwr_bank_if.bank                                        pwr,
           gib_cfg_if.unit                                             cfg,
    // Errors and performance events
           gib_err_if.src                                              err_o,
           gib_perf_if.src                                             perf_o,
    // Snoop filter: snoop requests out, snoop responses and read acknowledges in, events
           gib_snp_req_if.src                                          snp_req_o,
           gib_snp_rsp_if.dst                                          snp_rsp_i,
           gib_snp_stat_if.src                                         snp_stat_o,
    // Exclusive monitor: this bank's arm events to the other banks, every bank's events in
    // (this bank's own element is ignored)
           gib_excl_arm_if.src                                         excl_arm_o,
           gib_excl_arm_if.dst                                         excl_arm_i   [CFG.num_banks]
);

  import gib_pkg::*;
  import gib_bank_pkg::*;

  localparam int unsigned Ways = CFG.num_ways;
  localparam int unsigned SetW = cfg_set_w(CFG);
  localparam int unsigned WayW = cfg_way_w(CFG);
  localparam int unsigned HitDepth = 4;  // hit read and hit write response buffers, lines
  localparam int unsigned HitCntW = $clog2(HitDepth + 1);
  localparam int unsigned ScDepth = 4;  // scrub queue: one entry per read hit in T3-D2
  localparam int unsigned ScCntW = $clog2(ScDepth + 1);
  localparam int unsigned FrDepth = 4;  // fill response buffer: fills with targets, lines
  localparam int unsigned FrCntW = $clog2(FrDepth + 1);
  localparam int unsigned LockEntries = 2;  // atomics unit line locks (one atomic a 4 cycles)
  localparam int unsigned ErrDepth = 4;  // error event FIFO entries (a FIFO of four)
  localparam int unsigned PfeDepth = 8;  // prefetch event FIFO entries

  if (!cfg_check(
          CFG
      ) || (CFG.replay_depth > MAX_REPLAY) || (BANK_INDEX >= CFG.num_banks)) begin : g_cfg_check
    $error("gib_bank: illegal configuration");
  end

  // ---------------------------------------------------------------------------------------
  // Input queues
  // ---------------------------------------------------------------------------------------
  logic                        nq_valid;
  line_req_t                   nq_req;
  logic                        nq_pop;
  logic                        nq_empty;
  logic                        pq_valid;
  line_req_t                   pq_req;
  logic                        pq_pop;
  logic                        pq_empty;
  // Write data buffer
  logic        [WDB_IDX_W-1:0] wdb_alloc_idx;
  logic                        wdb_rd_en;
  logic        [WDB_IDX_W-1:0] wdb_rd_idx;
  line_wdata_t                 wdb_data;
  logic                        wdb_free_en;
  logic        [WDB_IDX_W-1:0] wdb_free_idx;
  logic                        wdb_empty;

  gib_bank_wdb #(
      .CFG(CFG)
  ) u_wdb (
      .clk       (clk),
      .rst_n     (rst_n),
      .alloc_en  (req_i.valid && op_has_wdata(req_i.flit.op)),
      .alloc_data(req_i.wdata),
      .alloc_idx (wdb_alloc_idx),
      .rd_en     (wdb_rd_en),
      .rd_idx    (wdb_rd_idx),
      .rd_data   (wdb_data),
      .free_en   (wdb_free_en),
      .free_idx  (wdb_free_idx),
      .wd_credit (req_i.wd_credit),
      .empty     (wdb_empty),
      .retain    (pwr.retain)
  );

  gib_bank_in #(
      .CFG(CFG)
  ) u_in (
      .clk     (clk),
      .rst_n   (rst_n),
      .req_i   (req_i),
      .wdb_idx (wdb_alloc_idx),
      .nq_valid(nq_valid),
      .nq_req  (nq_req),
      .nq_pop  (nq_pop),
      .nq_empty(nq_empty),
      .pq_valid(pq_valid),
      .pq_req  (pq_req),
      .pq_pop  (pq_pop),
      .pq_empty(pq_empty)
  );

  // ---------------------------------------------------------------------------------------
  // Interconnect between the submodules
  // ---------------------------------------------------------------------------------------
  logic [Ways-1:0] way_live;
  logic            init_busy;
  logic [Ways-1:0] way_off;  // shut down by maintenance: ignored by lookups, not allocated
  logic [Ways-1:0] shut_pend;  // shutdown in progress: not allocated

  assign way_live = pwr.way_power_en[Ways-1:0] & {Ways{!pwr.retain}} & ~way_off;

  // Maintenance step unit
  logic                                                       mt_valid;
  logic       [             LINE_ADDR_W-1:0]                  mt_line;
  logic       [                MAX_WAYS-1:0]                  mt_cov;
  maint_op_e                                                  mt_op;
  logic                                                       mt_line_mode;
  logic                                                       mt_init;
  logic                                                       mt_incl;
  logic                                                       mt_fetched;
  mstep_res_t                                                 mres;
  mstep_res_t                                                 bm_mres;  // to the step unit
  logic                                                       bm_mt_pop;
  logic                                                       bm_req_ready;
  logic                                                       tp_mt_valid;  // to T1
  logic       [             LINE_ADDR_W-1:0]                  tp_mt_line;
  logic       [                MAX_WAYS-1:0]                  tp_mt_cov;
  logic                                                       tp_mt_pop;
  maint_op_e                                                  tp_mt_op;
  logic                                                       tp_mt_line_mode;
  logic                                                       tp_mt_init;
  logic                                                       tp_mt_incl;
  logic                                                       tp_mt_fetched;
  logic                                                       ea_inflight;
  logic                                                       ea_in_pipe;
  logic                                                       ea_t4;
  logic                                                       mt_busy;
  logic       [               MAX_MSHRS-1:0]                  mshr_resv;
  logic       [               MAX_MSHRS-1:0][  SET_IDX_W-1:0] mshr_resv_set;
  logic       [               MAX_MSHRS-1:0][  WAY_IDX_W-1:0] mshr_resv_way;

  // Replay queue
  logic                                                       rq_valid;
  logic       [                RQ_IDX_W-1:0]                  rq_idx;
  line_req_t                                                  rq_req;
  src_e                                                       rq_src;
  logic                                                       rq_pop;
  logic       [                  RQ_IDX_W:0]                  rq_free_count;
  logic                                                       rq_empty;
  logic                                                       rqw_valid;
  logic                                                       rqw_has_entry;
  logic       [                RQ_IDX_W-1:0]                  rqw_idx;
  line_req_t                                                  rqw_req;
  src_e                                                       rqw_src;
  wait_e                                                      rqw_wait;
  logic                                                       rqw_snp;
  logic                                                       rq_snp;
  axi_resp_e                                                  rq_fresp;
  logic                                                       rqw_trk;
  logic                                                       rqw_trk_new;
  logic                                                       rq_mshr_fail;
  axi_resp_e                                                  rq_mshr_fail_resp;
  logic       [              WAIT_IDX_W-1:0]                  rqw_wait_idx;
  logic                                                       rqw_lock;
  logic       [             LINE_ADDR_W-1:0]                  rql_line;
  logic                                                       rql_excl_valid;
  logic       [                RQ_IDX_W-1:0]                  rql_excl_idx;
  logic                                                       rql_hit;
  logic                                                       rf_t4;
  logic                                                       rql_own;
  logic                                                       rqf_valid;
  logic       [                RQ_IDX_W-1:0]                  rqf_idx;
  logic       [             LINE_ADDR_W-1:0]                  rqc_line;
  logic                                                       rqc_excl_valid;
  logic       [                RQ_IDX_W-1:0]                  rqc_excl_idx;
  logic                                                       rqc_hit;
  logic       [                RQ_IDX_W-1:0]                  rqc_idx;
  // Scrub register
  logic                                                       sc_valid;
  scrub_e                                                     sc_kind;
  line_req_t                                                  sc_req;
  logic       [                MAX_WAYS-1:0]                  sc_way_oh;
  logic                                                       sc_pop;
  logic       [                  ScCntW-1:0]                  sc_count;
  // MSHR file
  logic       [             LINE_ADDR_W-1:0]                  mc_line;
  logic       [                    SetW-1:0]                  mc_set;
  logic                                                       mc_hit;
  logic       [              MSHR_IDX_W-1:0]                  mc_idx;
  logic                                                       mc_filling;
  logic                                                       mc_install;
  logic                                                       mc_room;
  logic                                                       mc_pf;
  logic       [                    Ways-1:0]                  mc_resv_ways;
  logic       [                         4:0]                  mc_free_count;
  bw_block_t                                                  bw_block;
  logic                                                       ma_en;
  logic                                                       ma_install;
  logic       [                    WayW-1:0]                  ma_way;
  logic       [              MSHR_IDX_W-1:0]                  ma_idx;
  logic                                                       mm_en;
  logic       [              MSHR_IDX_W-1:0]                  mm_idx;
  logic                                                       mf_en;
  logic       [              MSHR_IDX_W-1:0]                  mf_idx;
  logic       [             LINE_ADDR_W-1:0]                  mf_line;
  logic       [                    SetW-1:0]                  mf_set;
  logic       [                    WayW-1:0]                  mf_way;
  logic                                                       mf_install;
  logic                                                       mf_dirty;
  logic                                                       mf_pf;
  insert_e                                                    mf_insert;
  logic       [                    PC_W-1:0]                  mf_pc;
  logic       [              PART_IDX_W-1:0]                  mf_part;
  logic       [                  TIME_W-1:0]                  mf_t_alloc;
  logic                                                       mf_no_pf;
  logic       [               TGT_CNT_W-1:0]                  mf_ntgt;
  mshr_tgt_t  [                MAX_TGTS-1:0]                  mf_tgts;
  logic                                                       ms_rd_en;
  logic       [              MSHR_IDX_W-1:0]                  ms_rd_idx;
  logic                                                       ms_wr_en;
  logic       [              MSHR_IDX_W-1:0]                  ms_wr_idx;
  logic       [               LINE_BITS-1:0]                  fill_line;
  logic                                                       fq_valid;
  logic       [              MSHR_IDX_W-1:0]                  fq_idx;
  axi_resp_e                                                  fq_resp;
  logic       [                  TIME_W-1:0]                  fq_lat;
  logic       [             LINE_ADDR_W-1:0]                  fq_line;
  logic                                                       fq_pop;
  logic                                                       fq_overflow;
  logic       [               MAX_MSHRS-1:0]                  mshr_valid;
  logic       [               MAX_MSHRS-1:0]                  mshr_release;
  // Victim buffer
  logic       [             LINE_ADDR_W-1:0]                  vc_line;
  logic                                                       vc_hit;
  logic       [                VB_IDX_W-1:0]                  vc_idx;
  logic                                                       vc_kept;
  logic                                                       vc_ready;
  logic                                                       vs_rd_en;
  logic       [                VB_IDX_W-1:0]                  vs_rd_idx;
  logic       [             MAX_VICTIMS-1:0]                  vb_kept_q;
  logic                                                       vb_avail;
  logic                                                       va_en;
  logic       [             LINE_ADDR_W-1:0]                  va_line;
  logic       [                VB_IDX_W-1:0]                  va_idx;
  logic                                                       vd_en;
  logic       [                VB_IDX_W-1:0]                  vd_idx;
  logic       [               LINE_BITS-1:0]                  vd_data;
  logic       [          WORDS_PER_LINE-1:0]                  vd_poison;
  logic       [             MAX_VICTIMS-1:0]                  vb_valid;
  logic       [             MAX_VICTIMS-1:0]                  vb_free;
  logic       [   $clog2(MAX_VICTIMS+1)-1:0]                  vb_count;
  logic                                                       vb_sent;
  logic                                                       vb_rd_req;
  logic       [                VB_IDX_W-1:0]                  vb_rd_idx;
  logic                                                       vb_rd_gnt;
  logic       [LINE_BITS+WORDS_PER_LINE-1:0]                  vb_rd_data;
  // Data array
  logic                                                       da_rd_en;
  logic       [                    Ways-1:0]                  da_rd_way_oh;
  logic       [                    SetW-1:0]                  da_rd_set;
  logic       [               LINE_BITS-1:0]                  da_data;
  logic       [          WORDS_PER_LINE-1:0]                  da_single;
  logic       [          WORDS_PER_LINE-1:0]                  da_double;
  logic       [          WORDS_PER_LINE-1:0][ECC_CHECK_W-1:0] da_syndrome;
  logic                                                       st_en;
  logic       [                    Ways-1:0]                  st_way_oh;
  logic       [                    SetW-1:0]                  st_set;
  logic                                                       st_merge;
  logic       [               LINE_BITS-1:0]                  st_data;
  logic       [              LINE_BYTES-1:0]                  st_strb;
  logic       [                    Ways-1:0]                  da_ram_ce;
  logic       [                    Ways-1:0]                  da_ram_we;
  // Post stages and responses
  op_t                                                        d1_op;
  line_req_t                                                  t4_req;
  logic       [                  TIME_W-1:0]                  t4_now;
  logic       [                         1:0]                  post_sset;
  logic       [                         1:0][  SET_IDX_W-1:0] post_set;
  logic       [                         1:0]                  post_hr;
  logic       [                         1:0]                  post_hw;
  logic       [                         1:0]                  post_rf;
  logic       [                         1:0]                  post_fill;
  logic       [               SET_IDX_W-1:0]                  lock_set;
  logic                                                       sc_lock_hit;
  logic                                                       fl_wr;
  logic       [               LINE_BITS-1:0]                  fl_data;
  logic       [                  FrCntW-1:0]                  fr_free;
  logic                                                       hr_push;
  logic       [              PORT_IDX_W-1:0]                  hr_port;
  logic       [                 RSLOT_W-1:0]                  hr_slot;
  logic       [                         3:0][ AXI_RESP_W-1:0] hr_resp;
  logic       [                         1:0]                  hr_halves;
  logic                                                       hr_first;
  logic       [               LINE_BITS-1:0]                  hr_data;
  logic                                                       hr_vb;
  logic       [                VB_IDX_W-1:0]                  hr_vb_idx;
  logic       [                 HitCntW-1:0]                  hr_count;
  logic                                                       hw_push;
  logic       [              PORT_IDX_W-1:0]                  hw_port;
  logic       [                 WSLOT_W-1:0]                  hw_slot;
  axi_resp_e                                                  hw_resp;
  logic       [                 HitCntW-1:0]                  hw_count;
  logic                                                       fd_push;
  // Events
  logic                                                       pfe_valid;
  pf_event_t                                                  pfe;
  logic                                                       pfe_useless_valid;
  pf_event_t                                                  pfe_useless;
  logic                                                       tp_err_valid;
  err_event_t                                                 tp_err;
  logic                                                       ecc_err_valid;
  err_event_t                                                 ecc_err;
  bank_perf_t                                                 tp_perf;
  logic                                                       dirty_inc;
  logic                                                       dirty_dec;
  logic                                                       tp_busy;
  logic                                                       post_busy;
  logic                                                       refetch_d2;
  logic                                                       rsp_busy;
  // Atomics and exclusives unit
  line_req_t                                                  t3_req;
  logic                                                       at_t1_hold;
  logic                                                       at_lk_hit;
  logic                                                       at_lk_free;
  logic                                                       at_lk_free_t1;
  logic                                                       at_t1_ok;
  logic                                                       at_legal;
  logic                                                       at_fa_failed;
  logic                                                       at_fa_ready;
  logic                                                       mx_armed;
  logic                                                       at_lk_set_en;
  logic       [                    Ways-1:0]                  at_lk_way_oh;
  logic       [                    SetW-1:0]                  at_vx_set;
  logic       [                    Ways-1:0]                  at_vx_ways;
  logic                                                       at_cancel;
  logic                                                       at_fetch;
  logic                                                       mx_arm_en;
  logic                                                       mx_dis_en;
  logic                                                       mx_keep_own;
  logic       [                    Ways-1:0]                  mx_inv_en;
  logic       [                    Ways-1:0][LINE_ADDR_W-1:0] mx_inv_line;
  logic                                                       mx_pset_en;
  logic       [               SET_IDX_W-1:0]                  mx_pset;
  logic       [           CFG.num_banks-1:0]                  mx_xc_valid;
  logic       [           CFG.num_banks-1:0][ PORT_IDX_W-1:0] mx_xc_port;
  logic       [           CFG.num_banks-1:0][      SID_W-1:0] mx_xc_id;
  logic                                                       ex_valid;
  logic                                                       ex_exec;
  line_req_t                                                  ex_req;
  logic                                                       at_wr_en;
  logic       [                    SetW-1:0]                  at_wr_set;
  logic       [                    Ways-1:0]                  at_wr_way_oh;
  logic       [               LINE_BITS-1:0]                  at_wr_data;
  logic                                                       at_lock_release;
  logic       [                LOCK_IDS-1:0]                  at_lock_rel_id;
  logic       [                LOCK_IDS-1:0]                  at_lock_held_id;
  logic       [               LOCK_ID_W-1:0]                  at_lk_id;
  logic                                                       at_dw_valid;
  logic       [             LINE_ADDR_W-1:0]                  at_dw_line;
  logic                                                       at_dw_dirty;
  logic                                                       at_busy;
  logic       [                    Ways-1:0]                  mf_way_oh;
  // Write staging of the post stages (the atomics unit's A3 write takes the empty D2 slot)
  logic                                                       pst_en;
  logic       [                    Ways-1:0]                  pst_way_oh;
  logic       [                    SetW-1:0]                  pst_set;
  logic                                                       pst_merge;
  logic       [               LINE_BITS-1:0]                  pst_data;
  logic       [              LINE_BYTES-1:0]                  pst_strb;

  // Snoop filter: snoop unit <-> tag pipeline, replay queue, post stages
  logic                                                       snp_busy;
  logic       [             LINE_ADDR_W-1:0]                  snp_lk_line;
  logic                                                       snp_lk_hit;
  logic       [               SNP_IDX_W-1:0]                  snp_lk_idx;
  logic                                                       snp_tg_valid;
  logic       [                RQ_IDX_W-1:0]                  snp_tg_idx;
  logic                                                       snp_tg_to;
  logic       [               SET_IDX_W-1:0]                  snp_lw_set;
  logic       [                    Ways-1:0]                  snp_lw_ways;
  logic                                                       snp_avail;
  logic       [               SNP_IDX_W-1:0]                  snp_al_idx;
  logic                                                       snp_al_en;
  logic                                                       snp_al_grant;
  logic                                                       snp_al_err;
  logic       [             LINE_ADDR_W-1:0]                  snp_al_line;
  logic       [               SET_IDX_W-1:0]                  snp_al_set;
  logic       [               WAY_IDX_W-1:0]                  snp_al_way;
  logic       [           CFG.coh_ports-1:0]                  snp_al_tgt;
  snp_kind_e                                                  snp_al_kind;
  logic       [              PORT_IDX_W-1:0]                  snp_al_port;
  logic                                                       snp_al_trig_valid;
  logic       [                RQ_IDX_W-1:0]                  snp_al_trig_idx;
  logic       [                RQ_IDX_W-1:0]                  rq_new_idx;
  logic       [               SNP_IDX_W-1:0]                  snp_rd_idx;
  logic       [               WAY_IDX_W-1:0]                  snp_rd_way;
  logic       [           CFG.coh_ports-1:0]                  snp_rd_tgt;
  logic       [           CFG.coh_ports-1:0]                  snp_rd_keep;
  logic                                                       snp_rd_dirty;
  logic                                                       snp_fr_en;
  logic                                                       snp_up_valid;
  logic       [               SNP_IDX_W-1:0]                  snp_up_idx;
  logic       [             LINE_ADDR_W-1:0]                  snp_up_line;
  logic                                                       snp_up_pop;
  logic                                                       snp_ev_filtered;
  logic                                                       snp_ev_backinv;
  logic                                                       snp_ev_dperr;
  logic       [             LINE_ADDR_W-1:0]                  snp_ev_line;
  logic       [               SNP_IDX_W-1:0]                  snp_dd_idx;
  logic       [               LINE_BITS-1:0]                  snp_dd_data;
  logic       [          WORDS_PER_LINE-1:0]                  snp_dd_poison;
  logic                                                       snp_gc_en;
  logic       [               SNP_IDX_W-1:0]                  snp_gc_idx;
  logic       [                 MAX_SNP-1:0]                  snp_wake;
  logic       [                 MAX_SNP-1:0]                  snp_held;
  logic       [          WORDS_PER_LINE-1:0]                  pst_poison;

  // ---------------------------------------------------------------------------------------
  // Submodules
  // ---------------------------------------------------------------------------------------
  // Room for a replayed response: both hit buffers and the scrub queue (a read hit's reserve)
  logic                                                       rsp_avail;
  assign rsp_avail = (hr_count < HitCntW'(HitDepth)) && (hw_count < HitCntW'(HitDepth)) &&
      (sc_count < ScCntW'(ScDepth));

  // A fill at T4 that answered a memory error (the MSHR it releases failed): the tracking reads
  // waiting for it are answered with its response, SLVERR unless DECERR
  assign rq_mshr_fail = mf_en && d1_op.fill_resp != RESP_OKAY;
  assign rq_mshr_fail_resp = (d1_op.fill_resp == RESP_DECERR) ? RESP_DECERR : RESP_SLVERR;

  gib_replay_queue #(
      .CFG(CFG)
  ) u_replay_q (
      .clk           (clk),
      .rst_n         (rst_n),
      .wr_valid      (rqw_valid),
      .wr_has_entry  (rqw_has_entry),
      .wr_idx        (rqw_idx),
      .wr_req        (rqw_req),
      .wr_src        (rqw_src),
      .wr_wait       (rqw_wait),
      .wr_wait_idx   (rqw_wait_idx),
      .wr_lock       (rqw_lock),
      .wr_snp        (rqw_snp),
      .wr_trk        (rqw_trk),
      .wr_trk_new    (rqw_trk_new),
      .free_valid    (rqf_valid),
      .free_idx      (rqf_idx),
      .cam_line      (rqc_line),
      .cam_excl_valid(rqc_excl_valid),
      .cam_excl_idx  (rqc_excl_idx),
      .cam_hit       (rqc_hit),
      .cam_idx       (rqc_idx),
      .lk_line       (rql_line),
      .lk_excl_valid (rql_excl_valid),
      .lk_excl_idx   (rql_excl_idx),
      .lk_hit        (rql_hit),
      .lk_own        (rql_own),
      .out_valid     (rq_valid),
      .out_ready     (rq_pop),
      .out_idx       (rq_idx),
      .out_req       (rq_req),
      .out_src       (rq_src),
      .out_snp       (rq_snp),
      .out_fresp     (rq_fresp),
      .mshr_release  (mshr_release),
      .mshr_fail     (rq_mshr_fail),
      .mshr_fail_resp(rq_mshr_fail_resp),
      .mshr_valid    (mshr_valid),
      .mshr_avail    (mc_free_count != '0),
      .mshr_soon     (fq_pop),
      .vb_free       (vb_free),
      .vb_valid      (vb_valid),
      .vb_avail      (vb_avail),
      .rsp_avail     (rsp_avail),
      .atomic_ok     (at_t1_ok),
      .lock_release  (at_lock_rel_id),
      .lock_held     (at_lock_held_id),
      .bw_open       (~bw_block.dem),
      .snp_wake      (snp_wake),
      .snp_held      (snp_held),
      .snp_avail     (snp_avail),
      .rf_t4         (rf_t4),
      .new_entry     (rq_new_idx),
      .free_count    (rq_free_count),
      .empty         (rq_empty)
  );

  gib_tag_pipe #(
      .CFG       (CFG),
      .BANK_INDEX(BANK_INDEX),
      .HIT_DEPTH (HitDepth),
      .SC_DEPTH  (ScDepth),
      .FR_CNT_W  (FrCntW)
  ) u_tag_pipe (
      .clk              (clk),
      .rst_n            (rst_n),
      .now              (now),
      .init_busy        (init_busy),
      .regs             (cfg.regs),
      .way_live         (way_live),
      .retain           (pwr.retain),
      .way_power_en     (pwr.way_power_en[Ways-1:0]),
      .shut_pend        (shut_pend),
      .mt_valid         (tp_mt_valid),
      .mt_line          (tp_mt_line),
      .mt_cov           (tp_mt_cov),
      .mt_pop           (tp_mt_pop),
      .mt_op            (tp_mt_op),
      .mt_line_mode     (tp_mt_line_mode),
      .mt_init          (tp_mt_init),
      .mt_incl          (tp_mt_incl),
      .mt_fetched       (tp_mt_fetched),
      .mt_eager         (ea_t4),
      .mres             (mres),
      .nq_valid         (nq_valid),
      .nq_req           (nq_req),
      .nq_pop           (nq_pop),
      .pq_valid         (pq_valid),
      .pq_req           (pq_req),
      .pq_pop           (pq_pop),
      .fq_valid         (fq_valid),
      .fq_idx           (fq_idx),
      .fq_resp          (fq_resp),
      .fq_lat           (fq_lat),
      .fq_line          (fq_line),
      .fq_pop           (fq_pop),
      .rq_valid         (rq_valid),
      .rq_idx           (rq_idx),
      .rq_req           (rq_req),
      .rq_src           (rq_src),
      .rq_snp           (rq_snp),
      .rq_fresp         (rq_fresp),
      .rq_pop           (rq_pop),
      .rq_free_count    (rq_free_count),
      .sc_valid         (sc_valid),
      .sc_kind          (sc_kind),
      .sc_req           (sc_req),
      .sc_way_oh        (sc_way_oh),
      .sc_pop           (sc_pop),
      .sc_count         (sc_count),
      .rqw_valid        (rqw_valid),
      .rqw_has_entry    (rqw_has_entry),
      .rqw_idx          (rqw_idx),
      .rqw_req          (rqw_req),
      .rqw_src          (rqw_src),
      .rqw_wait         (rqw_wait),
      .rqw_snp          (rqw_snp),
      .rqw_wait_idx     (rqw_wait_idx),
      .rqw_lock         (rqw_lock),
      .rqw_trk          (rqw_trk),
      .rqw_trk_new      (rqw_trk_new),
      .rqf_valid        (rqf_valid),
      .rqf_idx          (rqf_idx),
      .rqc_line         (rqc_line),
      .rqc_excl_valid   (rqc_excl_valid),
      .rqc_excl_idx     (rqc_excl_idx),
      .rqc_hit          (rqc_hit),
      .rqc_idx          (rqc_idx),
      .mc_line          (mc_line),
      .mc_set           (mc_set),
      .mc_hit           (mc_hit),
      .mc_idx           (mc_idx),
      .mc_filling       (mc_filling),
      .mc_install       (mc_install),
      .mc_room          (mc_room),
      .mc_pf            (mc_pf),
      .mc_resv_ways     (mc_resv_ways),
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
      .mf_pc            (mf_pc),
      .mf_part          (mf_part),
      .mf_t_alloc       (mf_t_alloc),
      .mf_no_pf         (mf_no_pf),
      .mf_ntgt          (mf_ntgt),
      .vc_line          (vc_line),
      .vc_hit           (vc_hit),
      .vc_idx           (vc_idx),
      .vc_kept          (vc_kept),
      .vc_ready         (vc_ready),
      .vb_avail         (vb_avail),
      .va_en            (va_en),
      .va_line          (va_line),
      .va_idx           (va_idx),
      .da_rd_en         (da_rd_en),
      .da_rd_way_oh     (da_rd_way_oh),
      .da_rd_set        (da_rd_set),
      .post_sset        (post_sset),
      .post_set         (post_set),
      .post_hr          (post_hr),
      .post_hw          (post_hw),
      .post_rf          (post_rf),
      .hr_count         (hr_count),
      .hw_count         (hw_count),
      .fr_free          (fr_free),
      .lock_set         (lock_set),
      .sc_lock_hit      (sc_lock_hit),
      .rql_line         (rql_line),
      .rql_excl_valid   (rql_excl_valid),
      .rql_excl_idx     (rql_excl_idx),
      .rql_hit          (rql_hit),
      .rql_own          (rql_own),
      .rf_t4            (rf_t4),
      .at_t1_hold       (at_t1_hold),
      .at_dw_valid      (at_dw_valid),
      .at_dw_line       (at_dw_line),
      .at_dw_dirty      (at_dw_dirty),
      .t3_req           (t3_req),
      .at_lk_hit        (at_lk_hit),
      .at_lk_id         (at_lk_id),
      .at_lk_free       (at_lk_free),
      .at_lk_free_t1    (at_lk_free_t1),
      .at_t1_ok         (at_t1_ok),
      .at_legal         (at_legal),
      .at_fa_failed     (at_fa_failed),
      .at_fa_ready      (at_fa_ready),
      .mx_armed         (mx_armed),
      .at_lk_set_en     (at_lk_set_en),
      .at_lk_way_oh     (at_lk_way_oh),
      .at_vx_set        (at_vx_set),
      .at_vx_ways       (at_vx_ways),
      .at_cancel        (at_cancel),
      .at_fetch         (at_fetch),
      .mx_arm_en        (mx_arm_en),
      .mx_dis_en        (mx_dis_en),
      .mx_keep_own      (mx_keep_own),
      .mx_inv_en        (mx_inv_en),
      .mx_inv_line      (mx_inv_line),
      .mx_pset_en       (mx_pset_en),
      .mx_pset          (mx_pset),
      .snp_lk_line      (snp_lk_line),
      .snp_lk_hit       (snp_lk_hit),
      .snp_lk_idx       (snp_lk_idx),
      .snp_tg_valid     (snp_tg_valid),
      .snp_tg_idx       (snp_tg_idx),
      .snp_tg_to        (snp_tg_to),
      .snp_lw_set       (snp_lw_set),
      .snp_lw_ways      (snp_lw_ways),
      .snp_avail        (snp_avail),
      .snp_al_idx       (snp_al_idx),
      .snp_al_en        (snp_al_en),
      .snp_al_grant     (snp_al_grant),
      .snp_al_err       (snp_al_err),
      .snp_al_line      (snp_al_line),
      .snp_al_set       (snp_al_set),
      .snp_al_way       (snp_al_way),
      .snp_al_tgt       (snp_al_tgt),
      .snp_al_kind      (snp_al_kind),
      .snp_al_port      (snp_al_port),
      .snp_al_trig_valid(snp_al_trig_valid),
      .snp_al_trig_idx  (snp_al_trig_idx),
      .rq_new_idx       (rq_new_idx),
      .snp_rd_idx       (snp_rd_idx),
      .snp_rd_way       (snp_rd_way),
      .snp_rd_tgt       (snp_rd_tgt),
      .snp_rd_keep      (snp_rd_keep),
      .snp_rd_dirty     (snp_rd_dirty),
      .snp_fr_en        (snp_fr_en),
      .snp_up_valid     (snp_up_valid),
      .snp_up_idx       (snp_up_idx),
      .snp_up_line      (snp_up_line),
      .snp_up_pop       (snp_up_pop),
      .snp_ev_filtered  (snp_ev_filtered),
      .snp_ev_backinv   (snp_ev_backinv),
      .snp_ev_dperr     (snp_ev_dperr),
      .snp_ev_line      (snp_ev_line),
      .d1_op            (d1_op),
      .t4_req           (t4_req),
      .t4_now           (t4_now),
      .pfe_valid        (pfe_valid),
      .pfe              (pfe),
      .pfe_useless_valid(pfe_useless_valid),
      .pfe_useless      (pfe_useless),
      .err_valid        (tp_err_valid),
      .err              (tp_err),
      .perf             (tp_perf),
      .dirty_inc        (dirty_inc),
      .dirty_dec        (dirty_dec),
      .busy             (tp_busy)
  );

  gib_mshr_file #(
      .CFG       (CFG),
      .BANK_INDEX(BANK_INDEX)
  ) u_mshr (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (now),
      .mc_line      (mc_line),
      .mc_set       (mc_set),
      .mc_hit       (mc_hit),
      .mc_idx       (mc_idx),
      .mc_filling   (mc_filling),
      .mc_install   (mc_install),
      .mc_room      (mc_room),
      .mc_pf        (mc_pf),
      .mc_resv_ways (mc_resv_ways),
      .mc_free_count(mc_free_count),
      .t4_req       (t4_req),
      .t4_now       (t4_now),
      .t4_set       (SetW'(d1_op.set)),
      .ma_en        (ma_en),
      .ma_install   (ma_install),
      .ma_way       (ma_way),
      .ma_idx       (ma_idx),
      .mm_en        (mm_en),
      .mm_idx       (mm_idx),
      .fill_i       (fill_i),
      .fq_valid     (fq_valid),
      .fq_idx       (fq_idx),
      .fq_resp      (fq_resp),
      .fq_lat       (fq_lat),
      .fq_line      (fq_line),
      .fq_pop       (fq_pop),
      .fq_overflow  (fq_overflow),
      .mf_en        (mf_en),
      .mf_idx       (mf_idx),
      .mf_line      (mf_line),
      .mf_set       (mf_set),
      .mf_way       (mf_way),
      .mf_install   (mf_install),
      .mf_dirty     (mf_dirty),
      .mf_pf        (mf_pf),
      .mf_insert    (mf_insert),
      .mf_pc        (mf_pc),
      .mf_part      (mf_part),
      .mf_t_alloc   (mf_t_alloc),
      .mf_no_pf     (mf_no_pf),
      .mf_ntgt      (mf_ntgt),
      .mf_tgts      (mf_tgts),
      .dr_en        (ms_rd_en),
      .dr_idx       (ms_rd_idx),
      .dw_en        (ms_wr_en),
      .dw_idx       (ms_wr_idx),
      .dw_data      (wdb_data),
      .fill_line    (fill_line),
      .miss_o       (miss_o),
      .bw_cfg       (cfg.regs.bwreg),
      .bw_block     (bw_block),
      .valid_vec    (mshr_valid),
      .release_vec  (mshr_release),
      .resv_vec     (mshr_resv),
      .resv_set     (mshr_resv_set),
      .resv_way     (mshr_resv_way),
      .retain       (pwr.retain)
  );

  // Kept victim entries: an entry allocated by a maintenance clean (MOP_CLEAN) leaves its line
  // valid and clean in the cache with the same data as the entry, so read hits to the line do
  // not wait for the entry's write response (T3, gib_tag_hazard); writes, atomics and misses to
  // the line still do, so no newer copy and no memory read of the line passes the writeback.
  // Set and cleared with the entry's allocation at T4, in the same edge as the entry becomes
  // visible to the lookups; an entry not kept (an eviction, a clean-invalidate) is as before.
  // The kind is T4's (tp_mt_op): an eager pass is a clean whatever operation the step unit last
  // held. A read that misses in the tags is answered from any entry's line (ACT_VB_READ).
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      vb_kept_q <= '0;
    end else if (va_en) begin
      vb_kept_q[va_idx] <= mres.valid && (tp_mt_op == MOP_CLEAN);
    end
  end

  assign vc_kept = vb_kept_q[vc_idx];

  // A read answered from a victim entry's line (ACT_VB_READ) pins the entry from its T4 until
  // the response buffers read that line out of the output line RAM
  gib_victim_buffer #(
      .CFG       (CFG),
      .BANK_INDEX(BANK_INDEX),
      .SERVE_MAX (HitDepth)
  ) u_victim (
      .clk        (clk),
      .rst_n      (rst_n),
      .cam_line   (vc_line),
      .cam_hit    (vc_hit),
      .cam_idx    (vc_idx),
      .cam_ready  (vc_ready),
      .pin_en     (d1_op.valid && d1_op.act == ACT_VB_READ),
      .pin_idx    (d1_op.vb_idx),
      .unpin_en   (vs_rd_en),
      .unpin_idx  (vs_rd_idx),
      .avail      (vb_avail),
      .alloc_en   (va_en),
      .alloc_line (va_line),
      .alloc_part (t4_req.partition),
      .alloc_attr (!mres.valid),
      .alloc_hold (!mres.valid || ea_t4),
      .alloc_idx  (va_idx),
      .data_en    (vd_en),
      .data_idx   (vd_idx),
      .rd_req     (vb_rd_req),
      .rd_idx     (vb_rd_idx),
      .rd_gnt     (vb_rd_gnt),
      .rd_data    (vb_rd_data),
      .wb_o       (wb_o),
      .wb_done_i  (wb_done_i),
      .high_water (vb_high_water),
      .valid_vec  (vb_valid),
      .free_vec   (vb_free),
      .count      (vb_count),
      .wb_sent    (vb_sent),
      .wb_hold    (wb_hold),
      .batch_level(cfg.regs.wbatch.level),
      .probe_en   (rqw_valid && rqw_wait == WAIT_VB),
      .probe_idx  (VB_IDX_W'(rqw_wait_idx)),
      .queued     (vb_queued),
      .level_q    (vb_level),
      .forced_q   (vb_forced),
      .probe_q    (vb_probe),
      .full_q     (vb_full),
      .held_inc_q (vb_held_inc),
      .held_cnt_q (vb_held_cnt)
  );

  // ---------------------------------------------------------------------------------------
  // Eager write-back: idle-slot clean passes beside the maintenance step unit's passes. While
  // an eager pass is offered or in T2-T4 the maintenance interface takes no operation, so the
  // operation kind that T3 and T4 read is the eager pass's, and its outcome is not reported.
  // ---------------------------------------------------------------------------------------
  logic                   ea_valid;
  logic [LINE_ADDR_W-1:0] ea_line;
  logic                   ea_pop;

  gib_bank_eager #(
      .CFG       (CFG),
      .BANK_INDEX(BANK_INDEX)
  ) u_eager (
      .clk        (clk),
      .rst_n      (rst_n),
      .eager_ok   (eager_ok),
      .interval   (cfg.regs.wbatch.eager_interval),
      .alloc_en   (ma_en),
      .alloc_set  (d1_op.set),
      .maint_busy (mt_busy),
      .maint_req  (maint_i.req_valid),
      .maint_pass (mt_valid),
      .demand_wait(nq_valid || pq_valid),
      .vb_count   (vb_count),
      .ea_valid   (ea_valid),
      .ea_line    (ea_line),
      .ea_pop     (ea_pop),
      .inflight   (ea_inflight),
      .in_pipe    (ea_in_pipe),
      .ea_t4      (ea_t4),
      .wake       (eager_wake),
      .t4_wrote   (mres.valid && mres.done && mres.wb),
      .wrote_q    (eager_wrote)
  );

  // One assignment per signal: the step unit's next pass (mt_valid) follows the T4 result
  // (mres), and T3 and T4 read the operation (tp_mt_op), so one block computing both would be
  // a false combinational loop for the simulator. The operation kind is read only in T3 and
  // T4, so it follows the eager pass's registered T2-T4 flag (an offer enters at T1 only when
  // no pass of the maintenance interface is in flight): no path runs from the offer, which
  // follows mt_valid, into T4's decision.
  assign tp_mt_valid     = mt_valid || ea_valid;
  assign tp_mt_line      = mt_valid ? mt_line : ea_line;
  assign tp_mt_cov       = mt_valid ? mt_cov : '1;
  assign bm_mt_pop       = tp_mt_pop && mt_valid;
  assign ea_pop          = tp_mt_pop && !mt_valid;
  assign tp_mt_op        = ea_in_pipe ? MOP_CLEAN : mt_op;
  assign tp_mt_line_mode = mt_line_mode && !ea_in_pipe;
  assign tp_mt_init      = mt_init && !ea_in_pipe;
  assign tp_mt_incl      = mt_incl && !ea_in_pipe;
  assign tp_mt_fetched   = mt_fetched && !ea_in_pipe;
  always_comb begin
    bm_mres       = mres;
    bm_mres.valid = mres.valid && !ea_t4;
  end
  assign maint_i.req_ready = bm_req_ready && !ea_inflight;

  gib_data_array #(
      .CFG(CFG)
  ) u_data_array (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_en       (da_rd_en),
      .rd_way_oh   (da_rd_way_oh),
      .rd_set      (da_rd_set),
      .rd_data     (da_data),
      .rd_single   (da_single),
      .rd_double   (da_double),
      .rd_syndrome (da_syndrome),
      .st_en       (st_en),
      .st_way_oh   (st_way_oh),
      .st_set      (st_set),
      .st_merge    (st_merge),
      .st_data     (st_data),
      .st_strb     (st_strb),
      .st_poison   (pst_poison & {WORDS_PER_LINE{!at_wr_en}}),
      .retain      (pwr.retain),
      .way_power_en(pwr.way_power_en[Ways-1:0]),
      .ram_ce      (da_ram_ce),
      .ram_we      (da_ram_we)
  );

  gib_bank_post #(
      .CFG       (CFG),
      .BANK_INDEX(BANK_INDEX),
      .SC_DEPTH  (ScDepth)
  ) u_post (
      .clk          (clk),
      .rst_n        (rst_n),
      .d1_op        (d1_op),
      .da_data      (da_data),
      .da_single    (da_single),
      .da_double    (da_double),
      .da_syndrome  (da_syndrome),
      .st_en        (pst_en),
      .st_way_oh    (pst_way_oh),
      .st_set       (pst_set),
      .st_merge     (pst_merge),
      .st_data      (pst_data),
      .st_strb      (pst_strb),
      .st_poison    (pst_poison),
      .snp_dd_idx   (snp_dd_idx),
      .snp_dd_data  (snp_dd_data),
      .snp_dd_poison(snp_dd_poison),
      .wdb_rd_en    (wdb_rd_en),
      .wdb_rd_idx   (wdb_rd_idx),
      .wdb_data     (wdb_data),
      .wdb_free_en  (wdb_free_en),
      .wdb_free_idx (wdb_free_idx),
      .ms_rd_en     (ms_rd_en),
      .ms_rd_idx    (ms_rd_idx),
      .ms_wr_en     (ms_wr_en),
      .ms_wr_idx    (ms_wr_idx),
      .fill_line    (fill_line),
      .post_sset    (post_sset),
      .post_set     (post_set),
      .post_hr      (post_hr),
      .post_hw      (post_hw),
      .post_rf      (post_rf),
      .post_fill    (post_fill),
      .hr_push      (hr_push),
      .hr_port      (hr_port),
      .hr_slot      (hr_slot),
      .hr_resp      (hr_resp),
      .hr_halves    (hr_halves),
      .hr_first     (hr_first),
      .hr_data      (hr_data),
      .hr_vb        (hr_vb),
      .hr_vb_idx    (hr_vb_idx),
      .hw_push      (hw_push),
      .hw_port      (hw_port),
      .hw_slot      (hw_slot),
      .hw_resp      (hw_resp),
      .fl_wr        (fl_wr),
      .fl_data      (fl_data),
      .vd_en        (vd_en),
      .vd_idx       (vd_idx),
      .vd_data      (vd_data),
      .vd_poison    (vd_poison),
      .sc_valid     (sc_valid),
      .sc_kind      (sc_kind),
      .sc_req       (sc_req),
      .sc_way_oh    (sc_way_oh),
      .sc_pop       (sc_pop),
      .sc_count     (sc_count),
      .lock_set     (lock_set),
      .lock_hit     (sc_lock_hit),
      .err_valid    (ecc_err_valid),
      .err          (ecc_err),
      .ex_valid     (ex_valid),
      .ex_exec      (ex_exec),
      .ex_req       (ex_req),
      .gc_en        (snp_gc_en),
      .gc_idx       (snp_gc_idx),
      .refetch_d2   (refetch_d2),
      .busy         (post_busy)
  );

  assign fd_push   = mf_en && (mf_ntgt != '0);

  // Data array write staging: the D2 pass, or an atomic's A3 write. T1 was idle three cycles
  // after the atomic's T3 (its tag write bubble), so no pass is in D2 when the unit writes.
  assign st_en     = pst_en || at_wr_en;
  assign st_way_oh = at_wr_en ? at_wr_way_oh : pst_way_oh;
  assign st_set    = at_wr_en ? at_wr_set : pst_set;
  assign st_merge  = pst_merge && !at_wr_en;
  assign st_data   = at_wr_en ? at_wr_data : pst_data;
  assign st_strb   = at_wr_en ? '1 : pst_strb;

  // ---------------------------------------------------------------------------------------
  // Atomics and exclusives unit
  // ---------------------------------------------------------------------------------------
  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) mf_way_oh[w] = (mf_way == WayW'(w));
  end

  // Arm events of every bank (the monitor ignores this bank's own element)
  for (genvar b = 0; b < CFG.num_banks; b++) begin : g_excl_arm_in
    assign mx_xc_valid[b] = excl_arm_i[b].valid;
    assign mx_xc_port[b]  = excl_arm_i[b].port;
    assign mx_xc_id[b]    = excl_arm_i[b].axi_id;
  end

  // The monitor's granule is the line: an armed {port, ID} succeeds with an exclusive write
  // anywhere in the line (Interfaces, exclusive accesses in a line request)
  gib_atomic_unit #(
      .CFG              (CFG),
      .LOCK_ENTRIES     (LockEntries),
      .EXCL_MATCH_ACCESS(1'b0),
      .BANK_INDEX       (BANK_INDEX)
  ) u_atomic (
      .clk         (clk),
      .rst_n       (rst_n),
      .chk_req     (t3_req),
      .chk_legal   (at_legal),
      .lk_line     (t3_req.line_addr),
      .lk_is_atomic(t3_req.op == OP_ATOMIC),
      .lk_wdb_idx  (t3_req.wdb_idx),
      .lk_hit      (at_lk_hit),
      .lk_hit_id   (at_lk_id),
      .lk_free     (at_lk_free),
      .lk_free_t1  (at_lk_free_t1),
      .fa_failed   (at_fa_failed),
      .fa_ready    (at_fa_ready),
      .lk_set_en   (at_lk_set_en),
      .lk_set      (SetW'(lock_set)),
      .lk_way_oh   (at_lk_way_oh),
      .vx_set      (at_vx_set),
      .vx_ways     (at_vx_ways),
      .t4_cancel   (at_cancel),
      .fa_alloc_en (at_fetch),
      .fa_wdb_idx  (t4_req.wdb_idx),
      .fa_mshr     (ma_idx),
      .fa_line     (t4_req.line_addr),
      .fr_en       (mf_en),
      .fr_mshr     (mf_idx),
      .fr_err      (!(mf_install && d1_op.fill_resp == RESP_OKAY)),
      .fr_way_oh   (mf_way_oh),
      .mx_lu_port  (t3_req.port),
      .mx_lu_id    (t3_req.axi_id),
      .mx_lu_line  (t3_req.line_addr),
      .mx_lu_first (t3_req.byte_first),
      .mx_lu_last  (t3_req.byte_last),
      .mx_lu_size  (t3_req.size),
      .mx_armed    (mx_armed),
      .mx_arm_en   (mx_arm_en),
      .mx_dis_en   (mx_dis_en),
      .mx_keep_own (mx_keep_own),
      .mx_port     (t4_req.port),
      .mx_id       (t4_req.axi_id),
      .mx_line     (t4_req.line_addr),
      .mx_first    (t4_req.byte_first),
      .mx_last     (t4_req.byte_last),
      .mx_size     (t4_req.size),
      .mx_inv_en   (mx_inv_en),
      .mx_inv_line (mx_inv_line),
      .mx_pset_en  (mx_pset_en),
      .mx_pset     (mx_pset),
      .mx_xa_valid (excl_arm_o.valid),
      .mx_xa_port  (excl_arm_o.port),
      .mx_xa_id    (excl_arm_o.axi_id),
      .mx_xc_valid (mx_xc_valid),
      .mx_xc_port  (mx_xc_port),
      .mx_xc_id    (mx_xc_id),
      .wdb_free_en (wdb_free_en),
      .wdb_free_idx(wdb_free_idx),
      .ex_valid    (ex_valid),
      .ex_exec     (ex_exec),
      .ex_req      (ex_req),
      .ex_line     (da_data),
      .ex_wdata    (wdb_data),
      .t1_hold     (at_t1_hold),
      .dw_valid    (at_dw_valid),
      .dw_line     (at_dw_line),
      .dw_dirty    (at_dw_dirty),
      .wr_en       (at_wr_en),
      .wr_set      (at_wr_set),
      .wr_way_oh   (at_wr_way_oh),
      .wr_data     (at_wr_data),
      .lock_release(at_lock_release),
      .lock_rel_id (at_lock_rel_id),
      .lock_held_id(at_lock_held_id),
      .busy        (at_busy)
  );

  gib_bank_rsp #(
      .CFG      (CFG),
      .HIT_DEPTH(HitDepth),
      .FR_DEPTH (FrDepth)
  ) u_rsp (
      .clk       (clk),
      .rst_n     (rst_n),
      .hr_push   (hr_push),
      .hr_port   (hr_port),
      .hr_slot   (hr_slot),
      .hr_resp   (hr_resp),
      .hr_halves (hr_halves),
      .hr_first  (hr_first),
      .hr_data   (hr_data),
      .hr_vb     (hr_vb),
      .hr_vb_idx (hr_vb_idx),
      .hr_count  (hr_count),
      .hw_push   (hw_push),
      .hw_port   (hw_port),
      .hw_slot   (hw_slot),
      .hw_resp   (hw_resp),
      .hw_count  (hw_count),
      .fd_push   (fd_push),
      .fd_ntgt   (mf_ntgt),
      .fd_tgts   (mf_tgts),
      .fd_resp   (d1_op.fill_resp),
      .fl_wr     (fl_wr),
      .fl_data   (fl_data),
      .fr_free   (fr_free),
      .vd_en     (vd_en),
      .vd_idx    (vd_idx),
      .vd_data   (vd_data),
      .vd_poison (vd_poison),
      .vb_rd_req (vb_rd_req),
      .vb_rd_idx (vb_rd_idx),
      .vb_rd_gnt (vb_rd_gnt),
      .vb_rd_data(vb_rd_data),
      .vs_rd_en  (vs_rd_en),
      .vs_rd_idx (vs_rd_idx),
      .retain    (pwr.retain),
      .rd_ret_o  (rd_ret_o),
      .wr_done_o (wr_done_o),
      .busy      (rsp_busy)
  );

  // ---------------------------------------------------------------------------------------
  // Events, power status, maintenance
  // ---------------------------------------------------------------------------------------
  logic evt_empty;
  logic idle_q;
  logic mt_set_pend;  // a step pass of the set that T4 writes is still to come

  gib_bank_evt #(
      .CFG      (CFG),
      .PFE_DEPTH(PfeDepth),
      .ERR_DEPTH(ErrDepth)
  ) u_evt (
      .clk              (clk),
      .rst_n            (rst_n),
      .pfe_valid        (pfe_valid),
      .pfe              (pfe),
      .pfe_useless_valid(pfe_useless_valid),
      .pfe_useless      (pfe_useless),
      .tp_err_valid     (tp_err_valid),
      .tp_err           (tp_err),
      .tp_perf          (tp_perf),
      .dirty_inc        (dirty_inc),
      .dirty_dec        (dirty_dec),
      .ecc_err_valid    (ecc_err_valid),
      .ecc_err          (ecc_err),
      .wb_sent          (vb_sent),
      .hit_cancel       (refetch_d2),
      .maint_take       (maint_i.req_valid && maint_i.req_ready),
      .maint_take_sweep (maint_i.req.scope == MSCOPE_BANK_SWEEP),
      .maint_done       (maint_i.done_valid),
      .maint_done_locked(maint_i.done.locked),
      .maint_set_pend   (mt_set_pend),
      .car_en           (cfg.regs.lock.car_en),
      .pf_event_o       (pf_event_o),
      .err_o            (err_o),
      .perf_o           (perf_o),
      .clean            (pwr.clean),
      .empty            (evt_empty)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_q <= 1'b0;
    end else begin
      idle_q <= nq_empty && pq_empty && !req_i.valid && !tp_busy && !post_busy && rq_empty &&
          (mshr_valid == '0) && !fq_valid && (vb_count == '0) && !rsp_busy && !init_busy &&
          evt_empty && wdb_empty && !at_busy && !mt_busy && !snp_busy && !excl_arm_o.valid;
    end
  end

  assign pwr.idle      = idle_q;
  assign vb_in_use     = vb_valid;
  assign pwr.init_busy = init_busy;

  gib_bank_maint #(
      .CFG       (CFG),
      .BANK_INDEX(BANK_INDEX)
  ) u_maint (
      .clk          (clk),
      .rst_n        (rst_n),
      .req_valid    (maint_i.req_valid && !ea_inflight),
      .req          (maint_i.req),
      .req_ready    (bm_req_ready),
      .done_valid   (maint_i.done_valid),
      .done         (maint_i.done),
      .mt_valid     (mt_valid),
      .mt_line      (mt_line),
      .mt_cov       (mt_cov),
      .mt_pop       (bm_mt_pop),
      .dq_wait      (nq_valid),
      .mt_op        (mt_op),
      .mt_line_mode (mt_line_mode),
      .mt_init      (mt_init),
      .mt_incl      (mt_incl),
      .mt_fetched   (mt_fetched),
      .mres         (bm_mres),
      .t4_set       (d1_op.set),
      .t4_set_pend  (mt_set_pend),
      .mshr_valid   (mshr_valid),
      .resv_vec     (mshr_resv),
      .resv_set     (mshr_resv_set),
      .resv_way     (mshr_resv_way),
      .vb_valid     (vb_valid),
      .vb_avail     (vb_avail),
      .ecc_err_valid(ecc_err_valid),
      .ecc_err      (ecc_err),
      .shut_pend    (shut_pend),
      .way_off      (way_off),
      .busy         (mt_busy)
  );

  // ---------------------------------------------------------------------------------------
  // Snoop filter: snoop and grant entries (the directory is in the tag pipeline)
  // ---------------------------------------------------------------------------------------
  gib_snp_unit #(
      .CFG       (CFG),
      .BANK_INDEX(BANK_INDEX)
  ) u_snp (
      .clk          (clk),
      .rst_n        (rst_n),
      .timeout      (cfg.regs.snoop.timeout),
      .al_avail     (snp_avail),
      .al_idx       (snp_al_idx),
      .al_en        (snp_al_en),
      .al_grant     (snp_al_grant),
      .al_err       (snp_al_err),
      .al_line      (snp_al_line),
      .al_set       (snp_al_set),
      .al_way       (snp_al_way),
      .al_tgt       (snp_al_tgt),
      .al_kind      (snp_al_kind),
      .al_port      (snp_al_port),
      .al_trig_valid(snp_al_trig_valid),
      .al_trig_idx  (snp_al_trig_idx),
      .lk_line      (snp_lk_line),
      .lk_hit       (snp_lk_hit),
      .lk_idx       (snp_lk_idx),
      .tg_valid     (snp_tg_valid),
      .tg_idx       (snp_tg_idx),
      .tg_timeout   (snp_tg_to),
      .tc_en        (rqf_valid),
      .tc_idx       (rqf_idx),
      .lw_set       (snp_lw_set),
      .lw_ways      (snp_lw_ways),
      .up_valid     (snp_up_valid),
      .up_idx       (snp_up_idx),
      .up_line      (snp_up_line),
      .up_pop       (snp_up_pop),
      .rd_idx       (snp_rd_idx),
      .rd_way       (snp_rd_way),
      .rd_tgt       (snp_rd_tgt),
      .rd_keep      (snp_rd_keep),
      .rd_dirty     (snp_rd_dirty),
      .dd_idx       (snp_dd_idx),
      .dd_data      (snp_dd_data),
      .dd_poison    (snp_dd_poison),
      .fr_en        (snp_fr_en),
      .fr_idx       (snp_rd_idx),
      .gc_en        (snp_gc_en),
      .gc_idx       (snp_gc_idx),
      .wake         (snp_wake),
      .held         (snp_held),
      .ev_filtered  (snp_ev_filtered),
      .ev_backinv   (snp_ev_backinv),
      .ev_dperr     (snp_ev_dperr),
      .ev_line      (snp_ev_line),
      .snp_req_o    (snp_req_o),
      .snp_rsp_i    (snp_rsp_i),
      .snp_stat_o   (snp_stat_o),
      .busy         (snp_busy)
  );

  logic unused;
  // fq_overflow and da_ram_* are observed by the bound checkers
  // at_lock_release: the replay queue is woken per lock by at_lock_rel_id
  assign unused = ^{fq_overflow, da_ram_ce, da_ram_we, post_fill, at_lock_release};

endmodule
