// gib_port_test_ooo: transactions of different IDs completing out of order.
//
// Function: an older read (and write) of one ID whose line is held by the bank stand-in, and a
//   younger one of another ID that is answered: the younger must complete (its R burst, its B)
//   while the older is still held, since only same-ID order binds the port (Ordering: per-ID
//   order at the ports), then the older completes. Repeated over several ID pairs, with a
//   multi-line older burst whose later line returns first.
// Latency, handshakes: none (test sequencing).
class gib_port_test_ooo extends gib_port_test;
  function new(gib_port_tb_env e);
    super.new(e);
    name = "ooo";
  endfunction

  task pair(bit writes, logic [7:0] id_old, logic [7:0] id_new, longint a_old, longint a_new,
            int unsigned len_old);
    gib_port_tb_txn t_old;
    gib_port_tb_txn t_new;
    longint         n;
    if (writes) begin
      t_old = mk_write(id_old, a_old, len_old, bus_size(), 1, 1);
      t_new = mk_write(id_new, a_new, 0, bus_size(), 1, 1);
    end else begin
      t_old = mk_read(id_old, a_old, len_old, bus_size(), 1);
      t_new = mk_read(id_new, a_new, 0, bus_size(), 1);
    end
    env.bank.hold_la[a_old>>6] = 1'b1;
    env.master.issue(t_old);
    env.master.issue(t_new);
    n = 0;
    while (!t_new.done() && n < 5000) begin
      @(posedge env.vif.clk);
      n++;
    end
    if (!t_new.done())
      cfg.error("test", $sformatf(
                {
                  "%s of ID %02h did not complete while the older %s of ID %02h was held ",
                  "(Ordering: per-ID order at the ports)"
                },
                writes ? "write" : "read",
                id_new,
                writes ? "write" : "read",
                id_old
                ));
    else if (t_old.done()) cfg.error("test", "older transaction completed while its line was held");
    env.bank.hold_la.delete();
    issue_and_wait();
  endtask

  virtual task run();
    longint base;
    base                  = 64'h0000_0066_0000_0000;
    env.bank.rd_delay_max = 5;
    env.bank.wr_delay_max = 5;
    for (int i = 0; i < 4; i++) begin
      pair(1'b0, 8'(i), 8'(i + 100), base + i * 4096, base + i * 4096 + 2048,
           (i % 2) ? 64 / cfg.bus_bytes * 2 - 1 : 0);
      pair(1'b1, 8'(i), 8'(i + 100), base + 64'h10_0000 + i * 4096,
           base + 64'h10_0000 + i * 4096 + 2048, (i % 2) ? 64 / cfg.bus_bytes * 2 - 1 : 0);
    end
  endtask
endclass
