// gib_port_test_reorder: same-ID sequences with line returns in reverse order.
//
// Function: several read bursts of one ID (one to three lines each) whose line returns are held
//   until every line request has been sent, then returned newest first: the port must restore
//   burst and beat order on R. The same for same-ID write bursts and their write done.
// Latency, handshakes: none (test sequencing).
class gib_port_test_reorder extends gib_port_test;
  function new(gib_port_tb_env e);
    super.new(e);
    name = "reorder";
  endfunction

  task run_batch(bit writes);
    longint      base;
    longint      n;
    int unsigned nlines;
    base                  = writes ? 64'h0000_0013_0000_1000 : 64'h0000_0013_0000_0000;
    nlines                = 0;
    env.bank.hold_returns = 1'b1;
    for (int i = 0; i < 6; i++) begin
      int unsigned lines;
      lines = 1 + (i % 3);
      // each burst starts 8 bytes into a line, so it touches lines + 1 lines; all of them must
      // get a slot while the returns are held
      if (nlines + lines + 1 > (writes ? cfg.wslots : cfg.rslots)) break;
      nlines += lines + 1;
      if (writes)
        env.master.issue(
            mk_write(8'h5a, base + i * 256 + 8, lines * 64 / cfg.bus_bytes - 1, bus_size(), 1, 0));
      else
        env.master.issue(mk_read(
                         8'h5a, base + i * 256 + 8, lines * 64 / cfg.bus_bytes - 1, bus_size(), 1));
    end
    n = 0;
    while ((env.sb.exp_rd.size() != 0 || env.sb.exp_wr.size() != 0 ||
            env.master.rd_q.size() != 0 || env.master.wr_q.size() != 0 ||
            env.master.ar_cur != null || env.master.aw_cur != null) && n < 20000) begin
      @(posedge env.vif.clk);
      n++;
    end
    if (n >= 20000) cfg.error("test", "line requests of the held batch never all arrived");
    env.bank.order        = gib_port_tb_bank::ORDER_LIFO;
    env.bank.hold_returns = 1'b0;
    issue_and_wait();
    env.bank.order = gib_port_tb_bank::ORDER_RANDOM;
  endtask

  virtual task run();
    env.bank.rd_delay_min = 0;
    env.bank.rd_delay_max = 0;
    env.bank.wr_delay_min = 0;
    env.bank.wr_delay_max = 0;
    env.bank.ret_pct      = 100;
    run_batch(1'b0);
    run_batch(1'b1);
    run_batch(1'b0);
  endtask
endclass
