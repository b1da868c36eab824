// gib_replay_queue: requests that met a hazard, held until their wait condition clears.
//
// Function: CFG.replay_depth entries in flops, each a line request with its source, a wait
//   condition (gib_bank_pkg::wait_e) and a tail flag. T4 writes an entry (new, or an update of the
//   entry a replayed request already holds) and frees the entry of a replayed request that went
//   ahead. Per-line order: a request to a line that has a tail entry here joins behind it
//   (WAIT_ENTRY on that entry), so requests to one line leave in arrival order; a refetch's entry
//   locks its line instead (lk_hit, looked up at T3) until it is freed. A waiting entry becomes
//   ready when its condition clears (MSHR, victim entry, atomic's line lock or snoop entry
//   released, now or one cycle before, or not held; any MSHR or victim entry free; any MSHR
//   released; response room; predecessor freed; bw_open; WAIT_REFETCH: a scrub queue refetch
//   at T4 or a locking entry freed, after the entry's T3). A fill entering T1 (mshr_soon)
//   releases its MSHR at its T4, three cycles later: it wakes the requests waiting for any MSHR
//   at once, so that they reach T4 just after the release; a failed fill marks the tracking
//   reads waiting for it (they re-enter with its response, out_fresp). Ready entries re-enter
//   T1 oldest first (age matrix: the order of first writes; an atomic at the head is offered
//   only while T1 admits one, atomic_ok); an issued entry stays until T4 frees or re-waits it.
// Latency: an entry written at T4 is ready at the earliest in the next cycle. Handshakes:
//   out_valid/out_ready (T1 took the entry); T1 admits a new request only while free_count
//   covers every request in flight without an entry.
module gib_replay_queue #(
    parameter string         CONFIG = "datacenter_nvme",
    parameter gib_pkg::cfg_t CFG    = gib_pkg::cfg_by_name(CONFIG)
) (
    // Clock and reset
    input  logic                                               clk,
    input  logic                                               rst_n,
    // Write from T4: a new entry (wr_has_entry low) or an update of entry wr_idx
    input  logic                                               wr_valid,
    input  logic                                               wr_has_entry,
    input  logic                [  gib_bank_pkg::RQ_IDX_W-1:0] wr_idx,
    input  gib_pkg::line_req_t                                 wr_req,
    input  gib_bank_pkg::src_e                                 wr_src,
    input  gib_bank_pkg::wait_e                                wr_wait,
    input  logic                [gib_bank_pkg::WAIT_IDX_W-1:0] wr_wait_idx,
    // A new entry of a refetch: it locks its line
    input  logic                                               wr_lock,
    input  logic                                               wr_snp,          // caused a snoop
    // A tracking read waiting for the fill of an MSHR of its line; that MSHR allocated now
    input  logic                                               wr_trk,
    input  logic                                               wr_trk_new,
    // Free from T4: a replayed request went ahead
    input  logic                                               free_valid,
    input  logic                [  gib_bank_pkg::RQ_IDX_W-1:0] free_idx,
    // Line lookup (T4): tail entry of the line, excluding the entry the request holds
    input  logic                [    gib_pkg::LINE_ADDR_W-1:0] cam_line,
    input  logic                                               cam_excl_valid,
    input  logic                [  gib_bank_pkg::RQ_IDX_W-1:0] cam_excl_idx,
    output logic                                               cam_hit,
    output logic                [  gib_bank_pkg::RQ_IDX_W-1:0] cam_idx,
    // Line lock lookup (T3): an entry of a refetch holds the line, excluding the request's own
    input  logic                [    gib_pkg::LINE_ADDR_W-1:0] lk_line,
    input  logic                                               lk_excl_valid,
    input  logic                [  gib_bank_pkg::RQ_IDX_W-1:0] lk_excl_idx,
    output logic                                               lk_hit,
    // The request looked up holds a line-locking entry itself (a refetch that replayed)
    output logic                                               lk_own,
    // Re-entry into T1
    output logic                                               out_valid,
    input  logic                                               out_ready,
    // T1 admits an atomic in this cycle (else an atomic at the head is not offered)
    input  logic                                               atomic_ok,
    output logic                [  gib_bank_pkg::RQ_IDX_W-1:0] out_idx,
    output gib_pkg::line_req_t                                 out_req,
    output gib_bank_pkg::src_e                                 out_src,
    output logic                                               out_snp,
    // A tracking read whose awaited fill failed: that fill's response (else OKAY)
    output gib_pkg::axi_resp_e                                 out_fresp,
    // Wake-up conditions
    input  logic                [      gib_pkg::MAX_MSHRS-1:0] mshr_release,
    // The release of this cycle is a fill that answered a memory error, with its response
    input  logic                                               mshr_fail,
    input  gib_pkg::axi_resp_e                                 mshr_fail_resp,
    input  logic                [      gib_pkg::MAX_MSHRS-1:0] mshr_valid,
    input  logic                                               mshr_avail,
    input  logic                                               mshr_soon,
    input  logic                [    gib_pkg::MAX_VICTIMS-1:0] vb_free,
    input  logic                [    gib_pkg::MAX_VICTIMS-1:0] vb_valid,
    input  logic                                               vb_avail,
    input  logic                                               rsp_avail,
    input  logic                [  gib_bank_pkg::LOCK_IDS-1:0] lock_release,
    input  logic                [  gib_bank_pkg::LOCK_IDS-1:0] lock_held,
    input  logic                [      gib_pkg::MAX_PARTS-1:0] bw_open,
    // Snoop entries: freed or timed out (pulse), in use; a free entry exists
    input  logic                [        gib_pkg::MAX_SNP-1:0] snp_wake,
    input  logic                [        gib_pkg::MAX_SNP-1:0] snp_held,
    input  logic                                               snp_avail,
    // A refetch from the scrub queue is at T4 (its set lock ends there, or moves to its new
    // entry as a line lock)
    input  logic                                               rf_t4,
    // Entry a write without an entry takes (the trigger index of a snoop)
    output logic                [  gib_bank_pkg::RQ_IDX_W-1:0] new_entry,
    // Status
    output logic                [    gib_bank_pkg::RQ_IDX_W:0] free_count,
    output logic                                               empty
);

  import gib_bank_pkg::*;

  localparam int unsigned Depth = CFG.replay_depth;
  localparam int unsigned IdxW = $clog2(CFG.replay_depth);

  if (!gib_pkg::cfg_check(
          CFG
      ) || (CFG.replay_depth > MAX_REPLAY) || (LOCK_ID_W > WAIT_IDX_W) ||
          (LOCK_IDS > (1 << LOCK_ID_W))) begin : g_cfg_check
    $error("gib_replay_queue: illegal configuration");
  end

  typedef enum logic [1:0] {
    ST_FREE     = 2'd0,
    ST_WAIT     = 2'd1,
    ST_READY    = 2'd2,
    ST_INFLIGHT = 2'd3
  } st_e;

  st_e [Depth-1:0] st_q;
  wait_e [Depth-1:0] wait_q;
  logic [Depth-1:0][WAIT_IDX_W-1:0] widx_q;
  logic [Depth-1:0] tail_q;
  logic [Depth-1:0] lock_q;  // a refetch's entry: its line is locked until the entry is freed
  gib_pkg::line_req_t [Depth-1:0] req_q;
  src_e [Depth-1:0] src_q;
  logic [Depth-1:0] snp_q;  // the request caused a snoop (kept while it holds the entry)
  logic [Depth-1:0] trk_q;  // a tracking read waiting for the fill of an MSHR of its line
  logic [Depth-1:0] ferr_q;  // that fill failed: the request is answered with fresp_q
  gib_pkg::axi_resp_e [Depth-1:0] fresp_q;
  logic mshr_fail_q;
  gib_pkg::axi_resp_e mshr_fail_resp_q;
  logic [Depth-1:0] ent_fail;  // a waiting tracking read's fill fails in this cycle
  logic wr_fail_now;
  logic wr_fail_prev;
  logic rf_ev;  // a refetch lock ends or moves in this cycle (WAIT_REFETCH wakes)
  logic rf_ev_q;

  logic [Depth-1:0][gib_pkg::LINE_ADDR_W-1:0] entry_line;
  logic [gib_pkg::MAX_MSHRS-1:0] mshr_release_q;
  logic [gib_pkg::MAX_VICTIMS-1:0] vb_free_q;
  logic [LOCK_IDS-1:0] lock_release_q;
  logic [gib_pkg::MAX_SNP-1:0] snp_wake_q;
  logic [Depth-1:0] free_vec;
  logic [Depth-1:0] ready_vec;
  logic [Depth-1:0] alloc_oh;
  logic [Depth-1:0] issue_oh;
  logic [Depth-1:0] cam_vec;
  logic [Depth-1:0] lk_vec;
  // Several refetches of one line each lock it: one holding a lock entry itself is stopped only
  // by the older ones (their entries were written first, in the order the refetches replayed),
  // so the oldest always goes on
  logic lk_self;
  logic [Depth-1:0] lk_older;
  logic [Depth-1:0] entry_freed;  // freed this cycle (one-hot)
  logic [IdxW-1:0] alloc_idx;
  logic [IdxW-1:0] new_idx;
  logic [IdxW-1:0] issue_idx;
  logic [IdxW-1:0] cam_e;
  logic [IdxW-1:0] free_e;
  logic issue_found;
  logic [Depth-1:0][Depth-1:0] older_q;  // older_q[e][f]: entry f was written before entry e
  logic [Depth-1:0] oldest_ready;

  // Release pulses of the previous cycle: a T3 check saw the entry valid one cycle before T4
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mshr_release_q <= '0;
      mshr_fail_q    <= 1'b0;
      vb_free_q      <= '0;
      lock_release_q <= '0;
      snp_wake_q     <= '0;
    end else begin
      snp_wake_q     <= snp_wake;
      mshr_release_q <= mshr_release;
      mshr_fail_q    <= mshr_fail;
      vb_free_q      <= vb_free;
      lock_release_q <= lock_release;
    end
  end

  always_ff @(posedge clk) begin
    if (mshr_fail) mshr_fail_resp_q <= mshr_fail_resp;
  end

  // Wake-up events of WAIT_REFETCH: a refetch from the scrub queue at T4 (rf_t4: the set lock
  // it held from its scrub queue entry to its T4 ends; if it replays, its new entry locks its
  // line) and T4 freeing a line-locking entry (every lock of a refetch that replayed ends
  // then; while it stays a refetch it also locks its set from each pass's T2 to its T4, and a
  // request turned away by that waits for the free). A request turned away by a refetch lock
  // waits for the next event instead of re-entering T1 at once. Each event follows a scrub
  // queue pop or an entry's free, so waiting entries never keep waking each other. An entry
  // is written at its own T4, one cycle after its T3 check: an event of the cycle before
  // (rf_ev_q) may have ended the lock it saw; an event of the write cycle is the writer's own
  // pass (the only one at T4), which ends no lock it saw, so it is left out.
  always_comb begin
    rf_ev = rf_t4 || (free_valid && lock_q[free_e]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) rf_ev_q <= 1'b0;
    else rf_ev_q <= rf_ev;
  end

  // A wait condition that has cleared (evaluated for stored entries and for a new write)
  function automatic logic cleared(wait_e w, logic [WAIT_IDX_W-1:0] i, logic [Depth-1:0] freed,
                                   logic rf_woke);
    logic r;
    case (w)
      WAIT_NONE: r = 1'b1;
      WAIT_MSHR:
      r = mshr_release[i[gib_pkg::MSHR_IDX_W-1:0]] || mshr_release_q[i[gib_pkg::MSHR_IDX_W-1:0]] ||
          !mshr_valid[i[gib_pkg::MSHR_IDX_W-1:0]];
      WAIT_MSHR_ANY: r = mshr_avail || mshr_soon;
      WAIT_VB:
      r = vb_free[i[gib_pkg::VB_IDX_W-1:0]] || vb_free_q[i[gib_pkg::VB_IDX_W-1:0]] ||
          !vb_valid[i[gib_pkg::VB_IDX_W-1:0]];
      WAIT_VB_ANY: r = vb_avail;
      WAIT_ENTRY: r = freed[i[IdxW-1:0]];
      WAIT_RSP: r = rsp_avail;
      WAIT_FILL: r = (|mshr_release) || (|mshr_release_q) || (mshr_valid == '0) || mshr_soon;
      // The T3 check saw the lock held in the cycle before this write: a release in that
      // cycle is the kept pulse; a lock taken again since then is another line's
      WAIT_LOCK:
      r = lock_release[i[LOCK_ID_W-1:0]] || lock_release_q[i[LOCK_ID_W-1:0]] ||
          !lock_held[i[LOCK_ID_W-1:0]];
      // Bandwidth regulation: the partition's cap and the reserve let it allocate again
      WAIT_BW: r = bw_open[i[gib_pkg::PART_IDX_W-1:0]];
      // Snoop entry: as a line lock (the T3 check saw it held one cycle before this write)
      WAIT_SNP:
      r = snp_wake[i[gib_pkg::SNP_IDX_W-1:0]] || snp_wake_q[i[gib_pkg::SNP_IDX_W-1:0]] ||
          !snp_held[i[gib_pkg::SNP_IDX_W-1:0]];
      WAIT_SNP_ANY: r = snp_avail || (snp_wake != '0);
      WAIT_REFETCH: r = rf_woke;
      default: r = 1'b1;
    endcase
    return r;
  endfunction

  assign lk_self  = lk_excl_valid && lock_q[lk_excl_idx[IdxW-1:0]];
  assign lk_own   = lk_self;
  assign lk_older = older_q[lk_excl_idx[IdxW-1:0]];

  always_comb begin
    for (int unsigned e = 0; e < Depth; e++) begin
      entry_line[e] = req_q[e].line_addr;
      free_vec[e] = (st_q[e] == ST_FREE);
      ready_vec[e] = (st_q[e] == ST_READY);
      cam_vec[e]   = (st_q[e] != ST_FREE) && tail_q[e] && (entry_line[e] == cam_line) &&
          !(cam_excl_valid && (cam_excl_idx == RQ_IDX_W'(e)));
      lk_vec[e]    = (st_q[e] != ST_FREE) && lock_q[e] && (entry_line[e] == lk_line) &&
          !(lk_excl_valid && (lk_excl_idx == RQ_IDX_W'(e))) && (!lk_self || lk_older[e]);
    end
  end

  logic alloc_found;
  gib_prio_enc #(
      .N(Depth)
  ) u_alloc (
      .in    (free_vec),
      .found (alloc_found),
      .idx   (alloc_idx),
      .onehot(alloc_oh)
  );

  // The oldest ready entry: no other ready entry is older (at most one bit set)
  always_comb begin
    for (int unsigned e = 0; e < Depth; e++) begin
      oldest_ready[e] = ready_vec[e] && ((ready_vec & older_q[e]) == '0);
    end
  end

  gib_prio_enc #(
      .N(Depth)
  ) u_issue (
      .in    (oldest_ready),
      .found (issue_found),
      .idx   (issue_idx),
      .onehot(issue_oh)
  );

  assign lk_hit = |lk_vec;

  logic [Depth-1:0] cam_onehot;
  gib_prio_enc #(
      .N(Depth)
  ) u_cam (
      .in    (cam_vec),
      .found (cam_hit),
      .idx   (cam_e),
      .onehot(cam_onehot)
  );

  // The oldest ready entry is offered; an atomic only when T1 may admit one, so that it keeps
  // its place ahead of younger entries and of new requests until the next slot that does
  assign out_valid = issue_found && (atomic_ok || !(gib_bank_pkg::src_is_lookup(
      src_q[issue_idx]
  ) && req_q[issue_idx].op == gib_pkg::OP_ATOMIC));
  // Indices widened to RQ_IDX_W by slice (the depth may use every bit of it)
  always_comb begin
    out_idx           = '0;
    out_idx[IdxW-1:0] = issue_idx;
    cam_idx           = '0;
    cam_idx[IdxW-1:0] = cam_e;
  end
  assign out_req = req_q[issue_idx];
  assign out_src = src_q[issue_idx];
  assign out_snp = snp_q[issue_idx];
  assign new_idx = wr_has_entry ? wr_idx[IdxW-1:0] : alloc_idx;
  always_comb begin
    new_entry           = '0;
    new_entry[IdxW-1:0] = alloc_idx;
  end
  assign free_e    = free_idx[IdxW-1:0];

  // The response a marked tracking read is answered with (OKAY: not marked)
  assign out_fresp = ferr_q[issue_idx] ? fresp_q[issue_idx] : gib_pkg::RESP_OKAY;

  always_comb begin
    entry_freed = '0;
    if (free_valid) entry_freed[free_e] = 1'b1;
  end

  // A failed fill marks the tracking reads waiting for it, which are then answered with its
  // response instead of fetching again. A waiting entry sees the release pulse; an entry written
  // now sees the pulse of this cycle or the one before, since its T3 saw the MSHR valid one
  // cycle before this write (an MSHR allocated now has not been filled). An entry keeps its mark
  // while it replays for other hazards.
  always_comb begin
    for (int unsigned e = 0; e < Depth; e++) begin
      ent_fail[e] = (st_q[e] == ST_WAIT) && trk_q[e] && (wait_q[e] == WAIT_MSHR) && mshr_fail &&
          mshr_release[widx_q[e][gib_pkg::MSHR_IDX_W-1:0]];
    end
  end

  assign wr_fail_now = wr_trk && !wr_trk_new && (wr_wait == WAIT_MSHR) && mshr_fail &&
      mshr_release[wr_wait_idx[gib_pkg::MSHR_IDX_W-1:0]];
  assign wr_fail_prev = wr_trk && !wr_trk_new && (wr_wait == WAIT_MSHR) && mshr_fail_q &&
      mshr_release_q[wr_wait_idx[gib_pkg::MSHR_IDX_W-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ferr_q <= '0;
    end else begin
      for (int unsigned e = 0; e < Depth; e++) begin
        if (ent_fail[e]) ferr_q[e] <= 1'b1;
        if (entry_freed[e]) ferr_q[e] <= 1'b0;
      end
      if (wr_valid) begin
        ferr_q[new_idx] <= (wr_has_entry && ferr_q[new_idx]) || wr_fail_now || wr_fail_prev;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < Depth; e++) begin
      if (ent_fail[e]) fresp_q[e] <= mshr_fail_resp;
    end
    if (wr_valid && (wr_fail_now || wr_fail_prev)) begin
      fresp_q[new_idx] <= wr_fail_now ? mshr_fail_resp : mshr_fail_resp_q;
    end
  end

  // Entry state
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned e = 0; e < Depth; e++) begin
        st_q[e]   <= ST_FREE;
        tail_q[e] <= 1'b0;
        lock_q[e] <= 1'b0;
      end
    end else begin
      for (int unsigned e = 0; e < Depth; e++) begin
        if (st_q[e] == ST_WAIT && cleared(wait_q[e], widx_q[e], entry_freed, rf_ev)) begin
          st_q[e] <= ST_READY;
        end
        if (out_valid && out_ready && issue_oh[e]) st_q[e] <= ST_INFLIGHT;
        if (entry_freed[e]) begin
          st_q[e]   <= ST_FREE;
          tail_q[e] <= 1'b0;
          lock_q[e] <= 1'b0;
        end
      end
      if (wr_valid) begin
        st_q[new_idx] <= cleared(wr_wait, wr_wait_idx, entry_freed, rf_ev_q) ? ST_READY : ST_WAIT;
        // A refetch that replays is older than the requests of its line waiting here (its set
        // lock turned them away): it locks the line instead of joining behind them, and it is
        // not their tail (a later request of the line joins behind the newest of them)
        if (!wr_has_entry) tail_q[new_idx] <= !(wr_lock && cam_hit);
        if (!wr_has_entry) lock_q[new_idx] <= wr_lock;
        // The predecessor a new request joins is no longer the tail of its line
        if (!wr_has_entry && wr_wait == WAIT_ENTRY) tail_q[wr_wait_idx[IdxW-1:0]] <= 1'b0;
      end
    end
  end

  // Age matrix: a new entry is younger than every entry in use; its column is cleared so that
  // no entry counts it as older
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      older_q <= '0;
    end else if (wr_valid && !wr_has_entry) begin
      for (int unsigned e = 0; e < Depth; e++) begin
        older_q[e][alloc_idx] <= 1'b0;
      end
      for (int unsigned f = 0; f < Depth; f++) begin
        if (IdxW'(f) != alloc_idx) older_q[alloc_idx][f] <= !free_vec[f];
      end
    end
  end

  // Entry payload (datapath: written with the entry)
  always_ff @(posedge clk) begin
    if (wr_valid) begin
      wait_q[new_idx] <= wr_wait;
      widx_q[new_idx] <= wr_wait_idx;
      // The source is rewritten on every replay: a refetch whose tag read was stale stays a
      // refetch only until a pass of it has invalidated its way, then it comes back as a new
      // request (gib_tag_exec, rqw_src), so it no longer takes a hit way nor locks the set
      src_q[new_idx]  <= wr_src;
      snp_q[new_idx]  <= wr_snp || (wr_has_entry && snp_q[new_idx]);
      trk_q[new_idx]  <= wr_trk;
      if (!wr_has_entry) begin
        req_q[new_idx] <= wr_req;
      end
    end
  end

  // Occupancy
  always_comb begin
    free_count = '0;
    for (int unsigned e = 0; e < Depth; e++) begin
      free_count += (RQ_IDX_W + 1)'(free_vec[e]);
    end
  end

  assign empty = &free_vec;

  logic unused;
  assign unused = ^{alloc_oh, wr_idx, free_idx};

  // Status outputs of common cells that this module does not need
  logic unused_cell_outputs;
  assign unused_cell_outputs = ^{alloc_found, cam_onehot};

endmodule
