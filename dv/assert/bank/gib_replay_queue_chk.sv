// gib_replay_queue_chk: checker of gib_replay_queue, bound to every instance.
//
// Checks: a new entry is written only with a free entry; an update or a free names an entry in
//   flight; a write and a free never come together; the issued entry is ready; per line at most
//   one tail entry (so a joining request has one predecessor); the free count stays in range;
//   the issued entry is the oldest ready one (allocation order kept here by sequence numbers).
//   WAIT_REFETCH (Bank chapter, Replay queue; Ordering chapter, Pipeline input priority): the
//   wake events (a refetch at T4, a locking entry freed) and the locking entries are tracked
//   here; an entry written waiting is ready in the next cycle exactly when an event came in
//   the cycle before its write, a waiting entry exactly in the cycle after an event; none
//   waits in a second cycle in which no refetch lock is held but by locking entries that
//   wait on WAIT_REFETCH themselves (no event can come); a ready locking entry enters T1
//   within a bound; the T3 line lock lookup finds exactly the locking entries of the line
//   other than the request's own (of two locking entries, only the older stops the younger).
// Latency, handshakes: observes only.
module gib_replay_queue_chk #(
    parameter string         CONFIG = "datacenter_nvme",
    parameter gib_pkg::cfg_t CFG    = gib_pkg::cfg_by_name(CONFIG)
) (
    input logic clk,
    input logic rst_n,
    input logic wr_valid,
    input logic wr_has_entry,
    input logic [gib_bank_pkg::RQ_IDX_W-1:0] wr_idx,
    input logic free_valid,
    input logic [gib_bank_pkg::RQ_IDX_W-1:0] free_idx,
    input logic out_valid,
    input logic out_ready,
    input logic [gib_bank_pkg::RQ_IDX_W-1:0] out_idx,
    input logic [gib_bank_pkg::RQ_IDX_W:0] free_count,
    input logic [$clog2(CFG.replay_depth)-1:0] new_idx,
    input logic [CFG.replay_depth-1:0][1:0] st,
    input logic [CFG.replay_depth-1:0] tail,
    input logic [CFG.replay_depth-1:0][gib_pkg::LINE_ADDR_W-1:0] line,
    // Wait condition of the T4 write
    input gib_bank_pkg::wait_e wr_wait,
    // The new entry is a refetch's: it locks its line until it is freed
    input logic wr_lock,
    // The written request is an atomic (offered only while T1 admits one)
    input logic wr_atomic,
    // T1 admits an atomic in this cycle
    input logic atomic_ok,
    // A refetch is at T4
    input logic rf_t4,
    // Holders of a refetch's set lock outside the queue: the scrub queue holds an entry (a
    // rewrite counts too, so that "no lock" is never claimed wrongly), the operations in T1
    // to T4 (a refetch among them)
    input logic sc_busy,
    input gib_bank_pkg::op_t t1_op,
    input gib_bank_pkg::op_t s2_op,
    input gib_bank_pkg::op_t s3_op,
    input gib_bank_pkg::op_t s4_op,
    // Line lock lookup of the T3 request: its line, its own entry, the result
    input logic [gib_pkg::LINE_ADDR_W-1:0] lk_line,
    input logic lk_excl_valid,
    input logic [gib_bank_pkg::RQ_IDX_W-1:0] lk_excl_idx,
    input logic lk_hit
);

  localparam int unsigned Depth = CFG.replay_depth;
  localparam int unsigned IdxW = $clog2(CFG.replay_depth);
  localparam logic [1:0] StFree = 2'd0;
  localparam logic [1:0] StReady = 2'd2;
  localparam logic [1:0] StInflight = 2'd3;
  localparam logic [1:0] StWait = 2'd1;
  // A ready locking entry enters T1 within this many cycles in which T1 may take it (an
  // atomic's only while T1 admits an atomic): the bound of the scrub queue's refetch in
  // gib_tag_pipe_chk, which gives its reason (the ready replays run dry)
  localparam int unsigned RfEnterBound = 8192;

  logic        dup_tail;
  int unsigned seq_next;  // sequence number of the next new entry
  int unsigned seq_q                                                   [Depth];
  logic        older_ready;  // a ready entry older than the issued one

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_next <= 0;
    end else if (wr_valid && !wr_has_entry) begin
      seq_q[new_idx] <= seq_next;
      seq_next       <= seq_next + 1;
    end
  end

  always_comb begin
    older_ready = 1'b0;
    for (int unsigned i = 0; i < Depth; i++) begin
      if (st[i] == StReady && seq_q[i] < seq_q[out_idx[IdxW-1:0]]) older_ready = 1'b1;
    end
  end

  always_comb begin
    dup_tail = 1'b0;
    for (int unsigned i = 0; i < Depth; i++) begin
      for (int unsigned j = i + 1; j < Depth; j++) begin
        if (st[i] != StFree && st[j] != StFree && tail[i] && tail[j] && line[i] == line[j]) begin
          dup_tail = 1'b1;
        end
      end
    end
  end

  // WAIT_REFETCH. Wait kind last written per entry, locking entries and atomics (as written
  // by T4; a lock is set with a new entry and ends when the entry is freed)
  gib_bank_pkg::wait_e kind_q[Depth];
  logic [Depth-1:0] locking_q;
  logic [Depth-1:0] atomic_q;
  logic [Depth-1:0] in_use;
  logic [Depth-1:0] ready_now;
  logic [Depth-1:0] rf_waiting;  // waiting on WAIT_REFETCH
  logic rf_event;  // a refetch lock ends or moves in this cycle
  logic rf_event_q;
  // A WAIT_REFETCH write of the cycle before: its entry, and an event in the cycle before it
  logic rf_wr_q;
  logic [IdxW-1:0] rf_wr_idx_q;
  logic rf_wr_event_q;
  // Entries waiting on WAIT_REFETCH in the cycle before, and that cycle's event
  logic [Depth-1:0] rf_waiting_q;
  logic rf_waiting_event_q;
  logic rf_outside;  // a set lock may be held outside the queue
  // No refetch lock in the bank but those of locking entries that wait on WAIT_REFETCH
  logic no_lock;
  logic no_lock_q;
  int unsigned ready_wait_q[Depth];  // cycles a locking entry is ready
  logic [Depth-1:0] ready_over;
  logic self_lock;
  logic lk_expect;

  function automatic logic is_rf(gib_bank_pkg::op_t o);
    return o.valid && (o.src == gib_bank_pkg::SRC_REFETCH);
  endfunction

  always_comb begin
    for (int unsigned i = 0; i < Depth; i++) begin
      in_use[i]     = (st[i] != StFree);
      ready_now[i]  = (st[i] == StReady);
      rf_waiting[i] = (st[i] == StWait) && (kind_q[i] == gib_bank_pkg::WAIT_REFETCH);
      ready_over[i] = (ready_wait_q[i] >= RfEnterBound);
    end
  end

  // The only places where a refetch's set or line lock ends or moves: a refetch at T4 (its set
  // lock), T4 freeing a locking entry (its line lock)
  assign rf_event   = rf_t4 || (free_valid && locking_q[free_idx[IdxW-1:0]]);
  assign rf_outside = sc_busy || is_rf(t1_op) || is_rf(s2_op) || is_rf(s3_op) || is_rf(s4_op);
  assign no_lock    = ((locking_q & in_use & ~rf_waiting) == '0) && !rf_outside;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      locking_q          <= '0;
      rf_event_q         <= 1'b0;
      rf_wr_q            <= 1'b0;
      rf_waiting_q       <= '0;
      rf_waiting_event_q <= 1'b0;
      no_lock_q          <= 1'b0;
    end else begin
      rf_event_q         <= rf_event;
      rf_wr_q            <= wr_valid && (wr_wait == gib_bank_pkg::WAIT_REFETCH);
      rf_wr_idx_q        <= new_idx;
      rf_wr_event_q      <= rf_event_q;
      rf_waiting_q       <= rf_waiting;
      rf_waiting_event_q <= rf_event;
      no_lock_q          <= no_lock;
      if (free_valid) locking_q[free_idx[IdxW-1:0]] <= 1'b0;
      if (wr_valid && !wr_has_entry) locking_q[new_idx] <= wr_lock;
    end
  end

  always_ff @(posedge clk) begin
    if (wr_valid) kind_q[new_idx] <= wr_wait;
    if (wr_valid && !wr_has_entry) atomic_q[new_idx] <= wr_atomic;
  end

  // Cycles in which a ready locking entry could have been taken by T1 and was not (it stays
  // ready until it is taken)
  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < Depth; i++) begin
      if (!rst_n || !ready_now[i] || !locking_q[i]) begin
        ready_wait_q[i] <= 0;
      end else if (!(out_valid && out_ready && out_idx[IdxW-1:0] == IdxW'(i)) &&
                   (!atomic_q[i] || atomic_ok) && !ready_over[i]) begin
        ready_wait_q[i] <= ready_wait_q[i] + 1;
      end
    end
  end

  // Line lock lookup: every locking entry of the line but the request's own; a request that
  // holds a locking entry itself is stopped only by the older ones (written first)
  always_comb begin
    self_lock = lk_excl_valid && locking_q[lk_excl_idx[IdxW-1:0]];
    lk_expect = 1'b0;
    for (int unsigned i = 0; i < Depth; i++) begin
      if (in_use[i] && locking_q[i] && line[i] == lk_line &&
          !(lk_excl_valid && lk_excl_idx[IdxW-1:0] == IdxW'(i)) &&
          (!self_lock || seq_q[i] < seq_q[lk_excl_idx[IdxW-1:0]])) begin
        lk_expect = 1'b1;
      end
    end
  end

  // A new or rewritten WAIT_REFETCH entry: its T3 (the cycle before the write) saw the lock; an
  // event of that cycle may have ended it, one of the write cycle is the writer's own pass
  a_rf_write_wake_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rf_wr_q && st[rf_wr_idx_q] == StReady) |-> rf_wr_event_q)
  else
    $error(
        "gib_replay_queue_chk: WAIT_REFETCH entry %0d ready after its write, no event before it",
        rf_wr_idx_q
    );

  a_rf_write_wake_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rf_wr_q && rf_wr_event_q) |-> (st[rf_wr_idx_q] == StReady))
  else
    $error(
        "gib_replay_queue_chk: WAIT_REFETCH entry %0d not ready after an event before its write",
        rf_wr_idx_q
    );

  // A waiting WAIT_REFETCH entry becomes ready in the cycle after an event, and only then
  a_rf_wake_only :
  assert property (@(posedge clk) disable iff (!rst_n)
      rf_waiting_event_q || ((rf_waiting_q & ready_now) == '0))
  else
    $error(
        "gib_replay_queue_chk: WAIT_REFETCH entries %b ready without a refetch event",
        rf_waiting_q & ready_now
    );

  a_rf_wake_due :
  assert property (@(posedge clk) disable iff (!rst_n)
      rf_waiting_event_q |-> ((rf_waiting_q & ~ready_now) == '0))
  else
    $error(
        "gib_replay_queue_chk: WAIT_REFETCH entries %b still waiting after a refetch event",
        rf_waiting_q & ~ready_now
    );

  // Progress: an entry still waiting in cycle c saw at its T3 (at least two cycles before) a
  // lock that no event has ended by c - 1, so its holder still holds it in c: a refetch in the
  // scrub queue or in T1-T4, or another locking entry. A locking entry that waits on
  // WAIT_REFETCH itself waits on such a holder in turn, and the refetches never wait on each
  // other in a cycle (Ordering chapter, Why no source a replay waits on is starved). So with
  // no holder outside the queue and no locking entry that is not itself waiting on
  // WAIT_REFETCH, no entry may wait; the check allows one cycle more than that argument.
  a_rf_no_lock_wait :
  assert property (@(posedge clk) disable iff (!rst_n)
      (no_lock && no_lock_q) |-> (rf_waiting == '0))
  else
    $error(
        "gib_replay_queue_chk: WAIT_REFETCH entries %b wait, no refetch lock can end", rf_waiting
    );

  a_rf_lock_entry_enters :
  assert property (@(posedge clk) disable iff (!rst_n) ready_over == '0)
  else
    $error(
        "gib_replay_queue_chk: ready locking entries %b not taken by T1 for %0d cycles",
        ready_over,
        RfEnterBound
    );

  a_line_lock :
  assert property (@(posedge clk) disable iff (!rst_n) lk_hit == lk_expect)
  else
    $error(
        "gib_replay_queue_chk: line lock lookup of line %h gives %0b, locking entries give %0b",
        lk_line,
        lk_hit,
        lk_expect
    );

  a_new_needs_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_valid && !wr_has_entry) |-> (free_count != '0))
  else $error("gib_replay_queue_chk: new entry written with the queue full");

  a_update_inflight :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_valid && wr_has_entry) |-> (st[wr_idx] == StInflight))
  else $error("gib_replay_queue_chk: update of entry %0d not in flight", wr_idx);

  a_free_inflight :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> (st[free_idx] == StInflight))
  else $error("gib_replay_queue_chk: free of entry %0d not in flight", free_idx);

  a_write_xor_free :
  assert property (@(posedge clk) disable iff (!rst_n) !(wr_valid && free_valid))
  else $error("gib_replay_queue_chk: write and free in one cycle");

  a_issue_ready :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> (st[out_idx] == StReady))
  else $error("gib_replay_queue_chk: issued entry %0d is not ready", out_idx);

  a_issue_oldest :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !older_ready)
  else $error("gib_replay_queue_chk: entry %0d issued while an older entry is ready", out_idx);

  a_one_tail_per_line :
  assert property (@(posedge clk) disable iff (!rst_n) !dup_tail)
  else $error("gib_replay_queue_chk: two tail entries for one line");

  a_free_count_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      free_count <= (gib_bank_pkg::RQ_IDX_W + 1)'(Depth))
  else $error("gib_replay_queue_chk: free count %0d above depth", free_count);

endmodule

bind gib_replay_queue gib_replay_queue_chk #(
    .CFG(CFG)
) u_gib_replay_queue_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .wr_valid     (wr_valid),
    .wr_has_entry (wr_has_entry),
    .wr_idx       (wr_idx),
    .free_valid   (free_valid),
    .free_idx     (free_idx),
    .out_valid    (out_valid),
    .out_ready    (out_ready),
    .out_idx      (out_idx),
    .free_count   (free_count),
    .new_idx      (new_idx),
    .st           (st_q),
    .tail         (tail_q),
    .line         (entry_line),
    .wr_wait      (wr_wait),
    .wr_lock      (wr_lock),
    .wr_atomic    (wr_req.op == gib_pkg::OP_ATOMIC),
    .atomic_ok    (atomic_ok),
    .rf_t4        (rf_t4),
    // The scrub queue and T1 to T4 are the bank's and its tag pipeline's (upward names)
    .sc_busy      (gib_bank.sc_count != '0),
    .t1_op        (gib_bank.u_tag_pipe.t1),
    .s2_op        (gib_bank.u_tag_pipe.s2_q),
    .s3_op        (gib_bank.u_tag_pipe.s3_q),
    .s4_op        (gib_bank.u_tag_pipe.s4_q),
    .lk_line      (lk_line),
    .lk_excl_valid(lk_excl_valid),
    .lk_excl_idx  (lk_excl_idx),
    .lk_hit       (lk_hit)
);
