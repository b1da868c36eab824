// gib_port_tb_env: environment of the port unit test: model, scoreboard, AXI master driver and
//   bank stand-in, with the port-level timing and power checks.
//
// Function: calls every component's sampling at the falling edge (line requests first, then R
//   and B, then returns, then address and data handshakes, so that each check sees the state of
//   earlier cycles) and their drivers after the rising edge. Checks that pwr.hold stops AR and AW
//   acceptance, that pwr.busy is high while a transaction is outstanding or an address waits and
//   low when the port is empty, and that pwr.wake holds the bank bit of a waiting line request.
//   Records each line request's first valid cycle for the latency tests, holds the functional
//   coverage (gib_port_tb_cov) and can assert the port's reset under traffic.
// Latency, handshakes: none (testbench).
class gib_port_tb_env;
  gib_port_tb_cfg cfg;
  gib_port_tb_model model;
  gib_port_tb_cov cov;
  gib_port_tb_sb sb;
  gib_port_tb_bank bank;
  gib_port_tb_master master;
  virtual gib_port_tb_axi_if vif;
  virtual gib_line_req_if req_vif;
  virtual gib_pwr_port_if pwr_vif;

  bit hold;  // requested by the test
  bit hold_drv;  // driven in the current cycle
  bit check_busy;
  bit check_wake;
  bit req_prev_valid;
  bit req_prev_hs;
  longint flit_valid_cycles[$];  // first valid cycle of each line request
  int unsigned idle_run;
  int unsigned ar_wait_run;
  int unsigned aw_wait_run;
  longint n_hold_blocked;  // cycles an address waited under hold
  bit rec_wake;  // record pwr.wake per cycle in wake_at
  logic [3:0] wake_at[longint];

  function new(gib_port_tb_cfg c, virtual gib_port_tb_axi_if v, virtual gib_line_req_if rq,
               virtual gib_rd_ret_if rt, virtual gib_wr_done_if dn, virtual gib_pwr_port_if pw);
    cfg            = c;
    vif            = v;
    req_vif        = rq;
    pwr_vif        = pw;
    model          = new(c);
    sb             = new(c);
    bank           = new(c, sb, rq, rt, dn);
    master         = new(c, model, sb, v);
    cov            = new(c, model);
    master.cov     = cov;
    sb.cov         = cov;
    hold           = 1'b0;
    hold_drv       = 1'b0;
    check_busy     = 1'b1;
    check_wake     = 1'b1;
    req_prev_valid = 1'b0;
    req_prev_hs    = 1'b0;
    idle_run       = 0;
    ar_wait_run    = 0;
    aw_wait_run    = 0;
    n_hold_blocked = 0;
    rec_wake       = 1'b0;
  endfunction

  function void drive_idle();
    master.drive_idle();
    bank.drive_idle();
    pwr_vif.hold <= 1'b0;
    hold_drv = 1'b0;
  endfunction

  function void drive();
    cfg.cyc++;
    master.drive();
    bank.drive();
    hold_drv = hold;
    pwr_vif.hold <= hold_drv;
  endfunction

  function void sample ();
    bit          busy_needed;
    bit          ar_hs;
    bit          aw_hs;
    int unsigned b;
    if (rec_wake) wake_at[cfg.cyc] = pwr_vif.wake;
    // Line requests: slots at the first valid cycle, wake while waiting
    if (req_vif.valid && !(req_prev_valid && !req_prev_hs)) begin
      sb.new_flit(req_vif.flit);
      flit_valid_cycles.push_back(cfg.cyc);
    end
    if (req_vif.valid && check_wake) begin
      b = cfg.bank_of(req_vif.flit.line_addr);
      cfg.checks++;
      if (pwr_vif.wake[b] !== 1'b1)
        cfg.error("env", $sformatf(
                  {
                    "pwr.wake[%0d] low while a line request for bank %0d waits (Interfaces, ",
                    "gib_pwr_port_if: wake timing)"
                  },
                  b,
                  b
                  ));
    end
    bank.sample_req();
    req_prev_valid = req_vif.valid;
    req_prev_hs    = req_vif.valid && req_vif.ready;
    master.sample_rb();
    bank.sample_ret();
    // Hold: no new AR or AW while hold is high
    ar_hs = master.ar_drv && vif.arready;
    aw_hs = master.aw_drv && vif.awready;
    if (hold_drv && (ar_hs || aw_hs))
      cfg.error("env", $sformatf(
                "%s handshake while pwr.hold is high (Interfaces, gib_pwr_port_if: hold)",
                ar_hs ? "AR" : "AW"
                ));
    if (hold_drv && (master.ar_drv || master.aw_drv)) n_hold_blocked++;
    master.sample_addr();
    // Busy
    ar_wait_run = (master.ar_drv && !ar_hs) ? ar_wait_run + 1 : 0;
    aw_wait_run = (master.aw_drv && !aw_hs) ? aw_wait_run + 1 : 0;
    busy_needed = (master.n_out > master.n_acc_now) || (ar_wait_run >= 2) || (aw_wait_run >= 2);
    if (master.n_out == 0 && !master.ar_drv && !master.aw_drv && !master.w_drv) idle_run++;
    else idle_run = 0;
    if (check_busy) begin
      cfg.checks++;
      if (busy_needed && pwr_vif.busy !== 1'b1)
        cfg.error("env", $sformatf(
                  {
                    "pwr.busy low with %0d transactions outstanding (Interfaces, ",
                    "gib_pwr_port_if: busy)"
                  },
                  master.n_out
                  ));
      if (idle_run >= 3 && pwr_vif.busy !== 1'b0)
        cfg.error("env", "pwr.busy high with no transaction outstanding and no address waiting");
    end
  endfunction

  task run();
    drive_idle();
    fork
      forever begin
        @(posedge vif.clk);
        if (!vif.rst_n) drive_idle();
        else drive();
      end
      forever begin
        @(negedge vif.clk);
        if (vif.rst_n) sample ();
      end
    join_none
  endtask

  // Reset under traffic: rst_n low for n cycles from the next rising edge (the driver and the bank
  // stand-in drive idle meanwhile); every component forgets its transactions before release.
  // Returns the number of accepted transactions cut off by the reset.
  task reset_port(int unsigned n, output int unsigned n_cut);
    @(posedge vif.clk);
    vif.rst_req <= 1'b1;
    repeat (n) @(posedge vif.clk);
    n_cut = master.flush();
    bank.flush();
    sb.flush();
    req_prev_valid = 1'b0;
    req_prev_hs    = 1'b0;
    idle_run       = 0;
    ar_wait_run    = 0;
    aw_wait_run    = 0;
    flit_valid_cycles.delete();
    vif.rst_req <= 1'b0;
  endtask

  task wait_cycles(int unsigned n);
    repeat (n) @(posedge vif.clk);
  endtask

  // Waits until every issued transaction has completed and the bank stand-in has nothing left
  task wait_idle(longint max_cycles, output bit ok);
    longint n;
    n = 0;
    while (!(master.idle() && master.rd_q.size() == 0 && master.wr_q.size() == 0 &&
             bank.idle()) && n < max_cycles) begin
      @(posedge vif.clk);
      n++;
    end
    ok = master.idle() && bank.idle();
    if (!ok) begin
      foreach (master.all[i]) begin
        if (!master.all[i].done()) begin
          cfg.error("env", $sformatf(
                    "transaction not complete after %0d cycles: %s (W %0d, R %0d/%0d, B %0b)",
                    max_cycles,
                    master.all[i].sprint(),
                    master.all[i].w_sent,
                    master.all[i].r_got,
                    master.all[i].n_rbeats,
                    master.all[i].b_got
                    ));
          break;
        end
      end
    end
  endtask

  // End-of-test checks: nothing left expected or pending
  function void final_check();
    if (sb.exp_rd.size() != 0)
      cfg.error("env", $sformatf(
                "%0d expected read line requests never sent, first of %s",
                sb.exp_rd.size(),
                sb.exp_rd[0].txn.sprint()
                ));
    if (sb.exp_wr.size() != 0)
      cfg.error("env", $sformatf(
                "%0d expected write line requests never sent, first of %s",
                sb.exp_wr.size(),
                sb.exp_wr[0].txn.sprint()
                ));
    if (!bank.idle()) cfg.error("env", "bank stand-in still holds answers at the end");
    if (cfg.checks == 0) cfg.error("env", "no check was made");
  endfunction
endclass
