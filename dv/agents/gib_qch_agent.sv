// gib_qch_agent: Q-channel controller agent and protocol monitor.
//
// Function: request_quiesce() drives QREQn low and waits for QACCEPTn low (accepted) or QDENY
//   high (denied); exit_quiesce() drives QREQn high and waits for the device to return to
//   Q_RUN; set_qreqn() drives QREQn without waiting. monitor() checks every cycle the device
//   rules of the AMBA Low Power Interface Specification (Q-channel): QACCEPTn falls only while
//   QREQn is low and QDENY low; QACCEPTn rises only while QREQn is high; QDENY rises only while
//   QREQn is low and QACCEPTn high; QDENY falls only while QREQn is high; QACCEPTn low and
//   QDENY high never together; no output unknown out of reset.
// Timing: drives after a rising clk edge, samples at rising edges.
class gib_qch_agent;
  virtual gib_qch_if vif;
  string             name;
  bit                prev_qreqn;
  bit                prev_qacceptn;
  bit                prev_qdeny;
  bit                prev_valid;
  longint            accept_cycles;  // cycles from QREQn low to QACCEPTn low, last request

  function new(string name_i, virtual gib_qch_if vif_i);
    name          = name_i;
    vif           = vif_i;
    prev_valid    = 1'b0;
    accept_cycles = -1;
  endfunction

  task monitor();
    vif.qreqn <= 1'b1;
    forever begin
      @(posedge vif.clk);
      if (!vif.rst_n) begin
        prev_valid = 1'b0;
        continue;
      end
      if (prev_valid) begin
        if (prev_qacceptn && !vif.qacceptn && !(prev_qreqn == 1'b0 && prev_qdeny == 1'b0))
          gib_dv_log::error(name, "QACCEPTn fell without a pending QREQn low");
        if (!prev_qacceptn && vif.qacceptn && !prev_qreqn)
          gib_dv_log::error(name, "QACCEPTn rose while QREQn was low");
        if (!prev_qdeny && vif.qdeny && !(prev_qreqn == 1'b0 && prev_qacceptn == 1'b1))
          gib_dv_log::error(name, "QDENY rose outside a pending request");
        if (prev_qdeny && !vif.qdeny && !prev_qreqn)
          gib_dv_log::error(name, "QDENY fell while QREQn was low");
      end
      if (!vif.qacceptn && vif.qdeny) gib_dv_log::error(name, "QACCEPTn low and QDENY high");
      if ($isunknown({vif.qacceptn, vif.qdeny, vif.qactive}))
        gib_dv_log::error(name, "Q-channel output unknown out of reset");
      prev_qreqn    = vif.qreqn;
      prev_qacceptn = vif.qacceptn;
      prev_qdeny    = vif.qdeny;
      prev_valid    = 1'b1;
    end
  endtask

  // Returns 1 when accepted, 0 when denied or timed out (timeout logged as an error)
  task request_quiesce(int unsigned timeout, output bit accepted);
    longint n;
    @(posedge vif.clk);
    vif.qreqn <= 1'b0;
    n        = 0;
    accepted = 1'b0;
    while (n < timeout) begin
      @(posedge vif.clk);
      n++;
      if (!vif.qacceptn) begin
        accepted      = 1'b1;
        accept_cycles = n;
        return;
      end
      if (vif.qdeny) return;
    end
    gib_dv_log::error(name, $sformatf("no QACCEPTn or QDENY within %0d cycles", timeout));
  endtask

  // Drives QREQn to v after the next rising edge, without waiting for the device
  task set_qreqn(bit v);
    @(posedge vif.clk);
    vif.qreqn <= v;
  endtask

  task exit_quiesce(int unsigned timeout);
    longint n;
    @(posedge vif.clk);
    vif.qreqn <= 1'b1;
    n = 0;
    while (n < timeout) begin
      @(posedge vif.clk);
      n++;
      if (vif.qacceptn && !vif.qdeny) return;
    end
    gib_dv_log::error(name, $sformatf("no return to Q_RUN within %0d cycles", timeout));
  endtask
endclass
