// gib_test_tieoff: the APB4 port of the top through the register block, and the Q-channel of
// the power and quiesce controller at its reset settings (q_clean_first, q_deny_pending clear).
//
// Function: APB (register map, Identity, Scratch and access rules): ID reads "GIBL" and
//   VERSION 0x00000100 with PSLVERR low; SCRATCH reads back what was written; a write to the
//   read-only ID and an access to an unmapped offset answer PSLVERR; every access completes
//   within APB_MAX_WAIT wait states; irq stays low with no error event.
//   Q-channel: out of reset with QREQn high, QACCEPTn rises only after the tag sweep and QDENY
//   stays low; QACTIVE is high during the sweep, low once the cache is idle, high in every
//   cycle in which an address waits or a response is pending at a port, and low again after
//   the traffic has drained. QREQn low on the idle cache is accepted (QACCEPTn low within the
//   requirement's 64 cycles, QDENY low); in Q_STOPPED a read waits (no completion, QACTIVE
//   high) and QACCEPTn stays low; QREQn high returns to Q_RUN (QACCEPTn high within the exit
//   time: synchronizer, Q_EXIT, retention wake time RET_WAKE_CYCLES read from RET_CTRL), the
//   waiting read completes and traffic on every port completes. A reset with QREQn low leaves
//   the device in Q_STOPPED: QACCEPTn low and no read completes until QREQn rises, then the
//   waiting read completes. Ends with a read-back of every touched line.
// Latency, handshakes: QSYNC = two synchroniser cycles plus the output register, plus one
//   cycle of sampling by the agent; an exit from Q_STOPPED adds the Q_EXIT cycle.
class gib_test_tieoff extends gib_test_base;
  localparam int unsigned QSYNC = 4;
  // Requirement: QACCEPTn within 64 cycles of QREQn on a clean idle cache
  localparam int unsigned QACCEPT_MAX = 64;
  // Exit from a quiesce (Q-channel, Quiesce sequence, Exit): QSYNC, one cycle to Q_EXIT, one
  // to WAKE, the wake time RET_WAKE_CYCLES + 1, one to raise QACCEPTn
  localparam int unsigned QEXIT_FIXED = QSYNC + 3;
  // QACTIVE is a register of the units' idle outputs, which are registers themselves; a bound
  // with margin for it to fall once the cache is idle
  localparam int unsigned QACTIVE_FALL = 16;
  localparam logic [11:0] ADDR_RET_CTRL = 12'h058;

  bit          watch_on;  // watch_qactive runs while set
  int unsigned busy_cycles;  // cycles with an address or a response at a port
  // Register map (Identity, Scratch; an offset outside the map)
  localparam logic [11:0] ADDR_ID = 12'h000;
  localparam logic [11:0] ADDR_VERSION = 12'h004;
  localparam logic [11:0] ADDR_SCRATCH = 12'h010;
  localparam logic [11:0] ADDR_UNMAPPED = 12'hffc;
  localparam logic [31:0] ID_VALUE = 32'h4749_424c;  // "GIBL"
  localparam logic [31:0] VERSION_VALUE = 32'h0000_0100;
  // Wait states of one access across the pclk/clk crossing (register map: four or five at
  // 100/500 MHz); a bound with margin, not the map's figure
  localparam int unsigned APB_MAX_WAIT = 16;

  function new(gib_tb_env env_i);
    super.new(env_i, "tieoff");
  endfunction

  // Cycles until the Q-channel output shows (accept, deny); -1 after limit cycles
  task wait_q(bit acc, bit deny, int unsigned limit, output int n);
    n = 0;
    while (!(env.qch.vif.qacceptn == acc && env.qch.vif.qdeny == deny)) begin
      if (n >= limit) begin
        n = -1;
        return;
      end
      @(posedge env.ctrl.clk);
      n++;
    end
  endtask

  // APB through the register block: identity, scratch read-back, access errors
  task apb_checks();
    logic [31:0] rdata;
    bit          slverr;
    logic [31:0] pattern;
    env.apb.read(ADDR_ID, rdata, slverr);
    check(!slverr && rdata == ID_VALUE, $sformatf(
          "APB read of ID: PRDATA %08h PSLVERR %0b, expected %08h and 0", rdata, slverr, ID_VALUE));
    check(env.apb.wait_states <= APB_MAX_WAIT, $sformatf(
          "APB read of ID: %0d wait states, more than %0d", env.apb.wait_states, APB_MAX_WAIT));
    env.apb.read(ADDR_VERSION, rdata, slverr);
    check(!slverr && rdata == VERSION_VALUE, $sformatf(
          "APB read of VERSION: PRDATA %08h PSLVERR %0b, expected %08h and 0",
          rdata,
          slverr,
          VERSION_VALUE
          ));
    pattern = $urandom;
    env.apb.write(ADDR_SCRATCH, pattern, slverr);
    check(!slverr, "APB write of SCRATCH answered PSLVERR");
    env.apb.read(ADDR_SCRATCH, rdata, slverr);
    check(!slverr && rdata == pattern, $sformatf(
          "APB SCRATCH read back %08h (PSLVERR %0b), written %08h", rdata, slverr, pattern));
    env.apb.write(ADDR_ID, 32'hffff_ffff, slverr);
    check(slverr, "APB write of the read-only ID did not answer PSLVERR");
    env.apb.read(ADDR_ID, rdata, slverr);
    check(rdata == ID_VALUE, $sformatf("ID changed to %08h by a refused write", rdata));
    env.apb.read(ADDR_UNMAPPED, rdata, slverr);
    check(slverr, $sformatf("APB read of unmapped %03h did not answer PSLVERR", ADDR_UNMAPPED));
    check(env.apb.vif.irq == 1'b0, "irq high with no error event");
  endtask

  // A few line reads and writes on every port, waited to completion
  task some_traffic(int unsigned n, string what);
    for (int unsigned i = 0; i < n; i++) begin
      foreach (env.masters[p]) env.masters[p].issue(rand_txn(p, 1'b1));
    end
    env.wait_idle(100000, what);
  endtask

  // Every cycle while `on`: QACTIVE high whenever an address waits or a response is pending at
  // a port (the device has work: LPI specification, section "QACTIVE"); counts such cycles
  task watch_qactive();
    busy_cycles = 0;
    while (watch_on) begin
      @(posedge env.ctrl.clk);
      foreach (env.masters[p]) begin
        if (env.masters[p].vif.arvalid || env.masters[p].vif.awvalid ||
            env.masters[p].vif.rvalid || env.masters[p].vif.bvalid) begin
          busy_cycles++;
          check(env.qch.vif.qactive == 1'b1, $sformatf(
                "QACTIVE low while port %0d has an address waiting or a response pending", p));
          break;
        end
      end
    end
  endtask

  // Cycles until QACTIVE is low; -1 after limit cycles
  task wait_qactive_low(int unsigned limit, output int n);
    n = 0;
    while (env.qch.vif.qactive !== 1'b0) begin
      if (n >= limit) begin
        n = -1;
        return;
      end
      @(posedge env.ctrl.clk);
      n++;
    end
  endtask

  virtual task run();
    int                 n;
    bit                 acc_rose;
    bit                 accepted;
    longint             a;
    int unsigned        done0;
    logic        [31:0] rdata;
    bit                 slverr;
    int unsigned        wake_cycles;
    set_random_timing();
    build_conflict_lines(1);
    // Out of reset (QREQn high since reset; the test starts two cycles after the release of
    // rst_n): Q_EXIT to Q_RUN once QREQn is synchronised and every bank has swept its tags,
    // one set a cycle (Power and quiesce controller, Reset)
    check(env.qch.vif.qactive == 1'b1, "QACTIVE low during the reset tag sweep");
    wait_q(1'b1, 1'b0, env.cfg.sets_per_bank + 8 * QSYNC, n);
    check(n >= 0, "QACCEPTn not high (or QDENY high) out of reset with QREQn high");
    gib_dv_log::info(name, $sformatf("QACCEPTn high %0d cycles after the reset release", n + 2));
    check(n + 2 >= env.cfg.sets_per_bank, $sformatf(
          "QACCEPTn high %0d cycles after the reset release, before the %0d-cycle tag sweep",
          n + 2,
          env.cfg.sets_per_bank
          ));
    wait_qactive_low(QACTIVE_FALL, n);
    check(n >= 0, $sformatf(
          "QACTIVE not low within %0d cycles of the idle cache in Q_RUN", QACTIVE_FALL));
    apb_checks();
    env.apb.read(ADDR_RET_CTRL, rdata, slverr);
    check(!slverr, "APB read of RET_CTRL answered PSLVERR");
    wake_cycles = int'(rdata[15:8]);
    watch_on    = 1'b1;
    fork
      watch_qactive();
      begin
        some_traffic(20, "traffic in Q_RUN");
        watch_on = 1'b0;
      end
    join
    check(busy_cycles > 0, "traffic in Q_RUN: no cycle with a request or response at a port");
    wait_qactive_low(20000, n);
    check(n >= 0, "QACTIVE not low after the traffic drained");

    // Quiescence request on the idle cache: accepted (q_deny_pending clear; q_clean_first
    // clear keeps any dirty line in retention)
    env.qch.request_quiesce(QACCEPT_MAX + QSYNC, accepted);
    check(accepted, "QREQn low on the idle cache was not accepted");
    check(env.qch.vif.qdeny == 1'b0, "QDENY high after the accept");
    gib_dv_log::info(name, $sformatf(
                     "QREQn low: QACCEPTn seen low after %0d cycles", env.qch.accept_cycles));
    check(accepted && env.qch.accept_cycles <= QACCEPT_MAX, $sformatf(
          "QACCEPTn low %0d cycles after QREQn, more than %0d", env.qch.accept_cycles, QACCEPT_MAX
          ));
    // In Q_STOPPED a read waits: held, QACTIVE high, QACCEPTn stays low
    a     = env.line_addr(0, 5, 7);
    done0 = env.masters[0].rd_done;
    env.masters[0].issue(env.seq.line(1'b0, a, 8'h04));
    acc_rose = 1'b0;
    repeat (300) begin
      @(posedge env.ctrl.clk);
      if (env.qch.vif.qacceptn || env.qch.vif.qdeny) acc_rose = 1'b1;
    end
    check(!acc_rose, "QACCEPTn rose or QDENY rose in Q_STOPPED with QREQn low");
    check(env.masters[0].rd_done == done0, "a read completed in Q_STOPPED");
    check(env.qch.vif.qactive == 1'b1, "QACTIVE low in Q_STOPPED with a read waiting");
    // Exit: back to Q_RUN after the wake time, the waiting read completes
    env.qch.set_qreqn(1'b1);
    wait_q(1'b1, 1'b0, QEXIT_FIXED + wake_cycles + 1, n);
    gib_dv_log::info(name, $sformatf("QREQn high: QACCEPTn seen high after %0d cycles", n));
    check(n >= 0, $sformatf(
          "QREQn high: QACCEPTn not high within %0d cycles (wake time %0d)",
          QEXIT_FIXED + wake_cycles + 1,
          wake_cycles
          ));
    env.wait_idle(20000, "read held in Q_STOPPED");
    check(env.masters[0].rd_done == done0 + 1, "the read held in Q_STOPPED did not complete");
    some_traffic(20, "traffic after the quiesce exit");

    // Reset with QREQn low: Q_STOPPED, ports held until QREQn rises
    env.qch.set_qreqn(1'b0);
    env.cycles(QSYNC + 2);
    env.reset(20, 1'b1);
    env.cycles(QSYNC);
    check(env.qch.vif.qacceptn == 1'b0, "reset with QREQn low: QACCEPTn high (not Q_STOPPED)");
    a     = env.line_addr(0, 6, 9);
    done0 = env.masters[0].rd_done;
    env.masters[0].issue(env.seq.line(1'b0, a, 8'h05));
    env.cycles(300);
    check(env.masters[0].rd_done == done0, "a read completed in Q_STOPPED (QACCEPTn low)");
    check(env.qch.vif.qacceptn == 1'b0, "QACCEPTn rose while QREQn stayed low");
    // Q_STOPPED out of reset is not a quiesce: its exit has no wake time (Q_EXIT, then Q_RUN)
    env.qch.set_qreqn(1'b1);
    wait_q(1'b1, 1'b0, QSYNC + 2, n);
    check(n >= 0 && n <= QSYNC + 1,
          "QREQn high after reset: QACCEPTn not high within the synchroniser delay and Q_EXIT");
    env.wait_idle(20000, "read held in Q_STOPPED");
    apb_checks();
    some_traffic(20, "traffic after Q_STOPPED");
    env.readback(name);
  endtask
endclass
