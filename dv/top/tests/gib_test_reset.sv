// gib_test_reset: reset asserted in the middle of traffic, then traffic again.
//
// Function: random traffic on every port; after a random number of cycles, at the first cycle
//   with a fill and a writeback outstanding at the memory (within 3000 cycles), both resets are
//   asserted for 20 cycles (agents and the memory slave drop their in-flight bursts; memory
//   keeps its image). Lines dirty in the cache are lost, so the reference model checks that
//   every byte memory holds is a value some write left and then adopts the memory image. A
//   second round of random traffic and a read-back of every touched line check the cache
//   after reset. Done twice.
// Latency, handshakes: none beyond the agents'.
class gib_test_reset extends gib_test_base;
  function new(gib_tb_env env_i);
    super.new(env_i, "reset");
  endfunction

  virtual task run();
    int unsigned n;
    if (!$value$plusargs("bursts=%d", n)) n = 600;
    set_random_timing();
    build_conflict_lines(2);
    for (int unsigned round = 0; round < 2; round++) begin
      for (int unsigned i = 0; i < n; i++)
      foreach (env.masters[p]) env.masters[p].issue(rand_txn(p, 1'b1));
      env.cycles(300 + $urandom % 700);
      // then the first cycle (within 3000) with a fill and a writeback both outstanding at the
      // memory, so that the reset cuts them (test plan: reset during a fill and a writeback)
      for (int unsigned n = 0; n < 3000; n++) begin
        if (env.mem.rd_pend.size() != 0 && env.mem.aw_wq.size() + env.mem.b_pend.size() != 0) break;
        env.cycles(1);
      end
      begin
        int unsigned busy;
        busy = 0;
        foreach (env.masters[p])
        busy += env.masters[p].rd_outstanding + env.masters[p].wr_outstanding;
        gib_dv_log::info(name, $sformatf(
                         "round %0d: reset with %0d port bursts, %0d fills, %0d writebacks %s",
                         round,
                         busy,
                         env.mem.rd_pend.size(),
                         env.mem.aw_wq.size() + env.mem.b_pend.size(),
                         "outstanding"
                         ));
        check(busy > 0, "reset was meant to hit traffic in flight but every port was idle");
      end
      env.reset(20, 1'b1);
      foreach (env.masters[p]) check(env.masters[p].idle(), "port not cleared by reset");
    end
    random_traffic(n, 1'b1, "traffic after reset");
    env.readback("reset");
  endtask
endclass
