// gib_bank: one cache bank: input queues, tag pipeline, arrays, MSHRs, victim buffer, replay.
//
// Function: line requests enter a credited demand or prefetch queue (gib_bank_in). Pipeline
//   T1-T4 (gib_tag_pipe, with the tag array and PLRU), D1-D2 (gib_bank_post), D3 data write
//   (gib_data_array); MSHR file, victim buffer, replay queue, response buffers (gib_bank_rsp).
//   Exclusive and atomic operations are answered plainly until the atomics and exclusives unit
//   exists: an exclusive read is a plain read with OKAY (never EXOKAY), an exclusive write is
//   not performed and answers OKAY (a failed exclusive), an atomic answers SLVERR on wr_done
//   and, for AtomicLoad, AtomicSwap and AtomicCompare, SLVERR on its read return, without
//   writing. Maintenance operations are not accepted yet (req_ready low, done_valid low); no
//   lock is held. Error events (data ECC, tag parity) and prefetch events queue in gib_bank_evt
//   and leave one a cycle; memory errors are reported by the memory interface.
// Latency: req_i.valid in cycle k -> T1 in k (empty queue) -> read hit half 0 on rd_ret_o in
//   k+6 from the hit response buffer, half 1 in k+7. Credit pulse one cycle after removal.
// Handshakes: req_i credited; rd_ret_o, wr_done_o, miss_o, wb_o valid/ready; fill_i,
//   wb_done_i valid only. pf_event_o, err_o, perf_o registered pulses. pwr.idle and pwr.clean
//   registered; pwr.init_busy high during the tag sweep after reset (inputs are held then).
module gib_bank #(
    parameter string         CONFIG     = "datacenter_nvme",
    parameter gib_pkg::cfg_t CFG        = gib_pkg::cfg_by_name(CONFIG),
    parameter int unsigned   BANK_INDEX = 0
) (
    // Clock and reset
    input  logic                                        clk,
    input  logic                                        rst_n,
    input  logic                  [gib_pkg::TIME_W-1:0] now,
    // Requests from the crossbar
           gib_bank_req_if.bank                         req_i,
    // Responses
           gib_rd_ret_if.src                            rd_ret_o,
           gib_wr_done_if.src                           wr_done_o,
    // Memory interface
           gib_miss_req_if.src                          miss_o,
           gib_fill_if.dst                              fill_i,
           gib_wb_if.src                                wb_o,
           gib_mem_wr_done_if.dst                       wb_done_i,
    output logic                                        vb_high_water,
    // Prefetcher events
           gib_pf_event_if.src                          pf_event_o,
    // Maintenance engine
           gib_maint_if.bank                            maint_i,
    // Power and configuration
           gib_pwr_bank_if.bank                         pwr,
           gib_cfg_if.unit                              cfg,
    // Errors and performance events
           gib_err_if.src                               err_o,
           gib_perf_if.src                              perf_o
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
  logic      nq_valid;
  line_req_t nq_req;
  logic      nq_pop;
  logic      nq_empty;
  logic      pq_valid;
  line_req_t pq_req;
  logic      pq_pop;
  logic      pq_empty;

  gib_bank_in #(
      .CFG(CFG)
  ) u_in (
      .clk     (clk),
      .rst_n   (rst_n),
      .req_i   (req_i),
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

  assign way_live = pwr.way_power_en[Ways-1:0] & {Ways{!pwr.retain}};

  // Replay queue
  logic                                                    rq_valid;
  logic       [             RQ_IDX_W-1:0]                  rq_idx;
  line_req_t                                               rq_req;
  src_e                                                    rq_src;
  logic                                                    rq_pop;
  logic       [               RQ_IDX_W:0]                  rq_free_count;
  logic                                                    rq_empty;
  logic                                                    rqw_valid;
  logic                                                    rqw_has_entry;
  logic       [             RQ_IDX_W-1:0]                  rqw_idx;
  line_req_t                                               rqw_req;
  src_e                                                    rqw_src;
  wait_e                                                   rqw_wait;
  logic       [           WAIT_IDX_W-1:0]                  rqw_wait_idx;
  logic                                                    rqf_valid;
  logic       [             RQ_IDX_W-1:0]                  rqf_idx;
  logic       [          LINE_ADDR_W-1:0]                  rqc_line;
  logic                                                    rqc_excl_valid;
  logic       [             RQ_IDX_W-1:0]                  rqc_excl_idx;
  logic                                                    rqc_hit;
  logic       [             RQ_IDX_W-1:0]                  rqc_idx;
  // Scrub register
  logic                                                    sc_valid;
  scrub_e                                                  sc_kind;
  line_req_t                                               sc_req;
  logic       [             MAX_WAYS-1:0]                  sc_way_oh;
  logic                                                    sc_pop;
  logic       [               ScCntW-1:0]                  sc_count;
  // MSHR file
  logic       [          LINE_ADDR_W-1:0]                  mc_line;
  logic       [                 SetW-1:0]                  mc_set;
  logic                                                    mc_hit;
  logic       [           MSHR_IDX_W-1:0]                  mc_idx;
  logic                                                    mc_filling;
  logic                                                    mc_install;
  logic                                                    mc_room;
  logic                                                    mc_pf;
  logic       [                 Ways-1:0]                  mc_resv_ways;
  logic       [                      4:0]                  mc_free_count;
  logic                                                    mc_slot_avail;
  logic                                                    mb_rd_en;
  logic       [           MSHR_IDX_W-1:0]                  mb_rd_mshr;
  logic                                                    ma_en;
  logic                                                    ma_install;
  logic       [                 WayW-1:0]                  ma_way;
  logic                                                    mm_en;
  logic       [           MSHR_IDX_W-1:0]                  mm_idx;
  logic                                                    mf_en;
  logic       [           MSHR_IDX_W-1:0]                  mf_idx;
  logic       [          LINE_ADDR_W-1:0]                  mf_line;
  logic       [                 SetW-1:0]                  mf_set;
  logic       [                 WayW-1:0]                  mf_way;
  logic                                                    mf_install;
  logic                                                    mf_dirty;
  logic                                                    mf_pf;
  insert_e                                                 mf_insert;
  logic       [                 PC_W-1:0]                  mf_pc;
  logic       [           PART_IDX_W-1:0]                  mf_part;
  logic       [               TIME_W-1:0]                  mf_t_alloc;
  logic                                                    mf_no_pf;
  logic       [            LINE_BITS-1:0]                  mf_merged;
  logic       [                      2:0]                  mf_ntgt;
  logic       [                      4:0][            9:0] mf_tgts;
  logic       [                      5:0]                  mf_slot;
  logic                                                    fq_valid;
  logic       [           MSHR_IDX_W-1:0]                  fq_idx;
  axi_resp_e                                               fq_resp;
  logic       [               TIME_W-1:0]                  fq_lat;
  logic       [          LINE_ADDR_W-1:0]                  fq_line;
  logic                                                    fq_pop;
  logic                                                    fq_overflow;
  logic                                                    dr_req;
  logic       [                      5:0]                  dr_slot;
  logic                                                    dr_gnt;
  logic       [            LINE_BITS-1:0]                  dr_data;
  logic                                                    sl_free_en;
  logic       [                      5:0]                  sl_free_idx;
  logic       [            MAX_MSHRS-1:0]                  mshr_valid;
  logic       [            MAX_MSHRS-1:0]                  mshr_release;
  // Victim buffer
  logic       [          LINE_ADDR_W-1:0]                  vc_line;
  logic                                                    vc_hit;
  logic       [             VB_IDX_W-1:0]                  vc_idx;
  logic                                                    vb_avail;
  logic                                                    va_en;
  logic       [          LINE_ADDR_W-1:0]                  va_line;
  logic       [             VB_IDX_W-1:0]                  va_idx;
  logic                                                    vd_en;
  logic       [             VB_IDX_W-1:0]                  vd_idx;
  logic       [            LINE_BITS-1:0]                  vd_data;
  logic       [       WORDS_PER_LINE-1:0]                  vd_poison;
  logic       [          MAX_VICTIMS-1:0]                  vb_valid;
  logic       [          MAX_VICTIMS-1:0]                  vb_free;
  logic       [$clog2(MAX_VICTIMS+1)-1:0]                  vb_count;
  logic                                                    vb_sent;
  // Data array
  logic                                                    da_rd_en;
  logic       [                 Ways-1:0]                  da_rd_way_oh;
  logic       [                 SetW-1:0]                  da_rd_set;
  logic       [            LINE_BITS-1:0]                  da_data;
  logic       [       WORDS_PER_LINE-1:0]                  da_single;
  logic       [       WORDS_PER_LINE-1:0]                  da_double;
  logic       [       WORDS_PER_LINE-1:0][ECC_CHECK_W-1:0] da_syndrome;
  logic                                                    st_en;
  logic       [                 Ways-1:0]                  st_way_oh;
  logic       [                 SetW-1:0]                  st_set;
  logic                                                    st_merge;
  logic       [            LINE_BITS-1:0]                  st_data;
  logic       [           LINE_BYTES-1:0]                  st_strb;
  logic       [                 Ways-1:0]                  da_ram_ce;
  logic       [                 Ways-1:0]                  da_ram_we;
  // Post stages and responses
  op_t                                                     d1_op;
  line_req_t                                               t4_req;
  logic       [               TIME_W-1:0]                  t4_now;
  logic       [                      1:0]                  post_sset;
  logic       [                      1:0][  SET_IDX_W-1:0] post_set;
  logic       [                      1:0]                  post_hr;
  logic       [                      1:0]                  post_hw;
  logic                                                    hr_push;
  logic       [           PORT_IDX_W-1:0]                  hr_port;
  logic       [              RSLOT_W-1:0]                  hr_slot;
  logic       [                      3:0][ AXI_RESP_W-1:0] hr_resp;
  logic       [            LINE_BITS-1:0]                  hr_data;
  logic       [              HitCntW-1:0]                  hr_count;
  logic                                                    hw_push;
  logic       [           PORT_IDX_W-1:0]                  hw_port;
  logic       [              WSLOT_W-1:0]                  hw_slot;
  axi_resp_e                                               hw_resp;
  logic       [              HitCntW-1:0]                  hw_count;
  logic                                                    fd_push;
  // Events
  logic                                                    pfe_valid;
  pf_event_t                                               pfe;
  logic                                                    pfe_useless_valid;
  pf_event_t                                               pfe_useless;
  logic                                                    tp_err_valid;
  err_event_t                                              tp_err;
  logic                                                    ecc_err_valid;
  err_event_t                                              ecc_err;
  bank_perf_t                                              tp_perf;
  logic                                                    dirty_inc;
  logic                                                    dirty_dec;
  logic                                                    tp_busy;
  logic                                                    post_busy;
  logic                                                    refetch_d2;
  logic                                                    rsp_busy;

  // ---------------------------------------------------------------------------------------
  // Submodules
  // ---------------------------------------------------------------------------------------
  // Room for a replayed response: both hit buffers and the scrub queue (a read hit's reserve)
  logic                                                    rsp_avail;
  assign rsp_avail = (hr_count < HitCntW'(HitDepth)) && (hw_count < HitCntW'(HitDepth)) &&
      (sc_count < ScCntW'(ScDepth));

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
      .free_valid    (rqf_valid),
      .free_idx      (rqf_idx),
      .cam_line      (rqc_line),
      .cam_excl_valid(rqc_excl_valid),
      .cam_excl_idx  (rqc_excl_idx),
      .cam_hit       (rqc_hit),
      .cam_idx       (rqc_idx),
      .out_valid     (rq_valid),
      .out_ready     (rq_pop),
      .out_idx       (rq_idx),
      .out_req       (rq_req),
      .out_src       (rq_src),
      .mshr_release  (mshr_release),
      .mshr_valid    (mshr_valid),
      .mshr_avail    (mc_free_count != '0 && mc_slot_avail),
      .vb_free       (vb_free),
      .vb_valid      (vb_valid),
      .vb_avail      (vb_avail),
      .rsp_avail     (rsp_avail),
      .free_count    (rq_free_count),
      .empty         (rq_empty)
  );

  gib_tag_pipe #(
      .CFG       (CFG),
      .BANK_INDEX(BANK_INDEX),
      .HIT_DEPTH (HitDepth),
      .SC_DEPTH  (ScDepth)
  ) u_tag_pipe (
      .clk              (clk),
      .rst_n            (rst_n),
      .now              (now),
      .init_busy        (init_busy),
      .regs             (cfg.regs),
      .way_live         (way_live),
      .retain           (pwr.retain),
      .way_power_en     (pwr.way_power_en[Ways-1:0]),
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
      .rqw_wait_idx     (rqw_wait_idx),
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
      .mc_slot_avail    (mc_slot_avail),
      .mb_rd_en         (mb_rd_en),
      .mb_rd_mshr       (mb_rd_mshr),
      .ma_en            (ma_en),
      .ma_install       (ma_install),
      .ma_way           (ma_way),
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
      .mf_merged        (mf_merged),
      .vc_line          (vc_line),
      .vc_hit           (vc_hit),
      .vc_idx           (vc_idx),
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
      .hr_count         (hr_count),
      .hw_count         (hw_count),
      .lock_valid       (1'b0),
      .lock_line        ('0),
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
      .mc_slot_avail(mc_slot_avail),
      .mb_rd_en     (mb_rd_en),
      .mb_rd_mshr   (mb_rd_mshr),
      .t4_req       (t4_req),
      .t4_now       (t4_now),
      .t4_set       (SetW'(d1_op.set)),
      .ma_en        (ma_en),
      .ma_install   (ma_install),
      .ma_way       (ma_way),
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
      .mf_merged    (mf_merged),
      .mf_ntgt      (mf_ntgt),
      .mf_tgts      (mf_tgts),
      .mf_slot      (mf_slot),
      .dr_req       (dr_req),
      .dr_slot      (dr_slot),
      .dr_gnt       (dr_gnt),
      .dr_data      (dr_data),
      .sl_free_en   (sl_free_en),
      .sl_free_idx  (sl_free_idx),
      .miss_o       (miss_o),
      .valid_vec    (mshr_valid),
      .release_vec  (mshr_release),
      .retain       (pwr.retain)
  );

  gib_victim_buffer #(
      .CFG       (CFG),
      .BANK_INDEX(BANK_INDEX)
  ) u_victim (
      .clk        (clk),
      .rst_n      (rst_n),
      .cam_line   (vc_line),
      .cam_hit    (vc_hit),
      .cam_idx    (vc_idx),
      .avail      (vb_avail),
      .alloc_en   (va_en),
      .alloc_line (va_line),
      .alloc_idx  (va_idx),
      .data_en    (vd_en),
      .data_idx   (vd_idx),
      .data_line  (vd_data),
      .data_poison(vd_poison),
      .wb_o       (wb_o),
      .wb_done_i  (wb_done_i),
      .high_water (vb_high_water),
      .valid_vec  (vb_valid),
      .free_vec   (vb_free),
      .count      (vb_count),
      .wb_sent    (vb_sent),
      .retain     (pwr.retain)
  );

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
      .clk        (clk),
      .rst_n      (rst_n),
      .d1_op      (d1_op),
      .da_data    (da_data),
      .da_single  (da_single),
      .da_double  (da_double),
      .da_syndrome(da_syndrome),
      .st_en      (st_en),
      .st_way_oh  (st_way_oh),
      .st_set     (st_set),
      .st_merge   (st_merge),
      .st_data    (st_data),
      .st_strb    (st_strb),
      .post_sset  (post_sset),
      .post_set   (post_set),
      .post_hr    (post_hr),
      .post_hw    (post_hw),
      .hr_push    (hr_push),
      .hr_port    (hr_port),
      .hr_slot    (hr_slot),
      .hr_resp    (hr_resp),
      .hr_data    (hr_data),
      .hw_push    (hw_push),
      .hw_port    (hw_port),
      .hw_slot    (hw_slot),
      .hw_resp    (hw_resp),
      .vd_en      (vd_en),
      .vd_idx     (vd_idx),
      .vd_data    (vd_data),
      .vd_poison  (vd_poison),
      .sc_valid   (sc_valid),
      .sc_kind    (sc_kind),
      .sc_req     (sc_req),
      .sc_way_oh  (sc_way_oh),
      .sc_pop     (sc_pop),
      .sc_count   (sc_count),
      .err_valid  (ecc_err_valid),
      .err        (ecc_err),
      .refetch_d2 (refetch_d2),
      .busy       (post_busy)
  );

  assign fd_push = mf_en && (mf_ntgt != '0);

  gib_bank_rsp #(
      .CFG      (CFG),
      .HIT_DEPTH(HitDepth)
  ) u_rsp (
      .clk        (clk),
      .rst_n      (rst_n),
      .hr_push    (hr_push),
      .hr_port    (hr_port),
      .hr_slot    (hr_slot),
      .hr_resp    (hr_resp),
      .hr_data    (hr_data),
      .hr_count   (hr_count),
      .hw_push    (hw_push),
      .hw_port    (hw_port),
      .hw_slot    (hw_slot),
      .hw_resp    (hw_resp),
      .hw_count   (hw_count),
      .fd_push    (fd_push),
      .fd_slot    (mf_slot),
      .fd_ntgt    (mf_ntgt),
      .fd_tgts    (mf_tgts),
      .fd_resp    (d1_op.fill_resp),
      .dr_req     (dr_req),
      .dr_slot    (dr_slot),
      .dr_gnt     (dr_gnt),
      .dr_data    (dr_data),
      .sl_free_en (sl_free_en),
      .sl_free_idx(sl_free_idx),
      .rd_ret_o   (rd_ret_o),
      .wr_done_o  (wr_done_o),
      .busy       (rsp_busy)
  );

  // ---------------------------------------------------------------------------------------
  // Events, power status, maintenance
  // ---------------------------------------------------------------------------------------
  logic evt_empty;
  logic idle_q;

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
          evt_empty;
    end
  end

  assign pwr.idle           = idle_q;
  assign pwr.init_busy      = init_busy;

  assign maint_i.req_ready  = 1'b0;
  assign maint_i.done_valid = 1'b0;
  assign maint_i.done       = '0;

  logic unused;
  // fq_overflow and da_ram_* are observed by the bound checkers
  assign unused = ^{maint_i.req_valid, maint_i.req, fq_overflow, da_ram_ce, da_ram_we, mf_idx};

endmodule
