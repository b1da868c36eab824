// gib_test_excl_l1_store_clean: an L1 that takes the line unique after an exclusive read of
//   a port without an L1 but does not store leaves the exclusive write armed (Snoop filter
//   and coherent ports chapter, the exclusives of ports that are not coherent; Atomics and
//   exclusives unit, Exclusive monitor, Disarm: reads do not disarm).
//
// Function: the steps of gib_test_excl_l1_store_base. Between the DMA port's exclusive read
//   and its exclusive write of X, L1 0 loads the 8 bytes with a ReadUnique (load_unique; X
//   UniqueClean, the image's bytes) and stores nothing. The exclusive write's snoop (one
//   CleanInvalid, no data) finds no dirty data, so nothing disarms the pair (monitor model:
//   armed): BRESP EXOKAY, the bytes written and read back, L1 0 Invalid.
// Latency, handshakes: one operation at a time.
class gib_test_excl_l1_store_clean extends gib_test_excl_l1_store_base;
  function new(gib_tb_env env_i);
    super.new(env_i, "excl_l1_store_clean");
    l1_stores   = 1'b0;
    exp_ci      = 1;
    exp_ci_data = 0;
  endfunction

  virtual task l1_between(longint x, longint a, string what);
    longint        ru0;
    logic   [63:0] d;
    ru0 = n_tx(gib_ace_l1_op::TX_READ_UNIQUE);
    l1a.load_unique(a, 8, d);
    check(d == cur8(a), $sformatf("%s: L1 0 unique load %016h, expected %016h", what, d, cur8(a)));
    check(n_tx(gib_ace_l1_op::TX_READ_UNIQUE) - ru0 == 1, $sformatf(
          "%s: L1 0 sent %0d ReadUnique for its unique load, expected 1",
          what,
          n_tx(
              gib_ace_l1_op::TX_READ_UNIQUE
          ) - ru0
          ));
    expect_state(0, x, gib_ace_l1::L1_UC, {what, ": after the L1's unique load"});
  endtask
endclass
