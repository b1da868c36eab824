// gib_pwr_seq: power sequencer: port and maintenance hold, drain, whole-cache clean, gate
// closure, retention entry and wake time, for long-idle retention and for quiesce.
//
// Function: RUN -> RHOLD -> RET (long idle: ret_idle_cycles cycles of a gated, quiet cache)
//   -> WAKE (retain low, ret_wake_cycles + 1 cycles) -> RUN. On stop_req: QHOLD (holds; deny
//   if q_deny_pending and a request waits, or under q_clean_first if a window is active or a
//   bank is still dirty after the clean; else wait until drained) -> QCLEAN / QCLEND
//   (four-phase q_clean_req / q_clean_done, when q_clean_first and a bank is dirty; at most
//   once a quiesce) -> QGATE (force_off) -> QRET (every gate closed: retain) -> STOP
//   (stop_done). From RET a stop_req goes to STOP, or wakes first (WAKE -> RUN -> QHOLD)
//   when q_clean_first is set and a bank is dirty or a window is active (QHOLD then cleans or
//   denies). exit_req in STOP -> WAKE -> RUN. Outputs are registers of the next state.
// Latency: stop_req in k -> holds high from k + 1; drained and clean in k + 1 -> stop_done
//   in k + 4. exit_req in k -> retain low in k + 1 -> holds and force_off low in
//   k + ret_wake_cycles + 2.
// Handshakes: levels; deny is a one-cycle Mealy output of QHOLD; q_clean_req four-phase.
//   wb_flush (register) is high in the quiesce states QHOLD to STOP: held victims drain.
module gib_pwr_seq #(
    parameter int unsigned RET_IDLE_W = 16,
    parameter int unsigned RET_WAKE_W = 8
) (
    // Clock and reset
    input  logic                  clk,
    input  logic                  rst_n,
    // Settings
    input  logic                  cg_enable,
    input  logic                  ret_enable,
    input  logic [RET_IDLE_W-1:0] ret_idle_cycles,
    input  logic [RET_WAKE_W-1:0] ret_wake_cycles,
    input  logic                  q_clean_first,
    input  logic                  q_deny_pending,
    input  logic                  lock_active,      // a cache-as-RAM window is active
    // Cache status
    input  logic                  all_gated,        // every gate's en_q low
    input  logic                  quiet,            // no port busy, no maintenance, no cause
    input  logic                  drained,          // nothing in flight anywhere
    input  logic                  all_clean,        // no bank holds a dirty line
    input  logic                  any_waiting,      // an AR or AW waits at a port
    // Q-channel state machine
    input  logic                  q_run,            // Q_RUN
    input  logic                  stop_req,
    input  logic                  exit_req,
    output logic                  stop_done,
    output logic                  deny,
    output logic                  seq_ready,
    // Maintenance engine: whole-cache clean
    output logic                  q_clean_req,
    input  logic                  q_clean_done,
    // Controls
    output logic                  hold,             // ports and maintenance engine
    output logic                  force_off,        // every gate
    output logic                  retain,           // every bank
    output logic                  waking,           // wake time running (checkers)
    output logic                  wb_flush          // quiesce: drain held victims
);

  typedef enum logic [3:0] {
    S_RUN    = 4'd0,
    S_RHOLD  = 4'd1,
    S_RET    = 4'd2,
    S_WAKE   = 4'd3,
    S_QHOLD  = 4'd4,
    S_QCLEAN = 4'd5,
    S_QCLEND = 4'd6,
    S_QGATE  = 4'd7,
    S_QRET   = 4'd8,
    S_STOP   = 4'd9
  } seq_state_e;

  seq_state_e state_q;
  seq_state_e state_d;
  localparam logic [RET_IDLE_W-1:0] IdleCntMax = '1;

  logic [RET_IDLE_W-1:0] idle_cnt_q;  // long-idle cycle counter
  logic [RET_WAKE_W-1:0] wake_cnt_q;  // wake-time down-counter
  logic                  ret_idle;  // cache idle for retention this cycle
  logic                  need_clean;
  logic                  ret_exit;
  logic                  ret_qhold;  // a stop request in RET that QHOLD must decide
  logic                  hold_q;
  logic                  force_q;
  logic                  retain_q;
  logic                  clean_req_q;
  logic                  flush_q;
  logic                  cleaned_q;  // a whole-cache clean completed in this quiesce

  assign ret_idle   = ret_enable && cg_enable && all_gated && quiet && q_run && !stop_req;
  assign need_clean = q_clean_first && !all_clean;
  // From RET a stop request goes straight to STOP unless QHOLD would clean first or deny it
  // (a window active under clean first): then the cache wakes (WAKE, RUN) and QHOLD decides.
  // A waiting AR or AW, the other deny cause, already makes the cache not quiet.
  assign ret_qhold  = need_clean || (q_clean_first && lock_active);
  assign ret_exit   = !quiet || !ret_enable || !cg_enable || (stop_req && ret_qhold);

  // Next state
  always_comb begin
    state_d = state_q;
    case (state_q)
      S_RUN: begin
        if (stop_req) state_d = S_QHOLD;
        else if (ret_idle && (idle_cnt_q >= ret_idle_cycles)) state_d = S_RHOLD;
      end
      // Holds visible from this cycle: an AR taken just before shows as a busy port here
      S_RHOLD: begin
        if (stop_req) state_d = S_QHOLD;
        else if (ret_idle) state_d = S_RET;
        else state_d = S_RUN;
      end
      S_RET: begin
        if (ret_exit) state_d = S_WAKE;
        else if (stop_req) state_d = S_STOP;
      end
      S_WAKE:   if (wake_cnt_q == '0) state_d = S_RUN;
      S_QHOLD: begin
        if (deny) state_d = S_RUN;
        else if (drained) state_d = (need_clean && !cleaned_q) ? S_QCLEAN : S_QGATE;
      end
      S_QCLEAN: if (q_clean_done) state_d = S_QCLEND;
      S_QCLEND: if (!q_clean_done) state_d = S_QHOLD;
      S_QGATE:  state_d = S_QRET;
      S_QRET:   if (all_gated) state_d = S_STOP;
      S_STOP:   if (exit_req) state_d = S_WAKE;
      default:  state_d = S_RUN;
    endcase
  end

  // A window line can be neither written back nor dropped: under the clean-first policy a
  // quiesce is denied while a cache-as-RAM window is active. A window enabled during the
  // clean (and released again before QHOLD) makes the clean skip its lines, and a bank that
  // holds them stays not clean (its sweep does not recount): once drained after the clean,
  // such a bank denies the quiesce, which would otherwise accept with dirty lines.
  assign deny = (state_q == S_QHOLD) &&
      ((q_deny_pending && any_waiting) || (q_clean_first && lock_active) ||
       (drained && need_clean && cleaned_q));

  // Long-idle counter: cycles the cache has been idle for retention, saturating; compared with
  // the live setting, so a new ret_idle_cycles applies at once
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      idle_cnt_q <= '0;
    end else if (!ret_idle || (state_q != S_RUN)) begin
      idle_cnt_q <= '0;
    end else if (idle_cnt_q != IdleCntMax) begin
      idle_cnt_q <= idle_cnt_q + 1'b1;
    end
  end

  // Wake-time counter: loaded on entry to WAKE, counts down to zero
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wake_cnt_q <= '0;
    end else if ((state_d == S_WAKE) && (state_q != S_WAKE)) begin
      wake_cnt_q <= ret_wake_cycles;
    end else if (wake_cnt_q != '0) begin
      wake_cnt_q <= wake_cnt_q - 1'b1;
    end
  end

  // One whole-cache clean a quiesce: with ports and maintenance held, nothing makes a line
  // dirty after it, and a suspect dirty count recounts during it; a bank whose clean status
  // still stays low denies (above) instead of making the sequencer clean again and again.
  // Cleared in RUN.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cleaned_q <= 1'b0;
    end else if (state_q == S_RUN) begin
      cleaned_q <= 1'b0;
    end else if ((state_q == S_QCLEND) && !q_clean_done) begin
      cleaned_q <= 1'b1;
    end
  end

  // State and output registers (outputs decoded from the next state)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q     <= S_RUN;
      hold_q      <= 1'b0;
      force_q     <= 1'b0;
      retain_q    <= 1'b0;
      clean_req_q <= 1'b0;
      flush_q     <= 1'b0;
    end else begin
      state_q <= state_d;
      hold_q <= (state_d != S_RUN);
      force_q     <= (state_d == S_RET) || (state_d == S_WAKE) || (state_d == S_QGATE) ||
          (state_d == S_QRET) || (state_d == S_STOP);
      retain_q <= (state_d == S_RET) || (state_d == S_STOP);
      clean_req_q <= (state_d == S_QCLEAN);
      flush_q <= (state_d == S_QHOLD) || (state_d == S_QCLEAN) || (state_d == S_QCLEND) ||
          (state_d == S_QGATE) || (state_d == S_QRET) || (state_d == S_STOP);
    end
  end

  assign stop_done   = (state_q == S_STOP);
  assign seq_ready   = (state_q == S_RUN);
  assign q_clean_req = clean_req_q;
  assign hold        = hold_q;
  assign force_off   = force_q;
  assign retain      = retain_q;
  assign waking      = (state_q == S_WAKE);
  assign wb_flush    = flush_q;

endmodule
