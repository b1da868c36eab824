// gib_test_excl_l1_store_dirty: a store that an L1 makes after an exclusive read of a port
//   without an L1, kept dirty in the L1, fails the exclusive write (Snoop filter and coherent
//   ports chapter, the exclusives of ports that are not coherent; Atomics and exclusives unit,
//   Exclusive monitor, Disarm).
//
// Function: the steps of gib_test_excl_l1_store_base. Between the DMA port's exclusive read
//   and its exclusive write of X, L1 0 stores 8 bytes at the exclusive's address (ReadUnique;
//   X UniqueDirty in L1 0). The exclusive write's own snoop (one CleanInvalid, with the dirty
//   data) brings the store into the cache by an update pass, which disarms the line (monitor
//   model: l1_dirty_update): BRESP OKAY, none of its bytes written, the L1's store read back.
// Latency, handshakes: one operation at a time.
class gib_test_excl_l1_store_dirty extends gib_test_excl_l1_store_base;
  function new(gib_tb_env env_i);
    super.new(env_i, "excl_l1_store_dirty");
    l1_stores   = 1'b1;
    exp_ci      = 1;
    exp_ci_data = 1;
  endfunction

  virtual task l1_between(longint x, longint a, string what);
    longint ru0;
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
    // The dirty data reaches the cache by the exclusive write's snoop, before the write looks
    // the monitor up again
    mon.l1_dirty_update(line_of(x));
  endtask
endclass
