// gib_port_test_idfull: per-ID ordering tables full on the read and on the write channel.
//
// Function: with the bank stand-in holding every answer, CFG.ids_tracked single-line reads of
//   distinct IDs fill the read ordering table (Ordering: per-ID order at the ports); a further
//   read of an ID already in the table joins its entry and is accepted, and a read of a new ID
//   must wait at AR (s_arready low) for as long as the table stays full. Releasing the answers of
//   one ID frees its entry, and the waiting read must then be accepted while the other IDs are
//   still held. The same on AW with write done held: CFG.ids_tracked writes of distinct IDs are
//   accepted (one line each, so they fit the write slots), a write of a new ID waits and is
//   accepted once one ID's write done has returned. Every transaction is checked as usual.
// Latency, handshakes: none (test sequencing).
class gib_port_test_idfull extends gib_port_test;
  function new(gib_port_tb_env e);
    super.new(e);
    name = "idfull";
  endfunction

  function gib_port_tb_txn one_line(bit writes, logic [7:0] id, longint a);
    if (writes) return mk_write(id, a, 64 / cfg.bus_bytes - 1, bus_size(), 1, 1);
    return mk_read(id, a, 64 / cfg.bus_bytes - 1, bus_size(), 1);
  endfunction

  // Waits up to max_cycles for t's address handshake
  task wait_accept(gib_port_tb_txn t, longint max_cycles);
    longint n;
    n = 0;
    while (!t.addr_done && n < max_cycles) begin
      @(posedge env.vif.clk);
      n++;
    end
  endtask

  task run_channel(bit writes);
    gib_port_tb_txn ts     [$];
    gib_port_tb_txn t_same;
    gib_port_tb_txn t_new;
    longint         base;
    int unsigned    n;
    int unsigned    acc;
    string          ch;
    n    = cfg.ids_tracked;
    ch   = writes ? "AW" : "AR";
    base = writes ? 64'h0000_00EE_0010_0000 : 64'h0000_00EE_0000_0000;
    // every line of the batch is held until released below
    for (int unsigned i = 0; i < n + 1; i++) env.bank.hold_la[(base>>6)+i] = 1'b1;
    for (int unsigned i = 0; i < n; i++) begin
      ts.push_back(one_line(writes, 8'h10 + 8'(i), base + i * 64));
      env.master.issue(ts[i]);
    end
    // Reads: one more burst of the first ID joins its entry (the write side has no write
    // transaction entry left for it: one per write slot)
    t_same = null;
    if (!writes) begin
      t_same = one_line(writes, 8'h10, base + n * 64);
      env.master.issue(t_same);
    end
    t_new = one_line(writes, 8'hc3, base + (n + 1) * 64);
    env.master.issue(t_new);
    if (t_same != null) wait_accept(t_same, 3000);
    else wait_accept(ts[n-1], 3000);
    acc = 0;
    foreach (ts[i]) if (ts[i].addr_done) acc++;
    cfg.checks++;
    if (acc != n)
      cfg.error("test", $sformatf(
                {
                  "%s: %0d of %0d transactions of distinct IDs accepted with answers held, ",
                  "expected all (Ordering: ordering table of ids_tracked = %0d entries)"
                },
                ch,
                acc,
                n,
                n
                ));
    if (t_same != null) begin
      cfg.checks++;
      if (!t_same.addr_done)
        cfg.error("test", $sformatf(
                  {
                    "AR of ID %02h, already in the full read ordering table, not accepted ",
                    "(Ordering: only a new ID waits for a free entry)"
                  },
                  t_same.id
                  ));
    end
    // The new ID waits while the table is full
    env.wait_cycles(300);
    cfg.checks++;
    if (t_new.addr_done)
      cfg.error("test", $sformatf(
                {
                  "%s of new ID %02h accepted while the ordering table held %0d IDs (Ordering: ",
                  "a new ID that finds its table full waits)"
                },
                ch,
                t_new.id,
                n
                ));
    // Free one entry: the answers of the last ID of the batch
    env.bank.hold_la.delete((base >> 6) + n - 1);
    wait_accept(t_new, 3000);
    cfg.checks++;
    if (!t_new.addr_done)
      cfg.error("test", $sformatf(
                {
                  "%s of new ID %02h still waiting after ID %02h completed and freed its ",
                  "ordering table entry"
                },
                ch,
                t_new.id,
                ts[n-1].id
                ));
    cfg.checks++;
    foreach (ts[i]) begin
      if (i < n - 1 && ts[i].done()) begin
        cfg.error("test", $sformatf("%s completed while its line was held", ts[i].sprint()));
        break;
      end
    end
    env.bank.hold_la.delete();
    issue_and_wait();
  endtask

  virtual task run();
    env.master.max_rd_out = 64;
    env.master.max_wr_out = 64;
    env.bank.rd_delay_max = 5;
    env.bank.wr_delay_max = 5;
    run_channel(1'b0);
    run_channel(1'b1);
    run_channel(1'b0);
  endtask
endclass
