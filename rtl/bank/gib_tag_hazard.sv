// gib_tag_hazard: T3 of one bank's tag pipeline: hit way, hazard checks and the action.
//
// Function: selects the hit way (lowest hit way; a line is installed once) and checks, in
//   this order: an older operation to the same set in T4, D1 or D2 that writes state (its
//   tags are newer than this tag read), a lock on the line, room in the hit response buffers
//   and, for a read, in the scrub queue (a read hit may leave a scrub or refetch), counting
//   what T4-D2 already hold, a match in the victim buffer (replay until that entry's write
//   response), a hit, a pending MSHR (merge as a
//   secondary target while it is not filling and has room, else replay until its release), a
//   full-line write miss, else a miss (allocation at T4). A prefetch never replays: any hazard
//   or hit drops it. A fill and a scrub write the set (blk, sset); a scrub whose way no longer
//   holds its line is dropped. Parity errors and refetches invalidate ways at T4 whatever the
//   action, unless the tag read is stale (an older pass to the set: the op replays instead).
// Latency: combinational from the T3 register and the MSHR file and victim buffer lookups,
//   which answer in the same cycle; the decision is registered into T4 by gib_tag_pipe.
// Handshakes: none. The merge buffer read is enabled at T3 for every fill and for every write
//   that finds a pending MSHR, before the decision, to keep the enable off the decision path.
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
    // Older operations: T4 and the post stages D1, D2 (index 0 D1)
    input gib_bank_pkg::op_t s4_op,
    input logic [1:0] post_sset,
    input logic [1:0][gib_pkg::SET_IDX_W-1:0] post_set,
    input logic [1:0] post_hr,
    input logic [1:0] post_hw,
    // Hit response buffer occupancy
    input logic [$clog2(HIT_DEPTH+1)-1:0] hr_count,
    input logic [$clog2(HIT_DEPTH+1)-1:0] hw_count,
    input logic [$clog2(SC_DEPTH+1)-1:0] sc_count,
    // Lock (atomics and maintenance)
    input logic lock_valid,
    input logic [gib_pkg::LINE_ADDR_W-1:0] lock_line,
    // MSHR file lookup
    output logic [gib_pkg::LINE_ADDR_W-1:0] mc_line,
    output logic [gib_pkg::cfg_set_w(CFG)-1:0] mc_set,
    input logic mc_hit,
    input logic [gib_pkg::MSHR_IDX_W-1:0] mc_idx,
    input logic mc_filling,
    input logic mc_install,
    input logic mc_room,
    output logic mb_rd_en,
    output logic [gib_pkg::MSHR_IDX_W-1:0] mb_rd_mshr,
    // Victim buffer lookup
    output logic [gib_pkg::LINE_ADDR_W-1:0] vc_line,
    input logic vc_hit,
    input logic [gib_pkg::VB_IDX_W-1:0] vc_idx,
    // Decision
    output gib_bank_pkg::op_t s3_dec,
    output logic [CFG.num_ways-1:0] hit_oh,
    output logic hit_pf,
    output logic [gib_pkg::TAG_LAT_W-1:0] hit_lat,
    output logic stale
);

  import gib_pkg::*;
  import gib_bank_pkg::*;

  localparam int unsigned Ways = CFG.num_ways;
  localparam int unsigned SetW = cfg_set_w(CFG);
  localparam int unsigned TagW = cfg_tag_w(CFG);
  localparam int unsigned EntryW = cfg_tag_entry_w(CFG);
  localparam int unsigned HitCntW = $clog2(HIT_DEPTH + 1);
  // Tag entry fields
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
  logic                                              is_rd;
  logic                                              is_wr;
  logic                                              is_pf;
  logic                                              is_atomic;
  logic                                              is_exw;
  logic                                              atomic_rd;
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
  assign lock  = lock_valid && (lock_line == s3_op.req.line_addr);

  // Response buffer room: entries held plus the responses committed in T4, D1 and D2
  always_comb begin
    hr_use = (HitCntW + 1)'(hr_count) + (HitCntW + 1)'(s4_op.valid && s4_op.hr) +
        (HitCntW + 1)'(post_hr[0]) + (HitCntW + 1)'(post_hr[1]);
    hw_use = (HitCntW + 1)'(hw_count) + (HitCntW + 1)'(s4_op.valid && s4_op.hw) +
        (HitCntW + 1)'(post_hw[0]) + (HitCntW + 1)'(post_hw[1]);
  end

  // Every read hit in flight may leave a scrub or refetch: the scrub queue keeps room for each
  always_comb begin
    sc_use = 32'(sc_count) + 32'(s4_op.valid && s4_op.hr) + 32'(post_hr[0]) + 32'(post_hr[1]);
  end

  assign hr_ok     = (hr_use < (HitCntW + 1)'(HIT_DEPTH)) && (sc_use < SC_DEPTH);
  assign hw_ok     = hw_use < (HitCntW + 1)'(HIT_DEPTH);
  assign is_rd     = (s3_op.req.op == OP_READ) || (s3_op.req.op == OP_EXCL_READ);
  assign is_wr     = (s3_op.req.op == OP_WRITE);
  assign is_pf     = (s3_op.req.op == OP_PREFETCH);
  assign is_atomic = (s3_op.req.op == OP_ATOMIC);
  assign is_exw    = (s3_op.req.op == OP_EXCL_WRITE);
  assign atomic_rd = is_atomic && (s3_op.req.atop[5:4] != ATOP_TYPE_STORE);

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
      if (hw_ok) begin
        r.act  = ACT_HIT_WRITE;
        r.blk  = 1'b1;
        r.sset = 1'b1;
        r.hw   = 1'b1;
      end else begin
        r = op_replay(o, WAIT_RSP, '0);
      end
    end else if (hr_ok) begin
      r.act  = ACT_HIT_READ;
      r.hr   = 1'b1;
      // The first demand hit to a prefetched line clears its prefetched bit
      r.blk  = hit_pf;
      r.sset = hit_pf;
    end else begin
      r = op_replay(o, WAIT_RSP, '0);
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

  always_comb begin
    d       = s3_op;
    d.act   = ACT_NONE;
    d.blk   = 1'b0;
    d.sset  = 1'b0;
    d.hr    = 1'b0;
    d.hw    = 1'b0;
    d.dirty = hit_e[EDirty];
    d.mshr  = (s3_op.src == SRC_FILL) ? s3_op.mshr : mc_idx;
    if (s3_op.valid) begin
      if (s3_op.src == SRC_FILL) begin
        d = decide_write(d, 1'b0);
      end else if (s3_op.src == SRC_SCRUB) begin
        d = decide_write(d, sset || !(|(hit_ways & s3_op.way_oh[Ways-1:0])));
      end else if (sset || lock) begin
        // A prefetch never replays: any hazard drops it
        if (is_pf) d.act = ACT_DROP;
        else d = op_replay(d, WAIT_NONE, '0);
      end else if (is_exw) begin
        if (hw_ok) begin
          d.act = ACT_RESP;
          d.hw  = 1'b1;
        end else begin
          d = op_replay(d, WAIT_RSP, '0);
        end
      end else if (is_atomic) begin
        if (hw_ok && (hr_ok || !atomic_rd)) begin
          d.act = ACT_RESP;
          d.hw  = 1'b1;
          d.hr  = atomic_rd;
        end else begin
          d = op_replay(d, WAIT_RSP, '0);
        end
      end else if (vc_hit) begin
        if (is_pf) d.act = ACT_DROP;
        else d = op_replay(d, WAIT_VB, WAIT_IDX_W'(vc_idx));
      end else if (hit_any) begin
        d = decide_hit(d);
      end else begin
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

  assign s3_dec     = d;

  // Merge buffer read for a write merge (old bytes) or a fill (merged writes), enabled whenever
  // a write finds a pending MSHR: the enable does not wait for the T3 decision
  assign mb_rd_en   = s3_op.valid && ((s3_op.src == SRC_FILL) || (is_wr && mc_hit));
  assign mb_rd_mshr = d.mshr;

  // Fields of the T4 operation that the hazard checks do not read
  logic unused;
  assign unused = ^{s4_op};

  logic unused_cell_outputs;
  assign unused_cell_outputs = ^{hit_enc_idx};

endmodule
