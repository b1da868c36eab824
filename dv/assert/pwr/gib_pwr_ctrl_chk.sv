// gib_pwr_ctrl_chk: checker of the power and quiesce controller, bound to every gib_pwr_ctrl.
//
// Checks: retain high only with every gate closed, every port and the maintenance engine held;
//   no flit and no maintenance request reaches a bank in retention or during the wake time;
//   after retain falls no gate opens for ret_wake_cycles + 1 cycles; a bank whose clock is
//   stopped shows no credit, write data credit, prefetch event, maintenance completion or
//   exclusive monitor arm event; in
//   Q_STOPPED entered from Q_REQUEST every port is held, nothing is in flight, every bank is
//   idle and retained and, with q_clean_first, clean; in Q_STOPPED and Q_EXIT the ports are
//   held; a way loses power only with way_off set and way_enable clear; the four-phase
//   q_clean_req / q_clean_done handshake (the done side as an environment check); QACTIVE
//   high while an AR or AW waits at a port.
// Latency, handshakes: observes only.
module gib_pwr_ctrl_chk #(
    parameter  string         CONFIG = "datacenter_nvme",
    parameter  gib_pkg::cfg_t CFG    = gib_pkg::cfg_by_name(CONFIG),
    localparam int unsigned   NB     = CFG.num_banks,
    localparam int unsigned   NP     = CFG.num_ports
) (
    input logic                                           clk,
    input logic                                           rst_n,
    // Controller state
    input logic                                           retain,
    input logic                                           waking,
    input logic                                           seq_hold,
    input logic                                           any_init,
    input logic                   [               NB-1:0] bank_en,
    input logic                   [               NB-1:0] bank_closed,
    input logic                                           pf_closed,
    input logic                   [               NB-1:0] bank_idle,
    input logic                   [               NB-1:0] bank_clean,
    input logic                   [               NB-1:0] bank_flit,
    input logic                   [               NB-1:0] bank_maint_req,
    input logic                   [               NP-1:0] port_inflight,
    input logic                   [               NP-1:0] port_req_waiting,
    input logic                   [gib_pkg::MAX_WAYS-1:0] way_off,
    input logic                   [gib_pkg::MAX_WAYS-1:0] way_enable,
    input logic                   [gib_pkg::MAX_WAYS-1:0] way_power_en,
    input logic                   [                  7:0] ret_wake_cycles,
    input logic                                           q_clean_first,
    input logic                                           maint_hold,
    input logic                                           q_clean_req,
    input logic                                           q_clean_done,
    input logic                                           qacceptn,
    input logic                                           qactive,
    input gib_regs_pkg::q_state_e                         q_state,
    // Bank outputs observed while the bank's clock is stopped
          gib_bank_req_if.mon                             bank_req        [NB],
          gib_maint_if.mon                                maint           [NB],
          gib_pf_event_if.mon                             pf_event        [NB],
          gib_excl_arm_if.mon                             excl_arm        [NB]
);
  import gib_regs_pkg::*;

  logic        hold;
  logic        past_valid_q;
  int unsigned wake_left_q;  // cycles left in which no gate may open after retain fell
  logic        retain_q;

  assign hold = seq_hold || !qacceptn || any_init;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      past_valid_q <= 1'b0;
      wake_left_q  <= 0;
      retain_q     <= 1'b0;
    end else begin
      past_valid_q <= 1'b1;
      retain_q     <= retain;
      if (!retain && retain_q) wake_left_q <= int'(ret_wake_cycles);
      else if (wake_left_q != 0) wake_left_q <= wake_left_q - 1;
    end
  end

  a_retain_gated :
  assert property (@(posedge clk) disable iff (!rst_n) retain |-> (&bank_closed) && pf_closed)
  else $error("gib_pwr_ctrl_chk: retain high with a gate open");

  a_retain_held :
  assert property (@(posedge clk) disable iff (!rst_n) retain |-> hold && maint_hold)
  else $error("gib_pwr_ctrl_chk: retain high with the ports or the engine not held");

  a_no_access_retained :
  assert property (@(posedge clk) disable iff (!rst_n)
      retain || waking |-> !(|bank_flit) && !(|bank_maint_req))
  else $error("gib_pwr_ctrl_chk: flit or maintenance request to a bank in retention or waking");

  // The cycle retain falls and the ret_wake_cycles cycles after it have no gated edge
  a_wake_time :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid_q) ((!retain && $past(
      retain
  )) || (wake_left_q != 0)) |-> !(|bank_en))
  else $error("gib_pwr_ctrl_chk: a bank clock ran before the wake time passed");

  a_stopped :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid_q) ($past(
      q_state
  ) == QS_REQUEST) && (q_state == QS_STOPPED) |-> hold && maint_hold && retain &&
      !(|port_inflight) && (&bank_idle) && (!q_clean_first || (&bank_clean)))
  else $error("gib_pwr_ctrl_chk: Q_STOPPED entered before the cache was drained and retained");

  a_stopped_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      (q_state == QS_STOPPED) || (q_state == QS_EXIT) |-> hold)
  else $error("gib_pwr_ctrl_chk: ports not held in Q_STOPPED or Q_EXIT");

  for (genvar w = 0; w < gib_pkg::MAX_WAYS; w++) begin : g_way
    a_way_off :
    assert property (@(posedge clk) disable iff (!rst_n || !past_valid_q) $fell(
        way_power_en[w]
    ) |-> $past(
        way_off[w] && !way_enable[w]
    ))
    else $error("gib_pwr_ctrl_chk: way %0d lost power without a completed shutdown", w);
  end

  for (genvar b = 0; b < NB; b++) begin : g_bank
    a_quiet_outputs :
    assert property (@(posedge clk) disable iff (!rst_n)
        !bank_en[b] |-> !bank_req[b].credit && !bank_req[b].wd_credit && !pf_event[b].valid &&
        !maint[b].done_valid && !excl_arm[b].valid)
    else $error("gib_pwr_ctrl_chk: bank %0d drives a pulse output while its clock is stopped", b);
  end

  a_clean_req_rise :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid_q) $rose(
      q_clean_req
  ) |-> $past(
      !q_clean_done
  ))
  else $error("gib_pwr_ctrl_chk: q_clean_req raised while q_clean_done is high");

  a_clean_req_fall :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid_q) $fell(
      q_clean_req
  ) |-> $past(
      q_clean_done
  ))
  else $error("gib_pwr_ctrl_chk: q_clean_req lowered before q_clean_done");

  // The engine's changes are compared with the request of the same cycle
  e_clean_done_rise :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid_q) $rose(
      q_clean_done
  ) |-> q_clean_req)
  else $error("gib_pwr_ctrl_chk: environment raised q_clean_done without q_clean_req");

  e_clean_done_fall :
  assert property (@(posedge clk) disable iff (!rst_n || !past_valid_q) $fell(
      q_clean_done
  ) |-> !q_clean_req)
  else $error("gib_pwr_ctrl_chk: environment lowered q_clean_done while q_clean_req is high");

  a_qactive_waiting :
  assert property (@(posedge clk) disable iff (!rst_n) (|port_req_waiting) |-> qactive)
  else $error("gib_pwr_ctrl_chk: QACTIVE low while a request waits at a port");

