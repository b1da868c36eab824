// gib_test_excl_coh_write: an exclusive write of a port without an L1 invalidates the L1
//   copies (Snoop filter and coherent ports chapter, introduction: the L1s are coherent with
//   the mapping-table engine and host DMA; Decisions at T3, COH_WRITE_UNIQUE).
//
// Function: SNP_CTRL.EN set for every coherent port, each driven by its L1 model. On a line X
//   of every bank: the L1 of port 0 loads 8 bytes of X (ReadShared; it holds X SharedClean);
//   the first port without an L1 (the DMA port) sends an exclusive read of those 8 bytes
//   (EXOKAY, the image's bytes) and an exclusive write of new bytes there (EXOKAY by the
//   monitor model, the image takes them). Then the L1 of port 0 must hold X no more
//   (Invalid; it received a CleanInvalid) and its next load of the bytes must return the new
//   ones. X is special (kept away from the reference model, checked against the test's
//   image); the test ends with the L1s flushed, a whole-cache clean, X read back through the
//   DMA port against the image and the coherence checker's final compare.
// Latency, handshakes: one operation at a time.
class gib_test_excl_coh_write extends gib_test_excl_base;
  localparam logic [7:0] XID = 8'h61;

  function new(gib_tb_env env_i);
    super.new(env_i, "excl_coh_write");
  endfunction

  virtual task run();
    gib_ace_l1          l1a;
    longint             x;
    longint             a;
    longint             ci0;
    logic        [63:0] d;
    logic        [63:0] nd;
    bit                 ok;
    int unsigned        dp;
    longint             xs   [$];
    string              what;
    setup(4'hF);
    prefetch_off();
    l1a = env.l1[0];
    dp  = dma_port();
    for (int unsigned b = 0; b < env.cfg.num_banks; b++) begin
      x    = la(b, 24 + b, 'h3400 + b);
      a    = x + 24;
      what = $sformatf("bank %0d line %010h", b, x);
      check(spec_bank(x) == b, $sformatf("%s: not in bank %0d", what, b));
      add_special(x);
      xs.push_back(x);
      l1a.load(a, 8, d);
      check(d == cur8(a), $sformatf("%s: L1 0 load %016h, expected %016h", what, d, cur8(a)));
      expect_state(0, x, gib_ace_l1::L1_SC, {what, ": after the L1's ReadShared"});
      excl_read8(dp, a, XID, $sformatf("%s: exclusive read of port %0d", what, dp), ok);
      if (!ok) return;
      ci0 = l1a.n_snoop[1];
      nd  = cur8(a) ^ 64'h5A5A_A5A5_3C3C_C3C3;
      excl_write8(dp, a, nd, XID, $sformatf("%s: exclusive write of port %0d", what, dp), ok);
      if (!ok) return;
      gib_dv_log::info(name, $sformatf(
                       "%s: L1 0 state %s, %0d CleanInvalid snoops since the %s",
                       what,
                       st_name(
                           l1a, x
                       ),
                       l1a.n_snoop[1] - ci0,
                       "exclusive write"
                       ));
      expect_state(0, x, gib_ace_l1::L1_I, {what, ": after the exclusive write"});
      check(l1a.n_snoop[1] - ci0 == 1, $sformatf(
            "%s: L1 0 received %0d CleanInvalid snoops for the exclusive write, expected 1",
            what,
            l1a.n_snoop[1] - ci0
            ));
      l1a.load(a, 8, d);
      gib_dv_log::info(
          name, $sformatf(
          "%s: L1 0 load after the exclusive write %016h (%s %016h)", what, d, "image", cur8(a)));
      check(d == cur8(a), $sformatf(
            "%s: L1 0 load after the exclusive write returns %016h, expected the new %016h",
            what,
            d,
            cur8(
                a
            )
            ));
    end
    model_read(dp, la(0, 42, 'h3410), "ordinary line read");
    snoop_end();
    foreach (xs[i]) check_line_read(dp, xs[i], 8'h62, $sformatf("read-back of %010h", xs[i]));
  endtask
endclass
