// gib_port_test_wake: early bank wake of reads and writes.
//
// Function: on an idle port, single-line reads and writes (W beats offered with the AW, the line
//   request taken at once, banks in turn): pwr.wake of the line's bank must be high from the
//   cycle after the AR or AW handshake until the cycle its line request is taken (Interfaces,
//   gib_pwr_port_if, decision on wake timing: high in cycle 1 at the latest and while flits for
//   that bank are waiting in the port), so that the bank's clock gate opens before the flit
//   arrives. Reads and writes of one and several beats, full width and narrow.
// Latency, handshakes: none (test sequencing).
class gib_port_test_wake extends gib_port_test;
  function new(gib_port_tb_env e);
    super.new(e);
    name = "wake";
  endfunction

  // pwr.wake[b] in cycles c0 to c1, oldest first ('-': not recorded)
  function string wake_trace(longint c0, longint c1, int unsigned b);
    string s;
    s = "";
    for (longint c = c0; c <= c1; c++) begin
      s = {s, env.wake_at.exists(c) ? (env.wake_at[c][b] ? "1" : "0") : "-"};
    end
    return s;
  endfunction

  task one(bit writes, logic [7:0] id, longint a, int unsigned len, int unsigned size);
    gib_port_tb_txn  t;
    gib_port_tb_line l;
    int unsigned     b;
    bit              ok;
    bit              bad;
    if (writes) t = mk_write(id, a, len, size, 1, 1);
    else t = mk_read(id, a, len, size, 1);
    env.master.issue(t);
    env.wait_idle(2000, ok);
    if (!ok || t.lines.size() == 0 || !t.lines[0].accepted) return;
    l   = t.lines[0];
    b   = cfg.bank_of(l.exp.line_addr);
    bad = 1'b0;
    for (longint c = t.t_addr + 1; c <= l.t_flit; c++) begin
      cfg.checks++;
      if (!env.wake_at.exists(c) || !env.wake_at[c][b]) bad = 1'b1;
    end
    if (bad)
      cfg.error("test", $sformatf(
                {
                  "%s: pwr.wake[%0d] low between the cycle after the %s handshake (%0d) and the ",
                  "line request taken (%0d): %s (Interfaces, gib_pwr_port_if: wake timing)"
                },
                t.sprint(),
                b,
                writes ? "AW" : "AR",
                t.t_addr + 1,
                l.t_flit,
                wake_trace(
                    t.t_addr, l.t_flit, b
                )
                ));
  endtask

  virtual task run();
    longint base;
    env.master.rready_pct   = 100;
    env.master.bready_pct   = 100;
    env.master.ar_delay_max = 0;
    env.master.aw_delay_max = 0;
    env.master.w_delay_max  = 0;
    env.bank.ready_pct      = 100;
    env.bank.ret_pct        = 100;
    env.bank.rd_delay_min   = 2;
    env.bank.rd_delay_max   = 2;
    env.bank.wr_delay_min   = 2;
    env.bank.wr_delay_max   = 2;
    env.rec_wake            = 1'b1;
    base                    = 64'h0000_00CE_0000_0000;
    for (int i = 0; i < 8; i++) begin
      for (int w = 0; w < 2; w++) begin
        env.wait_cycles(5);
        one(w[0], 8'(i * 19 + w), base + i * 64 * 3 + w * 4096, 0, bus_size());
        env.wait_cycles(5);
        one(w[0], 8'(i * 23 + w), base + 64'h10000 + i * 64 * 5 + w * 4096, 64 / cfg.bus_bytes - 1,
            bus_size());
        env.wait_cycles(5);
        one(w[0], 8'(i * 29 + w), base + 64'h20000 + i * 64 * 7 + w * 4096 + 2, 3, 1);
      end
    end
  endtask
endclass