endmodule

bind gib_pwr_ctrl gib_pwr_ctrl_chk #(
    .CFG(CFG)
) u_gib_pwr_ctrl_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .retain          (retain),
    .waking          (waking),
    .seq_hold        (seq_hold),
    .any_init        (any_init),
    .bank_en         (bank_en),
    .bank_closed     (bank_closed),
    .pf_closed       (pf_closed),
    .bank_idle       (bank_idle),
    .bank_clean      (bank_clean),
    .bank_flit       (bank_flit),
    .bank_maint_req  (bank_maint_req),
    .port_inflight   (port_inflight),
    .port_req_waiting(port_req_waiting),
    .way_off         (way_off),
    .way_enable      (cfg.regs.way_enable),
    .way_power_en    (way_pwr_q),
    .ret_wake_cycles (cfg.regs.ret_wake_cycles),
    .q_clean_first   (cfg.regs.q_clean_first),
    .maint_hold      (maint_hold),
    .q_clean_req     (q_clean_req),
    .q_clean_done    (q_clean_done),
    .qacceptn        (qacceptn),
    .qactive         (qactive),
    .q_state         (q_state),
    .bank_req        (bank_req),
    .maint           (maint),
    .pf_event        (pf_event),
    .excl_arm        (excl_arm)
);
