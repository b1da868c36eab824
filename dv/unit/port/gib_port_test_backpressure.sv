// gib_port_test_backpressure: R and B backpressure, from none to fully stalled.
//
// Function: (1) RREADY held low for a long stretch while full-width reads are outstanding and the
//   bank stand-in answers at once: the port takes every return (ready high), sends no line
//   request into a read slot whose beats have not left on R, and delivers every beat in order
//   once RREADY rises. (2) BREADY held low while a write burst longer than the port's write slots
//   is written: its line requests must all leave before its B can be taken, since a write slot
//   frees at its line's write done and not at B (Ordering, read slots are allocated in AR order).
//   (3) RREADY and BREADY in fixed patterns (high one cycle in 2, 3 and 7, and one in 16) and at
//   5 % random, with mixed random bursts.
// Latency, handshakes: none (test sequencing).
class gib_port_test_backpressure extends gib_port_test;
  function new(gib_port_tb_env e);
    super.new(e);
    name = "backpressure";
  endfunction

  // Holds RREADY and BREADY in a pattern: high in one cycle out of r_per (0: random pct)
  task pattern(int unsigned r_per, int unsigned b_per, int unsigned cycles);
    for (int unsigned c = 0; c < cycles; c++) begin
      @(posedge env.vif.clk);
      if (r_per != 0) env.master.rready_pct = ((c % r_per) == 0) ? 100 : 0;
      if (b_per != 0) env.master.bready_pct = ((c % b_per) == 0) ? 100 : 0;
    end
  endtask

  virtual task run();
    longint         base;
    gib_port_tb_txn t;
    gib_port_tb_txn tw;
    longint         n;
    int unsigned    acc;
    base                  = 64'h0000_00DD_0000_0000;
    env.bank.rd_delay_min = 0;
    env.bank.rd_delay_max = 3;
    env.bank.ready_pct    = 100;
    env.bank.ret_pct      = 100;
    // (1) R stalled: more read lines than read slots outstanding
    env.master.rready_pct = 0;
    for (int i = 0; i < 4; i++) begin
      env.master.issue(mk_read(8'(i), base + i * 4096, 255, bus_size(), 1));
    end
    env.wait_cycles(3000);
    acc = 0;
    foreach (env.master.all[i]) begin
      foreach (env.master.all[i].lines[j]) if (env.master.all[i].lines[j].accepted) acc++;
    end
    // The bursts need more lines than there are slots: every slot is used, none twice (the
    // scoreboard flags a slot reused before its beats left on R)
    cfg.checks++;
    if (acc < cfg.rslots)
      cfg.error("test", $sformatf(
                {
                  "%0d read line requests sent while RREADY was low, expected all %0d read ",
                  "slots used (Ordering: a burst longer than the free slots sends its first lines)"
                },
                acc,
                cfg.rslots
                ));
    env.master.rready_pct = 100;
    issue_and_wait();
    // (2) B stalled: a write burst longer than the write slots streams to its last line
    env.master.bready_pct = 0;
    tw                    = mk_write(8'h20, base + 64'h10_0000, 255, bus_size(), 1, 0);
    env.master.issue(tw);
    n = 0;
    while (n < 10000) begin
      acc = 0;
      foreach (tw.lines[j]) if (tw.lines[j].accepted) acc++;
      if (acc == tw.lines.size()) break;
      @(posedge env.vif.clk);
      n++;
    end
    cfg.checks++;
    if (acc != tw.lines.size())
      cfg.error("test", $sformatf(
                {
                  "write burst of %0d lines (write slots %0d) sent only %0d line requests while ",
                  "BREADY was low (Ordering: a write slot frees when the write done of its line ",
                  "returns)"
                },
                tw.lines.size(),
                cfg.wslots,
                acc
                ));
    env.master.bready_pct = 100;
    issue_and_wait();
    // (3) patterns with mixed traffic
    env.bank.rd_delay_max = 20;
    env.bank.ready_pct    = 70;
    env.bank.ret_pct      = 70;
    for (int p = 0; p < 5; p++) begin
      for (int i = 0; i < 40; i++) begin
        t = rand_burst(gib_port_tb_cfg::rnd() % 2);
        env.master.issue(t);
      end
      case (p)
        0: pattern(2, 3, 3000);
        1: pattern(3, 16, 3000);
        2: pattern(7, 2, 3000);
        3: pattern(16, 7, 3000);
        default: begin
          env.master.rready_pct = 5;
          env.master.bready_pct = 5;
        end
      endcase
      env.master.rready_pct = (p == 4) ? 5 : 100;
      env.master.bready_pct = (p == 4) ? 5 : 100;
      issue_and_wait();
    end
    env.master.rready_pct = 75;
    env.master.bready_pct = 75;
  endtask
endclass
