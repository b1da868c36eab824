// gib_bank_maint: maintenance step unit of one bank: operation intake and step passes.
//
// Function: holds the operation taken on the maintenance interface and issues its tag
//   pipeline passes (SRC_MAINT): a line step one pass at a time, waiting here for a pending
//   MSHR or a victim entry of its line, or for a free victim entry; a set-and-way, sweep, way
//   shutdown or power-up as set passes from a cursor, one a cycle, with a re-issue queue of
//   RQ_DEPTH sets (more dirty ways, a retry, no victim entry) served first, and a revisit list
//   with one entry per MSHR for covered ways reserved by a pending fill. A shutdown first sets
//   shut_pend and waits for the fills reserving its way; at its end the way is off. A power-up
//   clears the way's tag entries (init passes), then turns it on. Outcomes come from T4 (mres);
//   a written-back line with an uncorrectable word (ECC event at its D2) sets the error flag.
//   Way lockdown: the include-locked flag goes to T4 (mt_incl); a fetch and lock line step is
//   issued again after a clean-invalidate of an unlocked copy or after its allocation (waiting
//   for that MSHR), once (mt_fetched); a step that left a locked line sets done.locked.
//   t4_set_pend: a pass of t4_set (cursor, re-issue queue, T2, T3; not a revisit) is to come.
// Latency: a step pass enters T1 at the earliest the cycle after the operation is taken;
//   done_valid one cycle after the last pass has left D2.
// Handshakes: req_valid/req_ready (req_ready registered: no operation held); done_valid one
//   cycle, then req_ready in the next cycle; mt_valid/mt_pop (pop by T1 in the same cycle).
//   After a cycle that took a pass while a demand request waited (dq_wait), no pass is offered.
module gib_bank_maint #(
    parameter string         CONFIG     = "datacenter_nvme",
    parameter gib_pkg::cfg_t CFG        = gib_pkg::cfg_by_name(CONFIG),
    parameter int unsigned   BANK_INDEX = 0,
    parameter int unsigned   RQ_DEPTH   = 4
) (
    // Clock and reset
    input logic clk,
    input logic rst_n,
    // Maintenance interface (bank side)
    input logic req_valid,
    input gib_pkg::maint_req_t req,
    output logic req_ready,
    output logic done_valid,
    output gib_pkg::maint_done_t done,
    // Step passes to T1, operation kind for T3 and T4, outcome at T4
    output logic mt_valid,
    output logic [gib_pkg::LINE_ADDR_W-1:0] mt_line,
    output logic [gib_pkg::MAX_WAYS-1:0] mt_cov,
    input logic mt_pop,
    input logic dq_wait,
    output gib_pkg::maint_op_e mt_op,
    output logic mt_line_mode,
    output logic mt_init,
    output logic mt_incl,
    output logic mt_fetched,
    input gib_bank_pkg::mstep_res_t mres,
    // Set of the pass in T4 (a tag write): a pass of that set is still to come
    input logic [gib_pkg::SET_IDX_W-1:0] t4_set,
    output logic t4_set_pend,
    // MSHR file and victim buffer state
    input logic [gib_pkg::MAX_MSHRS-1:0] mshr_valid,
    input logic [gib_pkg::MAX_MSHRS-1:0] resv_vec,
    input logic [gib_pkg::MAX_MSHRS-1:0][gib_pkg::SET_IDX_W-1:0] resv_set,
    input logic [gib_pkg::MAX_MSHRS-1:0][gib_pkg::WAY_IDX_W-1:0] resv_way,
    input logic [gib_pkg::MAX_VICTIMS-1:0] vb_valid,
    input logic vb_avail,
    // ECC event of D2
    input logic ecc_err_valid,
    input gib_pkg::err_event_t ecc_err,
    // Way state
    output logic [CFG.num_ways-1:0] shut_pend,
    output logic [CFG.num_ways-1:0] way_off,
    // Status
    output logic busy
);

  import gib_pkg::*;
  import gib_bank_pkg::*;

  localparam int unsigned Ways = CFG.num_ways;
  localparam int unsigned Sets = CFG.sets_per_bank;
  localparam int unsigned SetW = cfg_set_w(CFG);
  localparam int unsigned NM = CFG.mshrs_per_bank;
  localparam int unsigned QW = $clog2(RQ_DEPTH);

  if (!cfg_check(CFG)) begin : g_cfg_check
    $error("gib_bank_maint: illegal configuration");
  end
  if (RQ_DEPTH != 4) begin : g_rq_check
    $error("gib_bank_maint: RQ_DEPTH must be 4 (three passes in T2-T4 and one in T1)");
  end

  // Operation held
  logic                                       held_q;
  maint_req_t                                 op_q;
  logic                                       start_q;  // the cycle after the operation was taken
  logic                                       done_q;
  logic                                       err_q;
  logic                                       wrote_q;
  logic                                       locked_q;  // a locked line was left
  logic                                       fetched_q;  // the line step has allocated
  logic                                       is_line;
  logic                                       is_shut;
  logic                                       is_pwr;
  logic       [      Ways-1:0]                way_oh;
  logic       [      Ways-1:0]                op_cov;

  // Passes in T2, T3, T4 ([2] is in T4) and in D1, D2 ([1] is in D2)
  logic       [           2:0]                iss_q;
  logic       [           2:0]                iss_rv_q;  // the pass is a revisit
  logic       [           1:0][     SetW-1:0] iss_set_q;  // set of the pass in T2, T3
  logic       [           1:0]                post_q;
  logic       [           1:0]                post_wb_q;

  // Line step
  logic                                       ln_pend_q;
  wait_e                                      ln_wait_q;
  logic       [WAIT_IDX_W-1:0]                ln_idx_q;
  logic                                       ln_ready;

  // Set passes: cursor, re-issue queue, revisit list, shutdown wait
  logic       [        SetW:0]                cur_q;
  logic                                       cur_done_q;
  logic       [      SetW-1:0]                cur_last;
  logic       [  RQ_DEPTH-1:0][     SetW-1:0] rq_set_q;
  logic       [  RQ_DEPTH-1:0][     Ways-1:0] rq_cov_q;
  logic       [  RQ_DEPTH-1:0]                rq_vb_q;  // waits for a free victim entry
  logic       [  RQ_DEPTH-1:0]                rq_rv_q;  // a revisit pass
  logic       [        QW-1:0]                rq_rd_q;
  logic       [        QW-1:0]                rq_wr_q;
  logic       [          QW:0]                rq_cnt_q;
  logic       [        NM-1:0]                rv_pend_q;
  logic       [        NM-1:0]                rv_rel_q;
  logic       [        NM-1:0][     SetW-1:0] rv_set_q;
  logic       [        NM-1:0][WAY_IDX_W-1:0] rv_way_q;
  logic                                       sd_snap_q;
  logic       [        NM-1:0]                sd_wait_q;
  logic       [      Ways-1:0]                shut_q;
  logic       [      Ways-1:0]                off_q;
  logic                                       yield_q;  // last slot took a pass while demand waited

  assign is_line = op_q.scope == MSCOPE_LINE;
  assign is_shut = op_q.scope == MSCOPE_WAY_SHUTDOWN;
  assign is_pwr  = op_q.scope == MSCOPE_WAY_POWERUP;

  always_comb begin
    for (int unsigned w = 0; w < Ways; w++) way_oh[w] = (op_q.way == WAY_IDX_W'(w));
    op_cov = (op_q.scope == MSCOPE_BANK_SWEEP) ? '1 : way_oh;
  end

  assign cur_last     = (op_q.scope == MSCOPE_SET_WAY) ? SetW'(op_q.set) : SetW'(Sets - 1);
  assign mt_op        = is_shut ? MOP_CLEAN_INVALIDATE : op_q.op;
  assign mt_line_mode = is_line;
  assign mt_init      = is_pwr;
  assign mt_incl      = op_q.incl_locked;
  assign mt_fetched   = fetched_q;

  // ---------------------------------------------------------------------------------------
  // Pass selection: line step; else re-issue queue, revisit (after the cursor), cursor
  // ---------------------------------------------------------------------------------------
  logic            run;
  logic            q_head_ok;
  logic            rv_any;
  logic [  NM-1:0] rv_pick;
  logic            room;
  logic            pick_q;
  logic            pick_rv;
  logic            pick_cur;
  logic            pick_ln;
  logic [SetW-1:0] p_set;
  logic [Ways-1:0] p_cov;
  logic [     1:0] inflight;

  assign run       = held_q && !start_q && !sd_snap_q && (sd_wait_q == '0) && !done_q;
  assign inflight  = 2'(iss_q[0]) + 2'(iss_q[1]) + 2'(iss_q[2]);
  // Every set pass in T1-T4 may come back into the re-issue queue
  assign room      = 32'(rq_cnt_q) + 32'(inflight) < RQ_DEPTH;
  assign q_head_ok = (rq_cnt_q != '0) && (!rq_vb_q[rq_rd_q] || vb_avail);

  always_comb begin
    rv_pick = '0;
    for (int unsigned e = NM; e > 0; e--) begin
      if (rv_rel_q[e-1]) begin
        rv_pick      = '0;
        rv_pick[e-1] = 1'b1;
      end
    end
  end
  assign rv_any = rv_rel_q != '0;

  always_comb begin
    case (ln_wait_q)
      WAIT_MSHR: ln_ready = !mshr_valid[ln_idx_q[MSHR_IDX_W-1:0]];
      WAIT_VB: ln_ready = !vb_valid[ln_idx_q[VB_IDX_W-1:0]];
      WAIT_VB_ANY: ln_ready = vb_avail;
      WAIT_NONE, WAIT_MSHR_ANY, WAIT_ENTRY, WAIT_RSP, WAIT_FILL, WAIT_LOCK, WAIT_BW, WAIT_SNP,
          WAIT_SNP_ANY, WAIT_REFETCH:
      ln_ready = 1'b1;
      default: ln_ready = 1'b1;
    endcase
  end

  always_comb begin
    pick_ln  = 1'b0;
    pick_q   = 1'b0;
    pick_rv  = 1'b0;
    pick_cur = 1'b0;
    p_set    = SetW'(set_of(CFG, op_q.line_addr));
    p_cov    = '0;
    if (run && !yield_q) begin
      if (is_line) begin
        pick_ln = ln_pend_q && ln_ready && (iss_q == '0) && !mres.valid;
      end else if (q_head_ok) begin
        pick_q = 1'b1;
        p_set  = rq_set_q[rq_rd_q];
        p_cov  = rq_cov_q[rq_rd_q];
      end else if (room && rv_any && cur_done_q) begin
        pick_rv = 1'b1;
        for (int unsigned e = 0; e < NM; e++) begin
          if (rv_pick[e]) begin
            p_set = rv_set_q[e];
            for (int unsigned w = 0; w < Ways; w++) p_cov[w] = rv_way_q[e] == WAY_IDX_W'(w);
          end
        end
      end else if (room && !cur_done_q) begin
        pick_cur = 1'b1;
        p_set    = cur_q[SetW-1:0];
        p_cov    = op_cov;
      end
    end
  end

  assign mt_valid = pick_ln || pick_q || pick_rv || pick_cur;
  assign mt_line = is_line ? op_q.line_addr : line_of(
      CFG, '0, SET_IDX_W'(p_set), BANK_IDX_W'(BANK_INDEX)
  );
  always_comb begin
    mt_cov           = '0;
    mt_cov[Ways-1:0] = p_cov;
  end

  // ---------------------------------------------------------------------------------------
  // Outcome at T4
  // ---------------------------------------------------------------------------------------
  logic          q_push;
  logic          q_pop;
  logic          q_push_vb;
  logic [NM-1:0] rv_rec;
  logic          is_rv4;

  assign is_rv4    = iss_rv_q[2];
  assign q_pop     = mt_pop && pick_q;
  assign q_push    = mres.valid && !is_line && (!mres.done || mres.more);
  assign q_push_vb = !mres.done && mres.wait_kind == WAIT_VB_ANY;

  // Covered ways reserved by a pending fill: the MSHRs that install there, recorded once
  always_comb begin
    rv_rec = '0;
    for (int unsigned e = 0; e < NM; e++) begin
      rv_rec[e] = mres.valid && mres.done && !is_rv4 && resv_vec[e] &&
          resv_set[e] == mres.set && mres.resv[resv_way[e]];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Passes still to come of the set that T4 writes (the dirty-line recount of gib_bank_evt)
  // ---------------------------------------------------------------------------------------
  // A tag write at T4 in cycle k is read by every pass that enters T1 after k, and a pass in
  // T1 to T3 in cycle k meets it as a same-set hazard at its T3 (the writing pass is then in
  // T4, D1 or D2 with sset) and comes back through the re-issue queue. So a pass of the set
  // is still to come while the cursor has not issued the set or a re-issue queue entry or a
  // pass in T2 or T3 holds it; a pass taken by T1 in this cycle is still counted at its
  // source (cursor, queue head). A revisit covers one reserved way only: not counted.
  logic [RQ_DEPTH-1:0][QW-1:0] rq_age;  // position of the entry behind the queue head
  logic [RQ_DEPTH-1:0]         rq_pend;
  logic [         1:0]         iss_pend;
  logic                        cur_pend;

  always_comb begin
    for (int unsigned i = 0; i < RQ_DEPTH; i++) begin
      rq_age[i] = QW'(i) - rq_rd_q;
      rq_pend[i] = ((QW + 1)'(rq_age[i]) < rq_cnt_q) && !rq_rv_q[i] &&
          (rq_set_q[i] == SetW'(t4_set));
    end
    for (int unsigned j = 0; j < 2; j++) begin
      iss_pend[j] = iss_q[j] && !iss_rv_q[j] && (iss_set_q[j] == SetW'(t4_set));
    end
  end

  assign cur_pend    = !cur_done_q && (SetW'(t4_set) >= cur_q[SetW-1:0]);
  assign t4_set_pend = held_q && (cur_pend || (rq_pend != '0) || (iss_pend != '0));

  // ---------------------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------------------
  logic finish;
  logic work_left;

  always_comb begin
    if (is_line) work_left = ln_pend_q;
    else work_left = !cur_done_q || (rq_cnt_q != '0) || (rv_pend_q != '0) || (rv_rel_q != '0);
  end
  assign finish = run && !work_left && (iss_q == '0) && (post_q == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q     <= 1'b0;
      start_q    <= 1'b0;
      done_q     <= 1'b0;
      err_q      <= 1'b0;
      wrote_q    <= 1'b0;
      locked_q   <= 1'b0;
      fetched_q  <= 1'b0;
      iss_q      <= '0;
      iss_rv_q   <= '0;
      post_q     <= '0;
      post_wb_q  <= '0;
      ln_pend_q  <= 1'b0;
      ln_wait_q  <= WAIT_NONE;
      ln_idx_q   <= '0;
      cur_q      <= '0;
      cur_done_q <= 1'b0;
      rq_vb_q    <= '0;
      rq_rv_q    <= '0;
      rq_rd_q    <= '0;
      rq_wr_q    <= '0;
      rq_cnt_q   <= '0;
      rv_pend_q  <= '0;
      rv_rel_q   <= '0;
      sd_snap_q  <= 1'b0;
      sd_wait_q  <= '0;
      shut_q     <= '0;
      off_q      <= '0;
      yield_q    <= 1'b0;
    end else begin
      yield_q   <= mt_pop && dq_wait;
      iss_q     <= {iss_q[1:0], mt_pop};
      iss_rv_q  <= {iss_rv_q[1:0], mt_pop && (pick_rv || (pick_q && rq_rv_q[rq_rd_q]))};
      post_q    <= {post_q[0], mres.valid && mres.done};
      post_wb_q <= {post_wb_q[0], mres.valid && mres.done && mres.wb};
      start_q   <= req_valid && !held_q;
      sd_snap_q <= start_q && is_shut;
      // Intake
      if (req_valid && !held_q) begin
        held_q     <= 1'b1;
        err_q      <= 1'b0;
        wrote_q    <= 1'b0;
        locked_q   <= 1'b0;
        fetched_q  <= 1'b0;
        ln_pend_q  <= req.scope == MSCOPE_LINE;
        ln_wait_q  <= WAIT_NONE;
        cur_q      <= (req.scope == MSCOPE_SET_WAY) ? (SetW + 1)'(SetW'(req.set)) : '0;
        cur_done_q <= req.scope == MSCOPE_LINE;
        if (req.scope == MSCOPE_WAY_SHUTDOWN) shut_q[req.way[$clog2(Ways)-1:0]] <= 1'b1;
      end
      if (sd_snap_q) begin
        for (int unsigned e = 0; e < NM; e++) begin
          sd_wait_q[e] <= resv_vec[e] && resv_way[e] == op_q.way;
        end
      end else begin
        sd_wait_q <= sd_wait_q & mshr_valid[NM-1:0];
      end
      // Cursor
      if (mt_pop && pick_cur) begin
        cur_q <= cur_q + 1'b1;
        if (cur_q[SetW-1:0] == cur_last) cur_done_q <= 1'b1;
      end
      // Line step outcome
      if (mt_pop && pick_ln) ln_wait_q <= WAIT_NONE;
      if (mres.valid && is_line) begin
        if (mres.done && !mres.again) ln_pend_q <= 1'b0;
        else begin
          ln_wait_q <= mres.wait_kind;
          ln_idx_q  <= mres.wait_idx;
        end
      end
      // Re-issue queue
      if (q_pop) rq_rd_q <= rq_rd_q + 1'b1;
      if (q_push) begin
        rq_wr_q          <= rq_wr_q + 1'b1;
        rq_vb_q[rq_wr_q] <= q_push_vb;
        rq_rv_q[rq_wr_q] <= is_rv4;
      end
      rq_cnt_q <= rq_cnt_q + (QW + 1)'(q_push) - (QW + 1)'(q_pop);
      // Revisits: recorded at T4, released with their MSHR, cleared when issued
      rv_pend_q <= (rv_pend_q | rv_rec) & mshr_valid[NM-1:0];
      rv_rel_q  <= (rv_rel_q | (rv_pend_q & ~mshr_valid[NM-1:0])) &
          ~(rv_pick & {NM{mt_pop && pick_rv}});
      // Status
      if (mres.valid && mres.done && mres.wb) wrote_q <= 1'b1;
      if (mres.valid && mres.locked) locked_q <= 1'b1;
      if (mres.valid && mres.fetch) fetched_q <= 1'b1;
      if (post_wb_q[1] && ecc_err_valid && ecc_err.kind == ERR_ECC_UNCORR_VICT) err_q <= 1'b1;
      done_q <= finish;
      if (finish) begin
        if (is_shut) begin
          off_q  <= off_q | way_oh;
          shut_q <= shut_q & ~way_oh;
        end
        if (is_pwr) off_q <= off_q & ~way_oh;
      end
      if (done_q) held_q <= 1'b0;
    end
  end

  // Datapath registers: operation, queue entries, revisit entries
  always_ff @(posedge clk) begin
    if (req_valid && !held_q) op_q <= req;
    if (mt_pop) iss_set_q[0] <= p_set;
    if (iss_q[0]) iss_set_q[1] <= iss_set_q[0];
    if (q_push) begin
      rq_set_q[rq_wr_q] <= SetW'(mres.set);
      rq_cov_q[rq_wr_q] <= mres.cov[Ways-1:0];
    end
    for (int unsigned e = 0; e < NM; e++) begin
      if (rv_rec[e]) begin
        rv_set_q[e] <= SetW'(resv_set[e]);
        rv_way_q[e] <= resv_way[e];
      end
    end
  end

  assign req_ready      = !held_q;
  assign done_valid     = done_q;
  assign done.error     = err_q;
  assign done.did_write = wrote_q;
  assign done.locked    = locked_q;
  assign shut_pend      = shut_q;
  assign way_off        = off_q;
  assign busy           = held_q;

  logic unused;
  assign unused = ^{ecc_err, mshr_valid, resv_vec, vb_valid, mres, cur_q[SetW], ln_idx_q, t4_set};

endmodule
