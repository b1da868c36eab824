// gib_test_excl_l1_store_upgrade: a store that an L1 holding the line SharedClean makes with a
//   CleanUnique after an exclusive read of a port without an L1 fails the exclusive write
//   (Snoop filter and coherent ports chapter, the exclusives of ports that are not coherent;
//   Atomics and exclusives unit, Exclusive monitor, Disarm).
//
// Function: the steps of gib_test_excl_l1_store_base. Before the DMA port's exclusive read of
//   X, L1 0 loads the 8 bytes (ReadShared; X SharedClean, still after the exclusive read);
//   between the exclusive read and the exclusive write it stores 8 bytes there (CleanUnique,
//   no ReadUnique; X UniqueDirty). The exclusive write's own snoop (one CleanInvalid, with
//   the dirty data) brings the store in by an update pass, which disarms the line (monitor
//   model: l1_dirty_update): BRESP OKAY, none of its bytes written, the L1's store read back.
// Latency, handshakes: one operation at a time.
class gib_test_excl_l1_store_upgrade extends gib_test_excl_l1_store_base;
  function new(gib_tb_env env_i);
    super.new(env_i, "excl_l1_store_upgrade");
    l1_stores   = 1'b1;
    exp_ci      = 1;
    exp_ci_data = 1;
  endfunction

  virtual task l1_before(longint x, longint a, string what);
    logic [63:0] d;
    l1a.load(a, 8, d);
    check(d == cur8(a), $sformatf("%s: L1 0 load %016h, expected %016h", what, d, cur8(a)));
    expect_state(0, x, gib_ace_l1::L1_SC, {what, ": after the L1's ReadShared"});
  endtask

  virtual task l1_between(longint x, longint a, string what);
    longint cu0;
    longint ru0;
    expect_state(0, x, gib_ace_l1::L1_SC, {what, ": after the exclusive read"});
    cu0 = n_tx(gib_ace_l1_op::TX_CLEAN_UNIQUE);
    ru0 = n_tx(gib_ace_l1_op::TX_READ_UNIQUE);
    l1_store8(a, what);
    check(n_tx(gib_ace_l1_op::TX_CLEAN_UNIQUE) - cu0 == 1 && n_tx(gib_ace_l1_op::TX_READ_UNIQUE
          ) == ru0, $sformatf(
          "%s: L1 0 sent %0d CleanUnique and %0d ReadUnique for its store, expected 1 and 0",
          what,
          n_tx(
              gib_ace_l1_op::TX_CLEAN_UNIQUE
          ) - cu0,
          n_tx(
              gib_ace_l1_op::TX_READ_UNIQUE
          ) - ru0
          ));
    expect_state(0, x, gib_ace_l1::L1_UD, {what, ": after the L1's store"});
    // The dirty data reaches the cache by the exclusive write's snoop, before the write looks
    // the monitor up again
    mon.l1_dirty_update(line_of(x));
  endtask
endclass
