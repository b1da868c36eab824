// gib_tag_hazard: T3 of one bank's tag pipeline: hit way, hazard checks and the action.
//
// Function: selects the hit way and checks, in this order: an older operation to the same set in
//   T4, D1 or D2 that writes state, a set lock (a pending refetch) or line lock (an atomic:
//   at_lk_hit, wait for at_lk_id), an exclusive write's monitor (not armed: OKAY, no write), an
//   atomic's legality and failed fetch (SLVERR), a victim buffer match (a read that misses, not
//   a tracking read, is answered from the entry: ACT_VB_READ; else replay until its write
//   response), the snoop filter's checks (a refetch of a held way back-invalidates it), a hit
//   (an atomic takes a lock entry, a tracking read a grant), a pending MSHR (merge while not
//   filling and with room, else replay; atomics and tracking reads never merge), a full-line
//   write miss, else a miss (a tracking read whose fill failed is answered with its response).
//   Response and scrub queue room count what T4-D2 hold. A prefetch never replays: a hazard or
//   hit drops it. Fills and scrubs write the set (blk, sset); a stale or locked scrub is dropped.
//   Parity errors and refetches invalidate ways at T4 unless the tag read is stale. Maintenance
//   step passes retry on a hazard or lock, else ACT_MAINT; an AtomicCompare's dirty step sets
//   the dirty bit if it matched; an active cache-as-RAM window zero-fills a miss (ACT_CAR_FILL).
// Latency: combinational from the T3 register and the same-cycle lookups (MSHR file, victim
//   buffer, atomics unit); registered into T4 by gib_tag_pipe. Handshakes: none.
module gib_tag_hazard #(
    parameter string         CONFIG    = "datacenter_nvme",
    parameter gib_pkg::cfg_t CFG       = gib_pkg::cfg_by_name(CONFIG),
    parameter int unsigned   HIT_DEPTH = 4,
    parameter int unsigned   SC_DEPTH  = 4
) (
    // T3 operation and its tag state
    input gib_bank_pkg::op_t s3_op,
    input logic [CFG.num_ways-1:0] hit_ways,
    input logic [CFG.num_ways-1:0][gib_pkg::cfg_tag_entry_w(CFG)-1:0] entries,
    input logic [CFG.num_ways-1:0] inv_ways,
    // A refetch's way, taken out of the hit ways at T2 to be invalidated (subset of inv_ways)
    input logic [CFG.num_ways-1:0] frc_ways,
    // Way lockdown: the line is in an active cache-as-RAM window
    input logic car,
    // Snoop filter: directory entries of the set (T3 copy), line lock of a snoop or grant
    // entry, and whether this replayed request is the trigger of a timed-out snoop
    input logic [CFG.num_ways-1:0][gib_pkg::cfg_dir_entry_w(CFG)-1:0] dir_ents,
    input logic snp_lk_hit,
    input logic [gib_pkg::SNP_IDX_W-1:0] snp_lk_idx,
    input logic snp_tg_to,
    // Coherent ports enabled (SNP_CTRL.EN): the holders of an entry with bad parity
    input logic [CFG.coh_ports-1:0] coh_en,
    // Older operations: T4 and the post stages D1, D2 (index 0 D1)
    input gib_bank_pkg::op_t s4_op,
    input logic [1:0] post_sset,
    input logic [1:0][gib_pkg::SET_IDX_W-1:0] post_set,
    input logic [1:0] post_hr,
    input logic [1:0] post_hw,
    input logic [1:0] post_rf,
    // Hit response buffer occupancy
    input logic [$clog2(HIT_DEPTH+1)-1:0] hr_count,
    input logic [$clog2(HIT_DEPTH+1)-1:0] hw_count,
    input logic [$clog2(SC_DEPTH+1)-1:0] sc_count,
    // Lock on the set (pending refetch), and for a refetch another refetch of its set in T2
    // (behind it: not a lock, but this pass may not allocate)
    input logic lock_hit,
    input logic rf_behind,
    // Atomics and exclusives unit: line lock, lock entry free, legality, failed fetch, monitor
    input logic at_lk_hit,
    input logic [gib_bank_pkg::LOCK_ID_W-1:0] at_lk_id,
    input logic at_lk_free,
    input logic at_legal,
    input logic at_fa_failed,
    input logic at_dw_dirty,
    input logic mx_armed,
    output logic at_lk_set_en,
    // MSHR file lookup
    output logic [gib_pkg::LINE_ADDR_W-1:0] mc_line,
    output logic [gib_pkg::cfg_set_w(CFG)-1:0] mc_set,
    input logic mc_hit,
    input logic [gib_pkg::MSHR_IDX_W-1:0] mc_idx,
    input logic mc_filling,
    input logic mc_install,
    input logic mc_room,
    // Maintenance step unit: the operation's kind (constant while it runs)
    input gib_pkg::maint_op_e mt_op,
    input logic mt_line,
    input logic mt_init,
    // Victim buffer lookup
    output logic [gib_pkg::LINE_ADDR_W-1:0] vc_line,
    input logic vc_hit,
    input logic [gib_pkg::VB_IDX_W-1:0] vc_idx,
    input logic vc_kept,  // the matching entry is kept (a clean: its line stays valid)
    input logic vc_ready,  // the matching entry's line is in the output line RAM (D2 done)
    // Decision
    output gib_bank_pkg::op_t s3_dec,
    output logic [CFG.num_ways-1:0] hit_oh,
    output logic hit_pf,
    output logic [gib_pkg::TAG_LAT_W-1:0] hit_lat,
    output logic stale,
    // The refetch keeps its way at T4 (restored clean, not invalidated): an L1 may hold the
    // line, or an entry locks it
    output logic rf_keep
);

  import gib_pkg::*;
  import gib_bank_pkg::*;

  localparam int unsigned Ways = CFG.num_ways;
  localparam int unsigned SetW = cfg_set_w(CFG);
  localparam int unsigned TagW = cfg_tag_w(CFG);
  localparam int unsigned EntryW = cfg_tag_entry_w(CFG);
  localparam int unsigned HitCntW = $clog2(HIT_DEPTH + 1);
  // Tag entry fields
  localparam int unsigned EValid = TagW;
  localparam int unsigned EDirty = TagW + 1;
  localparam int unsigned EPf = TagW + 2;
  localparam int unsigned ELat = TagW + 3;

  if (!cfg_check(CFG)) begin : g_cfg_check
    $error("gib_tag_hazard: illegal configuration");
  end

  logic        [                         EntryW-1:0] hit_e;
  logic                                              hit_any;
  logic                                              sset;
  logic                                              lock;
  logic                                              hr_ok;
  logic                                              hw_ok;
  logic                                              sc_ok;
  logic                                              is_rd;
  logic                                              is_wr;
  logic                                              is_pf;
  logic                                              is_atomic;
  logic                                              is_exw;
  logic                                              atomic_rd;
  logic                                              vb_serve;
  logic                                              trk_fail;
  logic                                              is_trk;
  logic        [                          HitCntW:0] hr_use;
  logic        [                          HitCntW:0] hw_use;
  int unsigned                                       sc_use;
  op_t                                               d;

  logic        [((Ways > 1) ? $clog2(Ways) : 1)-1:0] hit_enc_idx;
  gib_prio_enc #(
      .N(Ways)
  ) u_hit_enc (
      .in    (hit_ways),
      .found (hit_any),
      .idx   (hit_enc_idx),
      .onehot(hit_oh)
  );

  always_comb begin
    hit_e = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      if (hit_oh[w]) hit_e = hit_e | entries[w];
    end
  end

  assign hit_pf  = hit_e[EPf];
  assign hit_lat = hit_e[ELat+:TAG_LAT_W];

  assign mc_line = s3_op.req.line_addr;
  assign mc_set  = SetW'(s3_op.set);
  assign vc_line = s3_op.req.line_addr;

  // Same-set hazard: an older pass in T4, D1 or D2 writes this set after this tag read
  always_comb begin
    sset = (s4_op.valid && s4_op.sset && s4_op.set == s3_op.set);
    for (int unsigned i = 0; i < 2; i++) begin
      sset |= post_sset[i] && post_set[i] == s3_op.set;
    end
  end

  assign stale = sset;
  assign lock  = lock_hit || at_lk_hit;

  // Response buffer room: entries held plus the responses committed in T4, D1 and D2
  always_comb begin
    hr_use = (HitCntW + 1)'(hr_count) + (HitCntW + 1)'(s4_op.valid && s4_op.hr) +
        (HitCntW + 1)'(post_hr[0]) + (HitCntW + 1)'(post_hr[1]);
    hw_use = (HitCntW + 1)'(hw_count) + (HitCntW + 1)'(s4_op.valid && s4_op.hw) +
        (HitCntW + 1)'(post_hw[0]) + (HitCntW + 1)'(post_hw[1]);
  end

  // Every read hit and partial write hit in flight may leave a scrub or refetch: the scrub
  // queue keeps room for each
  always_comb begin
    sc_use = 32'(sc_count) + 32'(s4_op.valid && s4_op.rf) + 32'(post_rf[0]) + 32'(post_rf[1]);
  end

  assign sc_ok     = sc_use < SC_DEPTH;
  assign hr_ok     = (hr_use < (HitCntW + 1)'(HIT_DEPTH)) && sc_ok;
  assign hw_ok     = hw_use < (HitCntW + 1)'(HIT_DEPTH);
  assign is_rd     = (s3_op.req.op == OP_READ) || (s3_op.req.op == OP_EXCL_READ);
  // An exclusive write that passes the monitor check is a write from there on
  assign is_wr     = op_is_write(s3_op.req.op);
  assign is_pf     = (s3_op.req.op == OP_PREFETCH);
  assign is_atomic = (s3_op.req.op == OP_ATOMIC);
  assign is_exw    = (s3_op.req.op == OP_EXCL_WRITE);
  assign atomic_rd = is_atomic && (s3_op.req.atop[5:4] != ATOP_TYPE_STORE);

  // ---------------------------------------------------------------------------------------
  // Snoop filter: holders H and unique U of the hit way, O = H without the requester. A
  // directory entry with bad parity reads as held by every coherent port, not unique.
  // ---------------------------------------------------------------------------------------
  localparam int unsigned Coh = CFG.coh_ports;
  localparam int unsigned DirW = cfg_dir_entry_w(CFG);

  logic [DirW-1:0] dir_e;
  logic            dir_bad;
  logic [ Coh-1:0] dir_h;
  logic            dir_u;
  logic [ Coh-1:0] req_pb;  // the requester's holder bit (none for a non-coherent port)
  logic [ Coh-1:0] dir_o;
  coh_e            coh;

  always_comb begin
    dir_e = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      if (hit_oh[w]) dir_e = dir_e | dir_ents[w];
    end
    dir_bad = ^dir_e;
    dir_h   = dir_bad ? coh_en : dir_e[Coh-1:0];
    dir_u   = !dir_bad && dir_e[Coh];
    for (int unsigned p = 0; p < Coh; p++) req_pb[p] = (s3_op.req.port == PORT_IDX_W'(p));
    dir_o = dir_h & ~req_pb;
  end

  // A refetch's way that an L1 may hold (or whose entry has bad parity) is back-invalidated
  // before it is invalidated: CleanInvalid to its holders (inclusion). Until the update pass,
  // and while a snoop or grant entry holds the line, the refetch keeps the way: it is written
  // back valid and clean at T4 (a write's or an atomic's own T4 set its dirty bit, and neither
  // was performed) and the refetch replays as a refetch
  logic [DirW-1:0] rf_dir;
  logic [ Coh-1:0] rf_h;
  logic            rf_held;
  always_comb begin
    rf_dir = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      if (frc_ways[w]) rf_dir = rf_dir | dir_ents[w];
    end
    rf_h    = (^rf_dir) ? coh_en : rf_dir[Coh-1:0];
    rf_held = s3_op.src == SRC_REFETCH && (rf_h != '0);
  end
  assign rf_keep = s3_op.valid && (frc_ways != '0) && (rf_held || snp_lk_hit);

  // A refetch with another refetch of its set behind it in T2 is not locked out by it, but
  // that one's line may still be dirty by its write's own T4 (not performed) and must not be
  // chosen as a victim: this pass invalidates its own way and replays instead of allocating,
  // unless it snoops the holders of its line first (a snoop decision allocates nothing)
  logic rf_nalloc;
  assign rf_nalloc = rf_behind && !rf_held;

  // Prefetches, fills and other passes carry no coherence kind
  assign coh = (s3_op.src == SRC_NEW || s3_op.src == SRC_REFETCH) ? s3_op.req.coh : COH_NONE;

  // A read or exclusive read (whatever its read-allocate hint) that misses in the tags and whose
  // victim entry holds its whole line; a refetch, a cache-as-RAM window line and a tracking read
  // are not served (the answer would take no grant and leave no directory entry: a tracking read
  // waits for the entry's write response, then misses and is fetched)
  assign is_trk = coh_is_tracking(coh);
  assign vb_serve = vc_hit && vc_ready && !hit_any && is_rd && !car && !is_trk &&
      s3_op.src != SRC_REFETCH;

  // A replayed tracking read whose wait for the fill of its line (its own fetch, or a pending
  // MSHR it found) ended in a memory error carries that fill's response (gib_replay_queue)
  assign trk_fail = is_trk && s3_op.has_entry && s3_op.fill_resp != RESP_OKAY;

  // A lookup that must snoop first: ReadClean to O (a unique holder may be dirty) or
  // CleanInvalid to O or H; the request takes an entry at T4 and waits for its update pass
  function automatic op_t decide_snoop(op_t o, logic ci, logic [Coh-1:0] tgt);
    op_t r;
    r                  = o;
    r.act              = ACT_SNOOP;
    // The entry is taken at T4: a younger pass of the set in T3 replays, so that it sees the
    // entry's line lock and never takes a second entry for the line
    r.sset             = 1'b1;
    r.snp_ci           = ci;
    r.snp_tgt          = '0;
    r.snp_tgt[Coh-1:0] = tgt;
    return r;
  endfunction

  // Action of a fill or a scrub
  function automatic op_t decide_write(op_t o, logic drop);
    op_t r;
    r = o;
    if (drop) begin
      r.act = ACT_DROP;
    end else begin
      r.act  = (o.src == SRC_FILL) ? ACT_FILL : ACT_SCRUB;
      r.blk  = 1'b1;
      r.sset = 1'b1;
    end
    return r;
  endfunction

  // Action of a lookup that found its line in the tags
  function automatic op_t decide_hit(op_t o);
    op_t r;
    r = o;
    if (is_pf) begin
      r.act = ACT_DROP;
    end else if (is_wr) begin
      if (hw_ok && (sc_ok || o.req.full_line)) begin
        r.act  = ACT_HIT_WRITE;
        r.blk  = 1'b1;
        r.sset = 1'b1;
        r.hw   = 1'b1;
        r.rf   = !o.req.full_line;
      end else begin
        r = op_replay(o, WAIT_RSP, '0);
      end
    end else if (hr_ok) begin
      r.act  = ACT_HIT_READ;
      r.hr   = 1'b1;
      r.rf   = 1'b1;
      // The first demand hit to a prefetched line clears its prefetched bit
      r.blk  = hit_pf;
      r.sset = hit_pf;
    end else begin
      r = op_replay(o, WAIT_RSP, '0);
    end
    return r;
  endfunction

  // Action of an atomic that found its line: a lock entry and room for its responses and for
  // a scrub or refetch (an uncorrectable word found at D2). T1 admits an atomic only when it
  // will find a lock entry here (gib_tag_select), so the retry on at_lk_free low is a guard
  // that the bound checker shows is never taken.
  function automatic op_t decide_atomic(op_t o);
    op_t r;
    r = o;
    if (!(hw_ok && sc_ok && (hr_ok || !atomic_rd))) begin
      r = op_replay(o, WAIT_RSP, '0);
    end else if (!at_lk_free) begin
      r = op_replay(o, WAIT_NONE, '0);
    end else begin
      r.act  = ACT_ATOMIC;
      r.blk  = 1'b1;
      r.sset = 1'b1;
      r.hw   = 1'b1;
      r.hr   = atomic_rd;
      r.rf   = 1'b1;
    end
    return r;
  endfunction

  // Action of a lookup that missed in the tags
  function automatic op_t decide_miss(op_t o);
    op_t r;
    r = o;
    if (mc_hit) begin
      if (is_pf) begin
        r.act = ACT_DROP;
      end else if (!mc_filling && mc_room && (is_rd || mc_install)) begin
        r.act  = ACT_MERGE;
        r.sset = 1'b1;
      end else begin
        r = op_replay(o, WAIT_MSHR, WAIT_IDX_W'(mc_idx));
      end
    end else if (car) begin
      // Zero-fill: room for every response the pass may give (an atomic's only if no way is
      // free at T4: then it is answered SLVERR)
      if (is_pf) begin
        r.act = ACT_DROP;
      end else if ((is_wr || is_atomic) ? (hw_ok && (hr_ok || !atomic_rd)) : hr_ok) begin
        r.act  = ACT_CAR_FILL;
        r.blk  = 1'b1;
        r.sset = 1'b1;
        r.hw   = is_wr || is_atomic;
        r.hr   = is_rd || atomic_rd;
      end else begin
        r = op_replay(o, WAIT_RSP, '0);
      end
    end else if (is_wr && o.req.full_line) begin
      if (hw_ok) begin
        r.act  = ACT_FULL_WR;
        r.blk  = 1'b1;
        r.sset = 1'b1;
        r.hw   = 1'b1;
      end else begin
        r = op_replay(o, WAIT_RSP, '0);
      end
    end else begin
      r.act  = ACT_ALLOC;
      r.blk  = 1'b1;
      r.sset = 1'b1;
    end
    return r;
  endfunction

  // Maintenance step pass: a line step looks its line up (pending MSHR, then victim buffer,
  // then the hit way); a set pass covers the ways of its mask. The pass writes tags (blk,
  // sset) only if a covered way may change: T4 acts on a subset of what is seen here.
  logic [Ways-1:0] m_cov;
  logic [Ways-1:0] m_val;
  logic [Ways-1:0] m_dirty;
  logic [Ways-1:0] m_held;  // covered valid ways an L1 may hold: back-invalidated at T4
  logic            m_wr;

  always_comb begin
    m_cov = mt_line ? hit_oh : s3_op.way_oh[Ways-1:0];
    for (int unsigned w = 0; w < Ways; w++) begin
      m_val[w]   = m_cov[w] && entries[w][EValid];
      m_dirty[w] = m_val[w] && entries[w][EDirty];
      m_held[w]  = m_val[w] && ((dir_ents[w][Coh-1:0] != '0) || (^dir_ents[w]));
    end
    m_wr = mt_init || ((mt_op == MOP_CLEAN) ? (m_dirty != '0) : (m_val != '0));
  end

  function automatic op_t decide_maint(op_t o);
    op_t r;
    r = o;
    if (sset || lock_hit || (mt_line && (at_lk_hit || snp_lk_hit))) begin
      r = op_replay(o, WAIT_NONE, '0);
    end else if (mt_line && mc_hit) begin
      r = op_replay(o, WAIT_MSHR, WAIT_IDX_W'(mc_idx));
    end else if (mt_line && vc_hit) begin
      r = op_replay(o, WAIT_VB, WAIT_IDX_W'(vc_idx));
    end else begin
      r.act              = ACT_MAINT;
      r.way_oh           = '0;
      r.way_oh[Ways-1:0] = m_cov;
      r.blk              = m_wr || (mt_line && mt_op == MOP_FETCH_LOCK);
      r.sset             = m_wr || (mt_line && mt_op == MOP_FETCH_LOCK) || (m_held != '0);
    end
    return r;
  endfunction

  always_comb begin
    d         = s3_op;
    d.act     = ACT_NONE;
    d.blk     = 1'b0;
    d.sset    = 1'b0;
    d.hr      = 1'b0;
    d.hw      = 1'b0;
    d.rf      = 1'b0;
    d.fr      = 1'b0;
    d.dirty   = hit_e[EDirty];
    d.car     = car;
    d.mshr    = (s3_op.src == SRC_FILL) ? s3_op.mshr : mc_idx;
    d.grant   = 1'b0;
    d.snp_ci  = 1'b0;
    d.snp_tgt = '0;
    d.snp_err = 1'b0;
    if (s3_op.valid) begin
      if (s3_op.src == SRC_SNOOP) begin
        // Update pass of a snoop entry: never replays; it writes the directory, and the tag
        // and data of a dirty line, from the set as forwarded to its T4
        d.act  = ACT_SNP_UPD;
        d.blk  = 1'b1;
        d.sset = 1'b1;
      end else if (s3_op.src == SRC_FILL) begin
        d = decide_write(d, 1'b0);
      end else if (s3_op.src == SRC_SCRUB) begin
        d = decide_write(d, sset || at_lk_hit || !(|(hit_ways & s3_op.way_oh[Ways-1:0])));
      end else if (s3_op.src == SRC_MAINT) begin
        d = decide_maint(d);
      end else if (s3_op.src == SRC_ATDIRTY) begin
        // Dirty step of an AtomicCompare: never replays (its T4 takes the set as written by the
        // passes since its tag read); the locked line is still in its way. A failed compare
        // leaves the dirty bit as it was.
        if (at_dw_dirty && hit_any) begin
          d.act  = ACT_AT_DIRTY;
          d.blk  = 1'b1;
          d.sset = 1'b1;
        end else begin
          d.act = ACT_DROP;
        end
      end else if (sset || lock || rf_nalloc) begin
        // A prefetch never replays: any hazard drops it. A line locked by the atomics unit
        // waits for that lock's release (at most the atomic's six cycles from T3 to A3, or
        // until a fetched line's atomic has executed), also behind a stale tag read or a
        // refetch's lock, which the re-entry checks again. A refetch's set or line lock waits
        // for the next refetch from the scrub queue at T4 or freed locking entry (the lock
        // met here ends or changes only there): a replay ready at once would keep the scrub
        // queue, below the replays at T1, or the younger locking entry, behind the older
        // replays, out for ever. A stale tag read (the older pass leaves D2 within three
        // cycles) retries at once, and so does a refetch that may not allocate: it has
        // invalidated its way at its T4 unless its read was stale, and comes back as an
        // ordinary request that the other refetch's locks hold like any (waiting for that
        // refetch instead would deadlock: that one, behind it, is locked by it at T4).
        if (is_pf) d.act = ACT_DROP;
        else if (at_lk_hit) d = op_replay(d, WAIT_LOCK, at_lk_id);
        else if (lock_hit) d = op_replay(d, WAIT_REFETCH, '0);
        else d = op_replay(d, WAIT_NONE, '0);
      end else if (is_exw && (!mx_armed || (|inv_ways)) && s3_op.src != SRC_REFETCH) begin
        // Not armed: answered OKAY, nothing written, monitor unchanged. A refetch was armed
        // at its first pass, and the set lock has kept every other request out since. A tag
        // parity error met by this lookup may have lost the line: it fails as not armed, and
        // the error disarms the set at T4.
        if (hw_ok) begin
          d.act = ACT_RESP;
          d.hw  = 1'b1;
        end else begin
          d = op_replay(d, WAIT_RSP, '0);
        end
      end else if (is_atomic && (!at_legal || at_fa_failed)) begin
        // Illegal, or its fetch answered a memory error: SLVERR, no lock, no write
        if (hw_ok && (hr_ok || !atomic_rd)) begin
          d.act = ACT_RESP;
          d.hw  = 1'b1;
          d.hr  = atomic_rd;
        end else begin
          d = op_replay(d, WAIT_RSP, '0);
        end
      end else if (vb_serve) begin
        // A read that misses in the tags is answered from the line of its victim entry, held
        // or sent, without waiting for the write response: the entry holds the newest copy
        // (every write, atomic and miss of the line waits for the entry) and the answer
        // installs nothing. Room in the hit read buffer as for a read hit.
        if (hr_ok) begin
          d.act    = ACT_VB_READ;
          d.hr     = 1'b1;
          d.vb_idx = vc_idx;
        end else begin
          d = op_replay(d, WAIT_RSP, '0);
        end
      end else if (vc_hit && !(vc_kept && hit_any && (is_rd || is_pf) && !is_trk &&
                               s3_op.src != SRC_REFETCH)) begin
        // A line in the victim buffer waits for the entry's write response, except a read hit
        // (or a prefetch, dropped on the hit below) to a line a clean keeps valid: the cache and
        // the entry hold the same data. A refetch invalidates its way and misses, so it waits.
        // A tracking read waits too: no L1 holds a line while its clean's writeback is out, so
        // no snoop can make the line dirty again (and evict it) before that write response
        if (is_pf) d.act = ACT_DROP;
        else d = op_replay(d, WAIT_VB, WAIT_IDX_W'(vc_idx));
      end else if (snp_tg_to) begin
        // The trigger of a snoop that timed out: SLVERR (read data zero, nothing written)
        if ((is_rd || coh_is_tracking(coh)) ? hr_ok : (hw_ok && (hr_ok || !atomic_rd))) begin
          d.act       = ACT_RESP;
          d.hr        = !is_wr && !(is_atomic && !atomic_rd);
          d.hw        = is_wr || is_atomic;
          d.snp_err   = 1'b1;
          d.fill_resp = RESP_OKAY;
        end else begin
          d = op_replay(d, WAIT_RSP, '0);
        end
      end else if (snp_lk_hit) begin
        // A snoop or grant entry holds the line: wait for it (a prefetch is dropped)
        if (is_pf) d.act = ACT_DROP;
        else d = op_replay(d, WAIT_SNP, WAIT_IDX_W'(snp_lk_idx));
      end else if (rf_held) begin
        // A refetch of a line an L1 may hold: back-invalidation of its holders first
        d = decide_snoop(d, 1'b1, rf_h);
      end else if (hit_any && (coh == COH_READ_ONCE || coh == COH_READ_SHARED) && dir_u &&
                   (dir_o != '0)) begin
        d = decide_snoop(d, 1'b0, dir_o);
      end else if (hit_any && (coh == COH_READ_UNIQUE || coh == COH_CLEAN_UNIQUE) &&
                   (dir_o != '0)) begin
        d = decide_snoop(d, 1'b1, dir_o);
      end else if (hit_any && coh == COH_WRITE_UNIQUE && (dir_h != '0)) begin
        d = decide_snoop(d, 1'b1, dir_h);
      end else if ((coh == COH_WRITE_BACK || coh == COH_WRITE_CLEAN) &&
                   !(hit_any && dir_u && dir_h == req_pb && req_pb != '0)) begin
        // Not from the unique holder (or the line is not here): OKAY, nothing written
        if (hw_ok) begin
          d.act = ACT_RESP;
          d.hw  = 1'b1;
        end else begin
          d = op_replay(d, WAIT_RSP, '0);
        end
      end else if (coh == COH_EVICT) begin
        // OKAY; a hit removes the requester as a holder at T4 (a directory write)
        if (hw_ok) begin
          d.act  = ACT_RESP;
          d.hw   = 1'b1;
          d.sset = hit_any;
        end else begin
          d = op_replay(d, WAIT_RSP, '0);
        end
      end else if (hit_any && coh_is_tracking(coh)) begin
        // Answered as a read hit (CleanUnique too: its one beat), under a grant taken at T4;
        // the directory write at T4 makes younger tag reads of the set stale
        d = decide_hit(d);
        if (d.act == ACT_HIT_READ) begin
          d.grant = 1'b1;
          d.sset  = 1'b1;
        end
      end else if (hit_any && is_atomic) begin
        d = decide_atomic(d);
      end else if (hit_any) begin
        d = decide_hit(d);
      end else if (trk_fail) begin
        // A tracking read miss whose awaited fill failed: the fill's response on every response
        // of its read return (data zero), no grant, no directory entry, nothing installed
        if (hr_ok) begin
          d.act = ACT_RESP;
          d.hr  = 1'b1;
        end else begin
          d = op_replay(d, WAIT_RSP, '0);
        end
      end else if (coh_is_tracking(coh) && mc_hit) begin
        // A tracking read never merges: it waits for the pending fill and then hits
        d = op_replay(d, WAIT_MSHR, WAIT_IDX_W'(mc_idx));
      end else if (coh_is_tracking(coh) && !car) begin
        // Fetched by a targetless MSHR (as an atomic's line); answered by its hit after the fill
        // under a grant, or with the fill's error if the fill fails
        d.act  = ACT_ALLOC;
        d.blk  = 1'b1;
        d.sset = 1'b1;
      end else if (is_atomic && mc_hit) begin
        // An atomic never merges: it waits for the pending fill and then hits
        d = op_replay(d, WAIT_MSHR, WAIT_IDX_W'(mc_idx));
      end else begin
        // A tracking read in a cache-as-RAM window zero-fills here; T4 replays it without an
        // answer, and it is answered by its hit on the zero line under a grant
        d = decide_miss(d);
      end
      // Parity errors and refetches invalidate ways at T4 whatever the action, unless an older
      // pass to the set makes this tag read stale (the pass replays and reads the set again)
      if ((|inv_ways) && !sset) begin
        d.blk  = 1'b1;
        d.sset = 1'b1;
      end
    end
  end

  assign s3_dec       = d;
  assign at_lk_set_en = s3_op.valid && d.act == ACT_ATOMIC;

  // Fields of the T4 operation that the hazard checks do not read
  logic unused;
  assign unused = ^{s4_op};

  logic unused_cell_outputs;
  assign unused_cell_outputs = ^{hit_enc_idx};

endmodule
