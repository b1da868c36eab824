// gib_test_excl_coh_read: an exclusive read of a port without an L1 returns a unique holder's
//   dirty data (Snoop filter and coherent ports chapter, introduction: the L1s are coherent
//   with the mapping-table engine and host DMA; Decisions at T3, COH_READ_ONCE).
//
// Function: SNP_CTRL.EN set for every coherent port, each driven by its L1 model. On a line Y
//   of every bank: the L1 of port 0 stores one byte at byte 0 of Y (ReadUnique; it holds Y
//   UniqueDirty); the first port without an L1 (the DMA port) sends an exclusive read of 8
//   bytes at byte 0 of Y: EXOKAY and the image's bytes, the L1's store over memory's bytes.
//   Then an exclusive write of those 8 bytes with the same ID, armed by the monitor model:
//   EXOKAY, and the L1's next load returns the written bytes. Y is special (kept away from
//   the reference model, checked against the test's image); the test ends with the L1s
//   flushed, a whole-cache clean, Y read back through the DMA port against the image and the
//   coherence checker's final compare.
// Latency, handshakes: one operation at a time.
class gib_test_excl_coh_read extends gib_test_excl_base;
  localparam logic [7:0] XID = 8'h63;

  function new(gib_tb_env env_i);
    super.new(env_i, "excl_coh_read");
  endfunction

  virtual task run();
    gib_ace_l1          l1a;
    longint             y;
    longint             rc0;
    logic        [63:0] d;
    logic        [ 7:0] v;
    bit                 ok;
    int unsigned        dp;
    longint             ys   [$];
    string              what;
    setup(4'hF);
    prefetch_off();
    l1a = env.l1[0];
    dp  = dma_port();
    for (int unsigned b = 0; b < env.cfg.num_banks; b++) begin
      y    = la(b, 28 + b, 'h3500 + b);
      what = $sformatf("bank %0d line %010h", b, y);
      check(spec_bank(y) == b, $sformatf("%s: not in bank %0d", what, b));
      add_special(y);
      ys.push_back(y);
      v = cur(y) ^ 8'h96;
      l1a.store(y, 1, 64'(v));
      img[y] = v;
      expect_state(0, y, gib_ace_l1::L1_UD, {what, ": after the L1's store"});
      rc0 = l1a.n_ac;
      excl_read8(dp, y, XID, $sformatf("%s: exclusive read of port %0d", what, dp), ok);
      if (!ok) return;
      gib_dv_log::info(name, $sformatf(
                       "%s: L1 0 received %0d snoops for the exclusive read, %s",
                       what,
                       l1a.n_ac - rc0,
                       $sformatf(
                           "state %s after it", st_name(l1a, y)
                       )
                       ));
      d = cur8(y) ^ 64'h0000_0000_0000_6900;
      excl_write8(dp, y, d, XID, $sformatf("%s: exclusive write of port %0d", what, dp), ok);
      if (!ok) return;
      l1a.load(y, 8, d);
      gib_dv_log::info(
          name, $sformatf(
          "%s: L1 0 load after the exclusive write %016h (%s %016h)", what, d, "image", cur8(y)));
      check(
          d == cur8(y), $sformatf(
          "%s: L1 0 load after the exclusive write returns %016h, expected %016h", what, d, cur8(y)
          ));
    end
    model_read(dp, la(0, 43, 'h3510), "ordinary line read");
    snoop_end();
    foreach (ys[i]) check_line_read(dp, ys[i], 8'h64, $sformatf("read-back of %010h", ys[i]));
  endtask
endclass
