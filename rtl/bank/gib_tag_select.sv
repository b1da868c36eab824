// gib_tag_select: T1 input selection and admission of one bank's tag pipeline.
//
// Function: picks one operation a cycle by priority: fill, snoop update pass, replay, scrub or
//   refetch, maintenance step pass, new request, prefetch. A new request or a prefetch enters
//   only while the replay queue has more free entries than the operations in flight that may
//   still need one (lookups in T2-T4 without one, read hits and partial write hits in D1-D2,
//   which may come back as refetches, the scrub queue's entries), so the scrub queue's
//   refetches enter unchecked. A fill enters only while the fill response buffer has an entry
//   for it and for every fill in T2-T4. A fill needs no tag read; any other operation reads the
//   set's tags in every way. T1 is idle while the tag sweep runs, in a cycle whose T4 operation
//   writes tags (s4_blk: the bubble for that operation's D3 data write) and in an atomic's
//   write slot (hold: no data RAM read at T4 in its RAM write cycle; an AtomicCompare's dirty
//   step, dw_valid, takes that slot, tags only). An atomic (replayed, refetched or new) enters
//   only with no atomic in T2 or T3 and a lock entry free at its T3 (at_free_t1; at_ok), so it
//   never finds the lock entries taken at T3; else the replay queue withholds it, a refetch
//   waits, and a new one waits (no prefetch).
// Latency: combinational; the selected operation is registered into T2 by gib_tag_pipe.
// Handshakes: *_pop is high in the cycle the source is taken (its valid was high).
module gib_tag_select #(
    parameter string         CONFIG   = "datacenter_nvme",
    parameter gib_pkg::cfg_t CFG      = gib_pkg::cfg_by_name(CONFIG),
    parameter int unsigned   SC_DEPTH = 4,
    parameter int unsigned   FR_CNT_W = 3
) (
    // Control
    input  logic                                               init_busy,
    input  logic                                               hold,
    // Atomics unit: a lock entry is free two cycles from now unless a lock is set meanwhile
    input  logic                                               at_free_t1,
    output logic                                               at_ok,
    // Dirty step of an AtomicCompare, offered in its write slot (hold high)
    input  logic                                               dw_valid,
    input  logic                 [   gib_pkg::LINE_ADDR_W-1:0] dw_line,
    // Pipeline state: lookups in flight and the T4 tag write
    input  gib_bank_pkg::op_t                                  s2_op,
    input  gib_bank_pkg::op_t                                  s3_op,
    input  gib_bank_pkg::op_t                                  s4_op,
    input  logic                 [                        1:0] post_rf,
    input  logic                 [               FR_CNT_W-1:0] fr_free,
    // Fill queue of the MSHR file
    input  logic                                               fq_valid,
    input  logic                 [    gib_pkg::MSHR_IDX_W-1:0] fq_idx,
    input  gib_pkg::axi_resp_e                                 fq_resp,
    input  logic                 [        gib_pkg::TIME_W-1:0] fq_lat,
    input  logic                 [   gib_pkg::LINE_ADDR_W-1:0] fq_line,
    output logic                                               fq_pop,
    // Replay queue
    input  logic                                               rq_valid,
    input  logic                 [ gib_bank_pkg::RQ_IDX_W-1:0] rq_idx,
    input  gib_pkg::line_req_t                                 rq_req,
    input  gib_bank_pkg::src_e                                 rq_src,
    input  logic                                               rq_snp,
    input  gib_pkg::axi_resp_e                                 rq_fresp,
    output logic                                               rq_pop,
    input  logic                 [   gib_bank_pkg::RQ_IDX_W:0] rq_free_count,
    // Scrub register
    input  logic                                               sc_valid,
    input  gib_bank_pkg::scrub_e                               sc_kind,
    input  gib_pkg::line_req_t                                 sc_req,
    input  logic                 [      gib_pkg::MAX_WAYS-1:0] sc_way_oh,
    output logic                                               sc_pop,
    input  logic                 [     $clog2(SC_DEPTH+1)-1:0] sc_count,
    // Maintenance step unit: one step pass (a line, or a set with its covered ways)
    input  logic                                               mt_valid,
    input  logic                 [   gib_pkg::LINE_ADDR_W-1:0] mt_line,
    input  logic                 [      gib_pkg::MAX_WAYS-1:0] mt_cov,
    output logic                                               mt_pop,
    // Snoop unit: update pass of an entry whose responses are all in
    input  logic                                               up_valid,
    input  logic                 [     gib_pkg::SNP_IDX_W-1:0] up_idx,
    input  logic                 [   gib_pkg::LINE_ADDR_W-1:0] up_line,
    output logic                                               up_pop,
    // Demand and prefetch input queues
    input  logic                                               nq_valid,
    input  gib_pkg::line_req_t                                 nq_req,
    output logic                                               nq_pop,
    input  logic                                               pq_valid,
    input  gib_pkg::line_req_t                                 pq_req,
    output logic                                               pq_pop,
    // Selected operation and tag read
    output gib_bank_pkg::op_t                                  t1_op,
    output logic                                               admit,
    output logic                                               ta_rd_en,
    output logic                 [gib_pkg::cfg_set_w(CFG)-1:0] ta_rd_set
);

  import gib_pkg::*;
  import gib_bank_pkg::*;

  localparam int unsigned SetW = cfg_set_w(CFG);

  if (!cfg_check(CFG)) begin : g_cfg_check
    $error("gib_tag_select: illegal configuration");
  end

  localparam int unsigned NeedW = $clog2(SC_DEPTH + 6);

  logic [1:0] entryless;  // lookups in T2-T4 without a replay entry
  logic [1:0] fills;  // fills in T2-T4
  logic       fill_room;
  logic       t1_block;
  op_t        t1;

  // Each lookup without an entry may need a new replay entry at its T4
  always_comb begin
    entryless = 2'(s2_op.valid && src_is_lookup(s2_op.src) && !s2_op.has_entry) +
        2'(s3_op.valid && src_is_lookup(s3_op.src) && !s3_op.has_entry) +
        2'(s4_op.valid && src_is_lookup(s4_op.src) && !s4_op.has_entry);
  end

  always_comb begin
    fills = 2'(s2_op.valid && s2_op.src == SRC_FILL) + 2'(s3_op.valid && s3_op.src == SRC_FILL) +
        2'(s4_op.valid && s4_op.src == SRC_FILL);
  end

  assign fill_room = 32'(fr_free) > 32'(fills);

  logic [NeedW-1:0] need;  // replay entries that the operations in flight may still take

  // Lookups in T2-T4 without an entry, read hits and partial write hits in D1 and D2 (a clean
  // line with an uncorrectable word is sent back as a refetch) and the scrub queue's entries
  assign need     = NeedW'(entryless) + NeedW'(post_rf[0]) + NeedW'(post_rf[1]) + NeedW'(sc_count);
  assign admit    = 32'(rq_free_count) > 32'(need);
  assign t1_block = init_busy || hold || (s4_op.valid && s4_op.blk);

  // An atomic lookup in T2 or T3 may set a lock in this cycle or the next, after which no lock
  // is set for two cycles; the lock entries themselves free at fixed stages (at_free_t1). An
  // atomic taken now while at_ok holds therefore finds a lock entry at its T3.
  logic s2_atomic;
  logic s3_atomic;
  assign s2_atomic = s2_op.valid && src_is_lookup(s2_op.src) && (s2_op.req.op == OP_ATOMIC);
  assign s3_atomic = s3_op.valid && src_is_lookup(s3_op.src) && (s3_op.req.op == OP_ATOMIC);
  assign at_ok     = at_free_t1 && !s2_atomic && !s3_atomic;

  // Priority select: fill, replay, scrub or refetch, maintenance step, new request, prefetch
  always_comb begin
    t1     = '0;
    fq_pop = 1'b0;
    rq_pop = 1'b0;
    sc_pop = 1'b0;
    nq_pop = 1'b0;
    pq_pop = 1'b0;
    mt_pop = 1'b0;
    up_pop = 1'b0;
    if (dw_valid && !init_busy && !(s4_op.valid && s4_op.blk)) begin
      // The write slot of an AtomicCompare carries its dirty step (a tag read and, at T4, the
      // tag write of a matching compare); T4 is empty in this cycle (the atomic's own tag write
      // bubble is three cycles before), so the tag RAM has one access
      t1.valid         = 1'b1;
      t1.src           = SRC_ATDIRTY;
      t1.req.op        = OP_ATOMIC;
      t1.req.line_addr = dw_line;
    end else if (!t1_block) begin
      if (fq_valid && fill_room) begin
        fq_pop           = 1'b1;
        t1.valid         = 1'b1;
        t1.src           = SRC_FILL;
        t1.mshr          = fq_idx;
        t1.fill_resp     = fq_resp;
        t1.fill_lat      = fq_lat;
        t1.req.line_addr = fq_line;
      end else if (up_valid) begin
        // A snoop entry's update pass needs no replay entry and never replays; taken ahead of
        // the replays (which may wait for it) so that every snoop entry completes
        up_pop           = 1'b1;
        t1.valid         = 1'b1;
        t1.src           = SRC_SNOOP;
        t1.req.op        = OP_READ;
        t1.req.line_addr = up_line;
        t1.snp_idx       = up_idx;
      end else if (rq_valid) begin
        rq_pop       = 1'b1;
        t1.valid     = 1'b1;
        t1.src       = rq_src;
        t1.req       = rq_req;
        t1.has_entry = 1'b1;
        t1.rq_idx    = rq_idx;
        t1.snooped   = rq_snp;
        // A tracking read whose awaited fill failed carries that fill's response
        t1.fill_resp = rq_fresp;
      end else if (sc_valid && (at_ok || sc_kind == SCRUB_REWRITE || sc_req.op != OP_ATOMIC)) begin
        // A refetch's replay entry was counted in need while it waited
        sc_pop    = 1'b1;
        t1.valid  = 1'b1;
        t1.src    = (sc_kind == SCRUB_REWRITE) ? SRC_SCRUB : SRC_REFETCH;
        t1.req    = sc_req;
        t1.way_oh = sc_way_oh;
      end else if (mt_valid) begin
        // A step pass needs no replay entry: it is retried from the step unit
        mt_pop             = 1'b1;
        t1.valid           = 1'b1;
        t1.src             = SRC_MAINT;
        t1.req.op          = OP_LOCK_FETCH;  // a fetch and lock that allocates has no target
        t1.req.no_prefetch = 1'b1;  // and its fill does not train the prefetcher
        t1.req.line_addr   = mt_line;
        t1.way_oh          = mt_cov;
      end else if (nq_valid && admit && (at_ok || nq_req.op != OP_ATOMIC)) begin
        nq_pop   = 1'b1;
        t1.valid = 1'b1;
        t1.src   = SRC_NEW;
        t1.req   = nq_req;
      end else if (pq_valid && admit && !nq_valid) begin
        pq_pop   = 1'b1;
        t1.valid = 1'b1;
        t1.src   = SRC_PF;
        t1.req   = pq_req;
      end
    end
    t1.set = SET_IDX_W'(SetW'(set_of(CFG, t1.req.line_addr)));
  end

  assign t1_op     = t1;
  assign ta_rd_en  = t1.valid;
  assign ta_rd_set = SetW'(set_of(CFG, t1.req.line_addr));

  // Fields of the operations in flight that the selection does not read
  logic unused;
  assign unused = ^{s2_op, s3_op, s4_op};

endmodule
