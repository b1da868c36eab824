// gib_fv_qch: formal harness of the Q-channel device state machine gib_pwr_qch.
//
// Function: free inputs drive the synchronised QREQn and the sequencer's answers, constrained to
//   what the environment may do: QREQn falls only in the controller's Q_RUN view (QACCEPTn high,
//   QDENY low) and rises only in Q_STOPPED (both low) or Q_DENIED (both high), the controller
//   rules of the AMBA Low Power Interface Specification, chapter "Q-Channel interface",
//   section "Handshake signaling rules"; the sequencer answers stop_done or deny (not both) only
//   while stop_req is high. Properties (clocked, one expression each): the device rules of that
//   section: QACCEPTn falls only after QREQn low with QDENY low, rises only after QREQn high with
//   QDENY low; QDENY rises only after QREQn low with QACCEPTn high, falls only after QREQn high
//   with QACCEPTn high; never QACCEPTn low with QDENY high; QACCEPTn and QDENY never change at
//   the same edge; section "Device reset": both low out of reset; stop_req and exit_req never
//   together; q_state agrees with the outputs.
// Latency, handshakes: as gib_pwr_qch; the harness adds none.
module gib_fv_qch (
    // Clock and reset
    input logic clk,
    input logic rst_n,
    // Free choices of the environment
    input logic qreqn_s,    // synchronised QREQn
    input logic stop_done,  // sequencer: stopped
    input logic deny,       // sequencer: deny
    input logic seq_ready   // sequencer: ready to run after exit
);

  import gib_regs_pkg::*;

  logic     stop_req;
  logic     exit_req;
  logic     qacceptn;
  logic     qdeny;
  q_state_e q_state;

  gib_pwr_qch u_qch (
      .clk      (clk),
      .rst_n    (rst_n),
      .qreqn_s  (qreqn_s),
      .stop_req (stop_req),
      .exit_req (exit_req),
      .stop_done(stop_done),
      .deny     (deny),
      .seq_ready(seq_ready),
      .qacceptn (qacceptn),
      .qdeny    (qdeny),
      .q_state  (q_state)
  );

  // Previous-cycle values (the checker's $past, written out for the proof front end)
  logic past_q;  // one cycle out of reset seen
  logic qreqn_q;
  logic acc_q;
  logic deny_q;

  always_ff @(posedge clk) begin
    qreqn_q <= qreqn_s;
    acc_q   <= qacceptn;
    deny_q  <= qdeny;
    if (!rst_n) past_q <= 1'b0;
    else past_q <= 1'b1;
  end

`ifdef GIB_FORMAL
  // The solver starts in reset
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_n);
`endif

  // Environment: the controller's QREQn rules and the sequencer's answers
  m_qreqn_fall :
  assume property (@(posedge clk) !rst_n || !past_q || !(qreqn_q && !qreqn_s) ||
      (acc_q && !deny_q));

  m_qreqn_rise :
  assume property (@(posedge clk) !rst_n || !past_q || !(!qreqn_q && qreqn_s) || (acc_q == deny_q));

  m_seq_answer :
  assume property (@(posedge clk) !rst_n || stop_req || (!stop_done && !deny));

  m_seq_one :
  assume property (@(posedge clk) !rst_n || !(stop_done && deny));

  // Invariants that make the rules inductive: the state machine's view of QREQn. Q_REQUEST and
  // Q_DENIED are entered and kept only with QREQn low; the previous-cycle copies of the outputs
  // are the outputs' registers.
  a_inv_request :
  assert property (@(posedge clk) !rst_n || !past_q || (q_state != QS_REQUEST) || !qreqn_q);

  a_inv_denied :
  assert property (@(posedge clk) !rst_n || !past_q || (q_state != QS_DENIED) || !qreqn_q);

  a_inv_continue :
  assert property (@(posedge clk) !rst_n || !past_q || (q_state != QS_CONTINUE) || qreqn_q);

  // Device rules
  a_acc_fall :
  assert property (@(posedge clk) !rst_n || !past_q || !(acc_q && !qacceptn) ||
      (!qreqn_q && !deny_q));

  a_acc_rise :
  assert property (@(posedge clk) !rst_n || !past_q || !(!acc_q && qacceptn) ||
      (qreqn_q && !deny_q));

  a_deny_rise :
  assert property (@(posedge clk) !rst_n || !past_q || !(!deny_q && qdeny) || (!qreqn_q && acc_q));

  a_deny_fall :
  assert property (@(posedge clk) !rst_n || !past_q || !(deny_q && !qdeny) || (qreqn_q && acc_q));

  a_no_deny_stopped :
  assert property (@(posedge clk) !rst_n || qacceptn || !qdeny);

  a_one_change :
  assert property (@(posedge clk) !rst_n || !past_q || (acc_q == qacceptn) || (deny_q == qdeny));

  a_reset_outputs :
  assert property (@(posedge clk) !rst_n || past_q || (!qacceptn && !qdeny));

  a_req_exclusive :
  assert property (@(posedge clk) !rst_n || !(stop_req && exit_req));

  a_state_outputs :
  assert property (@(posedge clk) !rst_n ||
      (qacceptn == ((q_state == QS_RUN) || (q_state == QS_REQUEST) ||
      (q_state == QS_DENIED) || (q_state == QS_CONTINUE))) &&
      (qdeny == ((q_state == QS_DENIED) || (q_state == QS_CONTINUE))));

endmodule
