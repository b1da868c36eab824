// gib_bank_eager: eager write-back of one bank: idle-slot cleans of the LRU end of recent sets.
//
// Function: keeps the sets of the bank's latest MSHR allocations (T4) in a list of LIST_DEPTH
//   entries (a set equal to the newest is not added again; a full list overwrites its oldest).
//   While eager_ok (memory awake and busy with reads), no maintenance operation is held or
//   taken, no new request or prefetch waits at the pipeline input, the victim buffer is below
//   high water - 1 and the interval counter has run out, it offers one pass for the oldest
//   listed set at the maintenance step priority (so fills, replays and refetches win the slot,
//   and it is offered only when no demand or prefetch waits). The pass is a clean set pass
//   whose covered way T4 narrows to the pseudo-LRU victim (inflight[2] marks it there); its
//   outcome never reaches the maintenance step unit, and a pass that cannot go is dropped.
//   inflight is high from the offer through T4, so the maintenance interface is held off;
//   in_pipe (from registers only) is high from T2 through T4, when the pass's operation kind
//   (clean, set mode, locked ways left out) is the one T3 and T4 see. wake (eager_ok and a pass
//   due: a set listed and the interval run out, an AND of two registers) is a direct wake cause
//   of the bank's clock gate, so the edge that takes an offer is always delivered.
// Latency: popped in T1 in cycle k -> T4 in k + 3; wrote pulse in k + 4.
// Handshakes: ea_valid/ea_pop (pop by T1 in the same cycle).
module gib_bank_eager #(
    parameter string         CONFIG     = "datacenter_nvme",
    parameter gib_pkg::cfg_t CFG        = gib_pkg::cfg_by_name(CONFIG),
    parameter int unsigned   BANK_INDEX = 0,
    parameter int unsigned   LIST_DEPTH = 4
) (
    // Clock and reset
    input  logic                                      clk,
    input  logic                                      rst_n,
    // Configuration and permission from the memory interface
    input  logic                                      eager_ok,
    input  logic [           gib_pkg::WB_EAGER_W-1:0] interval,
    // Recent sets: MSHR allocations at T4
    input  logic                                      alloc_en,
    input  logic [            gib_pkg::SET_IDX_W-1:0] alloc_set,
    // Slot conditions
    input  logic                                      maint_busy,   // an operation is held
    input  logic                                      maint_req,    // an operation is offered
    input  logic                                      maint_pass,   // the step unit offers a pass
    input  logic                                      demand_wait,  // new request or prefetch
    input  logic [$clog2(gib_pkg::MAX_VICTIMS+1)-1:0] vb_count,
    // Pass to T1
    output logic                                      ea_valid,
    output logic [          gib_pkg::LINE_ADDR_W-1:0] ea_line,
    input  logic                                      ea_pop,
    output logic                                      inflight,     // offer, T2, T3 or T4
    output logic                                      in_pipe,      // T2, T3 or T4 (register)
    output logic                                      ea_t4,        // the T4 pass is eager
    // Clock gate: a pass may be offered (direct wake cause)
    output logic                                      wake,
    // Outcome at T4 (one dirty line moved into the victim buffer)
    input  logic                                      t4_wrote,
    output logic                                      wrote_q
);
  import gib_pkg::*;

  localparam int unsigned SetW = cfg_set_w(CFG);
  localparam int unsigned LW = $clog2(LIST_DEPTH);
  localparam int unsigned CntW = $clog2(MAX_VICTIMS + 1);
  // Room kept for misses: passes stop at high water - 1 (at least one entry left free)
  localparam int unsigned RoomLimit = (CFG.victim_high_water > 1) ? CFG.victim_high_water - 1 : 1;
  localparam logic [LW:0] CNT_ONE = 1;
  localparam logic [LW-1:0] PTR_ONE = 1;

  if (!cfg_check(CFG)) begin : g_cfg_check
    $error("gib_bank_eager: illegal configuration");
  end
  if ((LIST_DEPTH < 2) || ((1 << LW) != LIST_DEPTH)) begin : g_depth_check
    $error("gib_bank_eager: LIST_DEPTH must be a power of two of at least 2");
  end

  // ---------------------------------------------------------------------------------------
  // Recent-set list (flops): written at the newest position, read at the oldest
  // ---------------------------------------------------------------------------------------
  logic [LIST_DEPTH-1:0][SetW-1:0] set_q;
  logic [        LW-1:0]           wr_q;
  logic [        LW-1:0]           rd_q;
  logic [          LW:0]           cnt_q;
  logic [      SetW-1:0]           newest_q;
  logic                            push;
  logic                            pop;
  logic                            full;
  logic                            empty;

  assign full  = (cnt_q == (LW + 1)'(LIST_DEPTH));
  assign empty = (cnt_q == '0);
  assign push  = alloc_en && (empty || (SetW'(alloc_set) != newest_q));

  // Set index bits above this configuration's sets are not used
  if (SetW < SET_IDX_W) begin : g_set_high
    logic unused_set_high;
    assign unused_set_high = ^alloc_set[SET_IDX_W-1:SetW];
  end
  assign pop = ea_pop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_q  <= '0;
      rd_q  <= '0;
      cnt_q <= '0;
    end else begin
      if (push) wr_q <= wr_q + PTR_ONE;
      // A push into a full list overwrites the oldest entry, so the read pointer moves too
      if (pop || (push && full)) rd_q <= rd_q + PTR_ONE;
      if (push && !pop && !full) cnt_q <= cnt_q + CNT_ONE;
      else if (pop && !push) cnt_q <= cnt_q - CNT_ONE;
    end
  end

  always_ff @(posedge clk) begin
    if (push) begin
      set_q[wr_q] <= SetW'(alloc_set);
      newest_q    <= SetW'(alloc_set);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Rate: a down-counter reloaded by each pass (an interval of 0 acts as 1)
  // ---------------------------------------------------------------------------------------
  logic [WB_EAGER_W-1:0] gap_q;
  logic [WB_EAGER_W-1:0] gap_d;
  logic                  listed_d;  // a set is listed after this cycle
  logic                  due_q;  // a set listed and the interval run out (a register)

  always_comb begin
    gap_d = gap_q;
    if (pop) gap_d = (interval == '0) ? '0 : interval - 1'b1;
    else if (gap_q != '0) gap_d = gap_q - 1'b1;
  end

  // Nonzero after this cycle unless a pop empties a one-set list without a push
  assign listed_d = push || (cnt_q > CNT_ONE) || ((cnt_q == CNT_ONE) && !pop);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      gap_q <= '0;
      due_q <= 1'b0;
    end else begin
      gap_q <= gap_d;
      due_q <= listed_d && (gap_d == '0);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Offer and the passes in flight
  // ---------------------------------------------------------------------------------------
  logic [2:0] stage_q;  // [0] T2, [1] T3, [2] T4
  logic       room;

  assign room = vb_count < CntW'(RoomLimit);
  // due_q equals !empty && (gap_q == '0), held in a register of its own
  assign ea_valid = eager_ok && due_q && !maint_busy && !maint_req && !maint_pass &&
      !demand_wait && room && (stage_q == '0);
  assign ea_line = line_of(CFG, '0, SET_IDX_W'(set_q[rd_q]), BANK_IDX_W'(BANK_INDEX));
  assign inflight = ea_valid || (stage_q != '0);
  assign in_pipe = stage_q != '0;
  assign ea_t4 = stage_q[2];

  // Clock gate: the gate decides to close in a cycle from the bank's registered idle of the
  // cycle before, so an offer taken by T1 in the same cycle would find the clock stopped in the
  // next one. The wake is high in every cycle in which an offer may be made (eager_ok with a
  // pass due), so the gate stays open, or opens, for the edge that takes it. In an idle bank
  // nothing else holds the offer back (no maintenance operation, no demand waiting, no victim
  // entry in use, no pass in T2-T4), so the offer is taken in the cycle the wake rises and the
  // wake falls with it (the interval counter reloads). The counter advances on the bank's
  // clock: in a gated bank it waits, as the list does.
  assign wake = eager_ok && due_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_q <= '0;
      wrote_q <= 1'b0;
    end else begin
      stage_q <= {stage_q[1:0], pop};
      wrote_q <= stage_q[2] && t4_wrote;
    end
  end

endmodule
