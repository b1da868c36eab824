// gib_bank_evt: event outputs of one bank (event queues, performance pulses, dirty count).
//
// Function: one pipeline pass makes at most two prefetch events (its lookup event and the
//   PFE_PF_USELESS of the line it evicts); they queue in order in a FIFO of PFE_DEPTH and leave
//   one a cycle. A pass that writes tags leaves a T1 bubble three cycles behind it, so the queue
//   grows by at most three between bubbles and never overflows (the queue's checker asserts
//   it). Error events: a data ECC event (D2) and a tag parity event (T4) of two passes can come
//   in one cycle, the ECC event (the older pass) first; they queue in a FIFO of ERR_DEPTH that
//   drains one a cycle. Performance pulses leave when the pass is past D2 (a read hit that
//   becomes a refetch there withdraws its hit). The dirty-line count follows the tag
//   writes (a line made dirty, a dirty victim evicted); victims in the buffer are not counted.
//   A whole-bank sweep that leaves no dirty line in the tags recounts: the count restarts at
//   0, clearing a count that a tag parity error made untrustworthy. It must leave no line for
//   lockdown, have no cache-as-RAM window active at any time (a clean skips window lines,
//   dirty ones too) and see no line made dirty in a set with no pass of it still to come.
// Latency: an event in cycle k leaves at k+1 at the earliest; a T4 perf pulse in cycle k is on
//   perf_o in k+3; clean registered.
// Handshakes: pf_event_o, err_o, perf_o valid only (their sinks take every event).
module gib_bank_evt #(
    parameter string         CONFIG    = "datacenter_nvme",
    parameter gib_pkg::cfg_t CFG       = gib_pkg::cfg_by_name(CONFIG),
    parameter int unsigned   PFE_DEPTH = 8,
    parameter int unsigned   ERR_DEPTH = 4
) (
    // Clock and reset
    input logic clk,
    input logic rst_n,
    // Events of the tag pipeline (T4)
    input logic pfe_valid,
    input gib_pkg::pf_event_t pfe,
    input logic pfe_useless_valid,
    input gib_pkg::pf_event_t pfe_useless,
    input logic tp_err_valid,
    input gib_pkg::err_event_t tp_err,
    input gib_pkg::bank_perf_t tp_perf,
    input logic dirty_inc,
    input logic dirty_dec,
    // Events of D2 and of the victim buffer
    input logic ecc_err_valid,
    input gib_pkg::err_event_t ecc_err,
    input logic wb_sent,
    input logic hit_cancel,  // D2: the read of the pass two cycles after its T4 refetches
    // Maintenance operations of the bank: taken (a whole-bank sweep?) and done
    input logic maint_take,
    input logic maint_take_sweep,
    input logic maint_done,
    input logic maint_done_locked,
    input logic maint_set_pend,  // a step pass of the set that T4 writes is still to come
    input logic win_active,  // some cache-as-RAM window is active (any CAR_CTRL(n).EN)
    // Outputs
    gib_pf_event_if.src pf_event_o,
    gib_err_if.src err_o,
    gib_perf_if.src perf_o,
    output logic clean,
    output logic empty
);

  import gib_pkg::*;

  localparam int unsigned DirtyW = $clog2(CFG.num_ways * CFG.sets_per_bank + 1);
  localparam int unsigned PfeW = $bits(pf_event_t);
  localparam int unsigned ErrW = $bits(err_event_t);

  if (!cfg_check(CFG)) begin : g_cfg_check
    $error("gib_bank_evt: illegal configuration");
  end

  logic pfe_out_valid;
  logic [PfeW-1:0] pfe_out;
  logic [$clog2(PFE_DEPTH+1)-1:0] pfe_count;
  logic err_out_valid;
  logic [ErrW-1:0] err_out;
  logic [$clog2(ERR_DEPTH+1)-1:0] err_count;
  logic [1:0] pfe_in_valid;
  logic [1:0][PfeW-1:0] pfe_in;
  logic [1:0] err_in_valid;
  logic [1:0][ErrW-1:0] err_in;
  bank_perf_t perf_q;
  bank_perf_t perf_d1_q;  // pulses of the passes now in D1 and D2
  bank_perf_t perf_d2_q;
  logic [DirtyW-1:0] dirty_cnt_q;
  logic suspect_q;  // the dirty-line count may be low (tag parity error)
  logic sweep_q;  // the operation running is a whole-bank sweep
  logic dirty_behind_q;  // a line was made dirty in a set the sweep had finished
  logic win_seen_q;  // a cache-as-RAM window was active since the sweep was taken
  logic recount;  // the sweep ends with no dirty line left in the tags

  // Index 0 is the older event of a cycle
  assign pfe_in_valid = {pfe_useless_valid, pfe_valid};
  assign pfe_in[0]    = pfe;
  assign pfe_in[1]    = pfe_useless;
  assign err_in_valid = {tp_err_valid, ecc_err_valid};
  assign err_in[0]    = ecc_err;
  assign err_in[1]    = tp_err;

  gib_bank_evq #(
      .WIDTH(PfeW),
      .DEPTH(PFE_DEPTH)
  ) u_pfe_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (pfe_in_valid),
      .in_data  (pfe_in),
      .out_valid(pfe_out_valid),
      .out_data (pfe_out),
      .count    (pfe_count)
  );

  assign pf_event_o.valid = pfe_out_valid;
  assign pf_event_o.flit  = pfe_out;

  gib_bank_evq #(
      .WIDTH(ErrW),
      .DEPTH(ERR_DEPTH)
  ) u_err_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (err_in_valid),
      .in_data  (err_in),
      .out_valid(err_out_valid),
      .out_data (err_out),
      .count    (err_count)
  );

  assign err_o.valid = err_out_valid;
  assign err_o.flit = err_out;
  assign empty = (pfe_count == '0) && (err_count == '0) && (perf_d1_q == '0) && (perf_d2_q == '0);

  // A pass's performance pulses wait until its D2, where a read hit that finds an uncorrectable
  // word in a clean line turns into a refetch: the pass is then not the flit's final pass and
  // its hit pulse is withdrawn (the refetch counts the miss). D2 is always two cycles after T4.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      perf_d1_q <= '0;
      perf_d2_q <= '0;
      perf_q    <= '0;
    end else begin
      perf_d1_q        <= tp_perf;
      perf_d2_q        <= perf_d1_q;
      perf_q           <= perf_d2_q;
      perf_q.hit       <= perf_d2_q.hit && !hit_cancel;
      perf_q.writeback <= wb_sent;
    end
  end

  assign perf_o.ev = perf_q;

  // A sweep visits every set after it starts and ends only when no pass of it is left; a pass
  // cleans every dirty line it finds in its set (issued again while one remains). A line made
  // dirty while a pass of its set is still to come is found by that pass (gib_bank_maint,
  // t4_set_pend), so it is not left dirty; a line made dirty in a set the sweep has finished,
  // or when the sweep ends, may be. A clean pass leaves the window lines of its set (dirty
  // from their zero-fill), and an invalidate or clean-invalidate reports the lines it leaves
  // for lockdown (maint_done_locked). A window made active or released while the sweep runs
  // changes which lines the later passes skip, so a window active in any cycle from the take
  // to the done, that cycle included, keeps the sweep from recounting. Without all of these,
  // the tags hold no dirty line when the sweep ends.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_q        <= 1'b0;
      dirty_behind_q <= 1'b0;
      win_seen_q     <= 1'b0;
    end else if (maint_take) begin
      sweep_q        <= maint_take_sweep;
      dirty_behind_q <= 1'b0;
      win_seen_q     <= win_active;
    end else begin
      if (dirty_inc && !maint_set_pend) dirty_behind_q <= 1'b1;
      if (win_active) win_seen_q <= 1'b1;
      if (maint_done) sweep_q <= 1'b0;
    end
  end

  assign recount = maint_done && sweep_q && !dirty_behind_q && !dirty_inc && !maint_done_locked &&
      !win_seen_q && !win_active;

  // Dirty lines held in the tag arrays (victims in the buffer are no longer counted)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dirty_cnt_q <= '0;
    end else if (recount) begin
      dirty_cnt_q <= '0;
    end else if (dirty_inc && !dirty_dec) begin
      dirty_cnt_q <= dirty_cnt_q + DirtyW'(1'b1);
    end else if (dirty_dec && !dirty_inc && dirty_cnt_q != '0) begin
      dirty_cnt_q <= dirty_cnt_q - DirtyW'(1'b1);
    end
  end

  // A tag parity error may have lost a dirty line (errors chapter, note 2)
  always_ff @(posedge clk) begin
    if (!rst_n) suspect_q <= 1'b0;
    else if (tp_err_valid) suspect_q <= 1'b1;
    else if (recount) suspect_q <= 1'b0;
  end

  assign clean = (dirty_cnt_q == '0) && !suspect_q;

endmodule
