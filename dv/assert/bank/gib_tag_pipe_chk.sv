// gib_tag_pipe_chk: checker of gib_tag_pipe's input selection and tag RAM use, bound to every
// instance.
//
// Checks: admission: a new request or a prefetch enters T1 only while the replay queue's free
//   entries exceed the operations in flight that may still need one (lookups without an entry
//   in T2-T4, counted from the T1 passes of the last three cycles; read hits and partial write
//   hits in D1-D2; the scrub queue's entries); T1 takes at most one valid source a cycle, by
//   priority (fill with fill response room, replay, scrub or refetch, new request, prefetch);
//   a fill needs room for itself and the fills in T2-T4; T1 is idle during the tag sweep, in a
//   tag write cycle of T4 and in an atomic's write slot, but for an AtomicCompare's dirty step,
//   always taken there; no tag RAM read and write in one cycle; a way kept at T4 (one at most)
//   is a refetch's that replays or is answered, and is not also invalidated. Refetch locks
//   (Bank chapter, T3 decisions; Ordering chapter, Pipeline input priority): a T3 lookup that
//   meets a refetch's set or line lock replays on WAIT_REFETCH (WAIT_LOCK under an atomic's
//   lock, WAIT_ENTRY behind an older entry of its line), a prefetch is dropped, and only such
//   a lookup waits on WAIT_REFETCH; a refetch at the scrub queue's head enters T1 within a
//   bound.
// Latency, handshakes: observes only.
module gib_tag_pipe_chk #(
    parameter string         CONFIG = "datacenter_nvme",
    parameter gib_pkg::cfg_t CFG    = gib_pkg::cfg_by_name(CONFIG)
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            init_busy,
    input logic                                            hold,
    input logic                                            dw_valid,
    input gib_bank_pkg::op_t                               t1,
    input gib_bank_pkg::op_t                               s4,
    input logic                 [gib_bank_pkg::RQ_IDX_W:0] rq_free_count,
    input logic                 [                     1:0] post_rf,
    input logic                                            fill_room,
    input logic                 [                     2:0] fr_free,
    input logic                 [                     3:0] sc_count,
    input logic                                            fq_valid,
    input logic                                            fq_pop,
    input logic                                            rq_valid,
    input logic                                            rq_pop,
    input logic                                            sc_valid,
    input logic                                            sc_pop,
    input logic                                            nq_valid,
    input logic                                            nq_pop,
    input logic                                            pq_valid,
    input logic                                            pq_pop,
    input logic                                            ta_rd_en,
    input logic                 [        CFG.num_ways-1:0] ta_wr_en,
    input logic                 [        CFG.num_ways-1:0] keep4,
    input logic                 [        CFG.num_ways-1:0] inv4,
    input logic                                            keep_rp,
    // Operations in T2 and T3
    input gib_bank_pkg::op_t                               s2,
    input gib_bank_pkg::op_t                               s3,
    // Scrub queue head: its kind, an atomic (taken only while T1 admits one), T1 admits one
    input gib_bank_pkg::scrub_e                            sc_kind,
    input logic                                            sc_atomic,
    input logic                                            at_ok,
    // T3 lock lookups: a refetch of the set in the scrub queue, a locking replay entry of the
    // line, an atomic's lock on the line
    input logic                                            sc_lock_hit,
    input logic                                            rql_hit,
    // The T3 lookup holds a line-locking entry itself
    input logic                                            rql_own,
    input logic                                            at_lk_hit,
    // Replay queue write at T4 and its wait condition
    input logic                                            rqw_valid,
    input gib_bank_pkg::wait_e                             rqw_wait
);

  import gib_bank_pkg::*;

  logic              new_lookup;  // a lookup without a replay entry enters T1
  logic              admitted;  // a new request or a prefetch enters T1
  logic        [2:0] admitted_q;  // such lookups now in T2, T3 and T4
  int unsigned       in_flight;
  logic              blocked;

  assign new_lookup = t1.valid && !t1.has_entry &&
      (t1.src == SRC_NEW || t1.src == SRC_PF || t1.src == SRC_REFETCH);
  assign admitted = t1.valid && !t1.has_entry && (t1.src == SRC_NEW || t1.src == SRC_PF);
  assign in_flight = 32'(admitted_q[0]) + 32'(admitted_q[1]) + 32'(admitted_q[2]) +
      32'(post_rf[0]) + 32'(post_rf[1]) + 32'(sc_count);
  assign blocked = init_busy || hold || (s4.valid && s4.blk);

  always_ff @(posedge clk) begin
    if (!rst_n) admitted_q <= '0;
    else admitted_q <= {admitted_q[1:0], new_lookup};
  end

  a_admission :
  assert property (@(posedge clk) disable iff (!rst_n)
      admitted |-> (32'(rq_free_count) > in_flight))
  else
    $error(
        "gib_tag_pipe_chk: lookup admitted with %0d replay entries free and %0d in flight",
        rq_free_count,
        in_flight
    );

  a_one_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {fq_pop, rq_pop, sc_pop, nq_pop, pq_pop}
  ))
  else $error("gib_tag_pipe_chk: more than one source taken in T1");

  a_pop_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!fq_pop || fq_valid) && (!rq_pop || rq_valid) && (!sc_pop || sc_valid) &&
      (!nq_pop || nq_valid) && (!pq_pop || pq_valid))
  else $error("gib_tag_pipe_chk: a source taken without valid");

  // Each source is taken only when no source of higher priority is waiting
  a_priority :
  assert property (@(posedge clk) disable iff (!rst_n)
      (blocked || !fq_valid || !fill_room || fq_pop) && (!rq_pop || !fq_valid || !fill_room) &&
      (!sc_pop || ((!fq_valid || !fill_room) && !rq_valid)) &&
      (!nq_pop || ((!fq_valid || !fill_room) && !rq_valid)) &&
      (!pq_pop || ((!fq_valid || !fill_room) && !rq_valid && !nq_valid)))
  else $error("gib_tag_pipe_chk: T1 input priority violated");

  // Fill response room: the fills in T2-T4 and this one each need an entry
  logic [2:0] fills_q;
  always_ff @(posedge clk) begin
    if (!rst_n) fills_q <= '0;
    else fills_q <= {fills_q[1:0], t1.valid && t1.src == SRC_FILL};
  end

  a_fill_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      fq_pop |-> (32'(fr_free) > 32'(fills_q[0]) + 32'(fills_q[1]) + 32'(fills_q[2])))
  else $error("gib_tag_pipe_chk: fill taken without room in the fill response buffer");

  a_blocked_idle :
  assert property (@(posedge clk) disable iff (!rst_n) blocked |->
      !t1.valid || t1.src == SRC_ATDIRTY)
  else $error("gib_tag_pipe_chk: T1 took an operation in a blocked cycle");

  // The dirty step of an AtomicCompare comes only in its write slot and is never refused (its
  // dirty bit would be lost); its T4 neighbour writes no tags
  a_dirty_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      (t1.valid && t1.src == SRC_ATDIRTY) == dw_valid)
  else $error("gib_tag_pipe_chk: dirty step not taken, or taken without being offered");

  a_dirty_step_slot :
  assert property (@(posedge clk) disable iff (!rst_n) dw_valid |->
      hold && !init_busy && !(s4.valid && s4.blk))
  else $error("gib_tag_pipe_chk: dirty step offered outside a free write slot");

  a_tag_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(ta_rd_en && (ta_wr_en != '0)))
  else $error("gib_tag_pipe_chk: tag RAM read and written in one cycle");

  // keep_rp: the T4 pass replays or is answered; a refetch keeps one way at most
  logic keep_ok;
  assign keep_ok = s4.valid && s4.src == SRC_REFETCH && ((keep4 & inv4) == '0) && keep_rp &&
      ((keep4 & (keep4 - 1'b1)) == '0);

  a_keep :
  assert property (@(posedge clk) disable iff (!rst_n) (keep4 != '0) |-> keep_ok)
  else $error("gib_tag_pipe_chk: kept way %b of a pass that is no refetch or that goes on", keep4);

  // Refetch locks at T3: a refetch of the set in the scrub queue, in T2 or in T4 (set lock),
  // or a replay entry of a refetch holding the line (line lock, looked up by the replay queue).
  // The lookup replays at T4, one cycle later: T4 turns a replay only into WAIT_ENTRY, behind
  // an older entry of the line (per-line order), and never a refetch's.
  logic rf_set2;  // a refetch of the T3 set is in T2
  logic rf_set4;  // or in T4
  logic lookup3;  // a lookup in T3
  logic rf_lock3;  // the T3 lookup meets a refetch lock
  logic rf_lock4;  // the T4 operation met one at T3
  logic at_lock4;  // and the line was locked by an atomic too
  logic pf4;  // it is a prefetch
  logic join4;  // it may be put behind an older entry of its line
  logic rf_wait_ok;

  // Bank chapter, T3 table: a refetch in T3 is not locked by a refetch of its set in T2
  // (behind it), and a lookup holding a line-locking entry is not locked by a refetch of its
  // own line in T2 or T4 (the line locks' age order decides between them)
  assign rf_set2 = s2.valid && s2.src == SRC_REFETCH && s2.set == s3.set &&
      s3.src != SRC_REFETCH && !(rql_own && s2.req.line_addr == s3.req.line_addr);
  assign rf_set4 = s4.valid && s4.src == SRC_REFETCH && s4.set == s3.set &&
      !(rql_own && s4.req.line_addr == s3.req.line_addr);
  assign lookup3 = s3.valid && src_is_lookup(s3.src);
  assign rf_lock3 = lookup3 && (sc_lock_hit || rql_hit || rf_set2 || rf_set4);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rf_lock4 <= 1'b0;
    end else begin
      rf_lock4 <= rf_lock3;
      at_lock4 <= at_lk_hit;
      pf4      <= s3.req.op == gib_pkg::OP_PREFETCH;
      join4    <= !s3.has_entry && s3.src != SRC_REFETCH;
    end
  end

  assign rf_wait_ok = rqw_valid && (rqw_wait == (at_lock4 ? WAIT_LOCK : WAIT_REFETCH) ||
      (join4 && rqw_wait == WAIT_ENTRY));

  a_rf_lock_waits :
  assert property (@(posedge clk) disable iff (!rst_n) rf_lock4 |-> (pf4 ? !rqw_valid : rf_wait_ok))
  else
    $error(
        "gib_tag_pipe_chk: lookup turned away by a refetch lock: replay %0b waiting on %s",
        rqw_valid,
        rqw_wait.name()
    );

  a_rf_wait_cause :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rqw_valid && rqw_wait == WAIT_REFETCH) |-> (rf_lock4 && !at_lock4))
  else $error("gib_tag_pipe_chk: WAIT_REFETCH written for a lookup that met no refetch lock");

  // Progress of a refetch at the scrub queue's head (Ordering chapter, Why no source a replay
  // waits on is starved). While it waits, T1 takes no maintenance step, new request or
  // prefetch, so the replay queue gets no new entries beyond the lookups already in T2-T4;
  // what T1 takes instead is a fill (at most one each two cycles, with its tag write bubble;
  // at most the MSHRs pending plus one per allocation by a replay: about 2 x (16 + 20) in
  // the main configuration), a snoop update pass, or a ready replay, which leaves after one
  // pass for good or waiting on an event of its own. A replay made ready again by an event
  // that wakes every waiter (an MSHR or response room) may pass once per such event before it
  // goes on, so the replay passes stay below about replay depth x (replay depth + 2 x MSHRs),
  // about 1,000 in the main configuration, at most two cycles each with a tag write bubble.
  // The bound is about four times that sum. Only cycles in which T1 may take the refetch are
  // counted: an atomic's waits while T1 admits no atomic (the atomics unit's own stages).
  localparam int unsigned RfEnterBound = 8192;

  int unsigned sc_rf_wait_q;  // cycles the refetch at the head could have entered T1
  logic        sc_rf_head;

  assign sc_rf_head = sc_valid && sc_kind == SCRUB_REFETCH;

  always_ff @(posedge clk) begin
    if (!rst_n || !sc_rf_head || sc_pop) sc_rf_wait_q <= 0;
    else if ((!sc_atomic || at_ok) && sc_rf_wait_q < RfEnterBound) sc_rf_wait_q <= sc_rf_wait_q + 1;
  end

  a_rf_enters :
  assert property (@(posedge clk) disable iff (!rst_n) sc_rf_wait_q < RfEnterBound)
  else
    $error(
        "gib_tag_pipe_chk: refetch at the scrub queue's head kept out of T1 for %0d cycles",
        RfEnterBound
    );

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {t1.valid, fq_pop, rq_pop, sc_pop, nq_pop, pq_pop, ta_rd_en, ta_wr_en, keep4}
  ))
  else $error("gib_tag_pipe_chk: unknown control");

endmodule

bind gib_tag_pipe gib_tag_pipe_chk #(
    .CFG(CFG)
) u_gib_tag_pipe_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .init_busy    (init_busy),
    .hold         (at_t1_hold),
    .dw_valid     (at_dw_valid),
    .t1           (t1),
    .s4           (s4_q),
    .rq_free_count(rq_free_count),
    .post_rf      (post_rf),
    .fill_room    (u_select.fill_room),
    .fr_free      (3'(fr_free)),
    .sc_count     (4'(sc_count)),
    .fq_valid     (fq_valid),
    .fq_pop       (fq_pop),
    .rq_valid     (rq_valid),
    .rq_pop       (rq_pop),
    .sc_valid     (sc_valid),
    .sc_pop       (sc_pop),
    .nq_valid     (nq_valid),
    .nq_pop       (nq_pop),
    .pq_valid     (pq_valid),
    .pq_pop       (pq_pop),
    .ta_rd_en     (ta_rd_en),
    .ta_wr_en     (ta_wr_en),
    .keep4        (keep4_q),
    .inv4         (inv4_q),
    .keep_rp      (s4_x.act == gib_bank_pkg::ACT_REPLAY || s4_x.act == gib_bank_pkg::ACT_RESP),
    .s2           (s2_q),
    .s3           (s3_q),
    .sc_kind      (sc_kind),
    .sc_atomic    (sc_req.op == gib_pkg::OP_ATOMIC),
    .at_ok        (at_t1_ok),
    .sc_lock_hit  (sc_lock_hit),
    .rql_hit      (rql_hit),
    .rql_own      (rql_own),
    .at_lk_hit    (at_lk_hit),
    .rqw_valid    (rqw_valid),
    .rqw_wait     (rqw_wait)
);
