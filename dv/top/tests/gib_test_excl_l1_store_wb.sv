// gib_test_excl_l1_store_wb: a store that an L1 makes after an exclusive read of a port
//   without an L1 and writes back before the exclusive write fails the exclusive write (Snoop
//   filter and coherent ports chapter, the exclusives of ports that are not coherent; Atomics
//   and exclusives unit, Exclusive monitor, Disarm).
//
// Function: the steps of gib_test_excl_l1_store_base. Between the DMA port's exclusive read
//   and its exclusive write of X, L1 0 stores 8 bytes at the exclusive's address (ReadUnique;
//   X UniqueDirty) and evicts X (one WriteBack, B OKAY; X Invalid in L1 0). The WriteBack is
//   a write of port 0, which disarms the line (monitor model: write_seen): the exclusive
//   write is not armed, answers OKAY with none of its bytes written and sends no snoop; the
//   L1's store is read back.
// Latency, handshakes: one operation at a time.
class gib_test_excl_l1_store_wb extends gib_test_excl_l1_store_base;
  function new(gib_tb_env env_i);
    super.new(env_i, "excl_l1_store_wb");
    l1_stores   = 1'b1;
    exp_ci      = 0;
    exp_ci_data = 0;
  endfunction

  virtual task l1_between(longint x, longint a, string what);
    longint ru0;
    longint wb0;
    ru0 = n_tx(gib_ace_l1_op::TX_READ_UNIQUE);
    l1_store8(a, what);
    check(n_tx(gib_ace_l1_op::TX_READ_UNIQUE) - ru0 == 1, $sformatf(
          "%s: L1 0 sent %0d ReadUnique for its store, expected 1",
          what,
          n_tx(
              gib_ace_l1_op::TX_READ_UNIQUE
          ) - ru0
          ));
    expect_state(0, x, gib_ace_l1::L1_UD, {what, ": after the L1's store"});
    wb0 = n_tx(gib_ace_l1_op::TX_WRITE_BACK);
    // Returns once the WriteBack's B (checked OKAY by the L1 model) has arrived
    l1a.evict(x);
    check(n_tx(gib_ace_l1_op::TX_WRITE_BACK) - wb0 == 1 && !l1a.in_wb(x), $sformatf(
          "%s: L1 0 sent %0d WriteBack for its eviction (%s), expected 1, completed",
          what,
          n_tx(
              gib_ace_l1_op::TX_WRITE_BACK
          ) - wb0,
          l1a.in_wb(
              x
          ) ? "outstanding" : "completed"
          ));
    expect_state(0, x, gib_ace_l1::L1_I, {what, ": after the L1's WriteBack"});
    // A performed write of port 0: every entry of another port is disarmed, whatever the ID
    mon.write_seen(3'(0), 8'h00, line_of(x));
  endtask
endclass
