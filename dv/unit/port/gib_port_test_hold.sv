// gib_port_test_hold: pwr.hold stops acceptance; accepted transactions still complete.
//
// Function: with reads and writes in flight, pwr.hold is raised for 300 cycles while the master
//   keeps offering AR and AW: no address handshake may happen under hold (checked every cycle by
//   the environment), every transaction accepted before hold completes under hold (W beats
//   included), busy stays high while an address waits, and after hold falls the rest completes.
// Latency, handshakes: none (test sequencing).
class gib_port_test_hold extends gib_port_test;
  function new(gib_port_tb_env e);
    super.new(e);
    name = "hold";
  endfunction

  virtual task run();
    gib_port_tb_txn accepted_q[$];
    longint         base;
    base                  = 64'h0000_00BB_0000_0000;
    env.bank.rd_delay_max = 20;
    for (int round = 0; round < 3; round++) begin
      for (int i = 0; i < 24; i++) begin
        if (i % 2) env.master.issue(mk_write(8'(i), base + i * 128, 7, bus_size(), 1, 0));
        else env.master.issue(mk_read(8'(i), base + i * 128, 7, bus_size(), 1));
      end
      env.wait_cycles(10 + round * 7);
      env.hold = 1'b1;
      env.wait_cycles(2);
      accepted_q.delete();
      foreach (env.master.all[i])
      if (env.master.all[i].addr_done) accepted_q.push_back(env.master.all[i]);
      env.wait_cycles(300);
      foreach (accepted_q[i]) begin
        if (!accepted_q[i].done())
          cfg.error("test", $sformatf(
                    {
                      "%s accepted before hold did not complete under hold (Interfaces, ",
                      "gib_pwr_port_if: accepted transactions complete)"
                    },
                    accepted_q[i].sprint()
                    ));
      end
      if (env.n_hold_blocked == 0) cfg.error("test", "no address was offered under hold");
      env.hold = 1'b0;
      issue_and_wait();
    end
  endtask
endclass
