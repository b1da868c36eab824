// gib_test_excl_l1_store_base: base class of the tests of an L1's store between an exclusive
//   read and the exclusive write of a port without an L1 (Snoop filter and coherent ports
//   chapter, the exclusives of ports that are not coherent; Atomics and exclusives unit,
//   Exclusive monitor, Disarm; interfaces chapter, Decision (monitor)).
//
// Function: SNP_CTRL.EN set for every coherent port, each driven by its L1 model. On a line X
//   of every bank: the case's step before the exclusive read (l1_before), an exclusive read of
//   8 bytes of X by the first port without an L1 (the DMA port; EXOKAY, the image's bytes),
//   the case's L1 step (l1_between, which tells the monitor model and the image what the L1
//   did), an exclusive write there of bytes that differ from both the image's and memory's in
//   every byte: BRESP by the monitor model (OKAY, nothing written, once the L1 stored; EXOKAY
//   and the image takes the bytes otherwise), the snoops L1 0 then received (CleanInvalid,
//   with dirty data or not, per the case), L1 0 Invalid, a plain 8-byte read and a whole-line
//   read of X through the DMA port and a load of L1 0 against the image. X is special (kept
//   away from the reference model); the test ends with the L1s flushed, a whole-cache clean,
//   X read back against the image and the coherence checker's final compare.
// Latency, handshakes: one operation at a time.
class gib_test_excl_l1_store_base extends gib_test_excl_base;
  localparam logic [7:0] XID = 8'h65;
  localparam logic [63:0] STORE_MASK = 64'h1122_3344_5566_7788;
  localparam logic [63:0] EXCL_MASK = 64'h5A5A_A5A5_3C3C_C3C3;

  gib_ace_l1   l1a;
  int unsigned dp;
  // The case: whether L1 0 stores to X between the exclusive read and the exclusive write,
  // and the CleanInvalid snoops (with dirty data) the exclusive write sends to L1 0
  bit          l1_stores;
  int unsigned exp_ci;
  int unsigned exp_ci_data;

  function new(gib_tb_env env_i, string name_i);
    super.new(env_i, name_i);
    l1_stores   = 1'b1;
    exp_ci      = 1;
    exp_ci_data = 1;
  endfunction

  function longint n_tx(gib_ace_l1_op::tx_e k);
    return l1a.n_tx[int'(k)];
  endfunction

  // L1 0 stores 8 bytes at a that differ from the image's in every byte; the image takes them
  task l1_store8(longint a, string what);
    logic [63:0] v;
    v = cur8(a) ^ STORE_MASK;
    l1a.store(a, 8, v);
    set8(a, v);
    gib_dv_log::info(name, $sformatf("%s: L1 0 stores %016h at %010h", what, v, a));
  endtask

  // The case's step before the exclusive read
  virtual task l1_before(longint x, longint a, string what);
  endtask

  // The case's step between the exclusive read and the exclusive write
  virtual task l1_between(longint x, longint a, string what);
  endtask

  virtual task run();
    longint        x;
    longint        a;
    longint        ci0;
    longint        rc0;
    longint        cd0;
    logic   [63:0] d;
    logic   [63:0] nd;
    logic   [63:0] mem8;
    logic   [ 1:0] r;
    bit            ok;
    longint        xs   [$];
    string         what;
    setup(4'hF);
    prefetch_off();
    l1a = env.l1[0];
    dp  = dma_port();
    for (int unsigned b = 0; b < env.cfg.num_banks; b++) begin
      x    = la(b, 36 + b, 'h3700 + b);
      a    = x + 16;
      what = $sformatf("bank %0d line %010h", b, x);
      check(spec_bank(x) == b, $sformatf("%s: not in bank %0d", what, b));
      add_special(x);
      xs.push_back(x);
      for (int unsigned k = 0; k < 8; k++)
      mem8[k*8+:8] = gib_dv_agents_pkg::gib_axi_mem_slave::init_byte(a + k);
      l1_before(x, a, what);
      excl_read8(dp, a, XID, $sformatf("%s: exclusive read of port %0d", what, dp), ok);
      if (!ok) return;
      l1_between(x, a, what);
      // The case's premise, from the monitor model: a store of the L1 disarmed the pair
      check(mon.armed(3'(dp), XID, line_of(a)) == !l1_stores, $sformatf(
            "%s: monitor model: pair %s before the exclusive write, the case expects %s",
            what,
            mon.armed(
                3'(dp), XID, line_of(a)
            ) ? "armed" : "not armed",
            l1_stores ? "not armed" : "armed"
            ));
      nd = cur8(a) ^ EXCL_MASK;
      for (int unsigned k = 0; k < 8; k++)
      check(nd[k*8+:8] != cur(a + k) && nd[k*8+:8] != mem8[k*8+:8], $sformatf(
            "%s: byte %0d of the exclusive write's data equals the image's or memory's", what, k));
      ci0 = l1a.n_snoop[1];
      rc0 = l1a.n_snoop[0];
      cd0 = l1a.n_snoop_data;
      excl_write8(dp, a, nd, XID, $sformatf("%s: exclusive write of port %0d", what, dp), ok);
      if (!ok) return;
      gib_dv_log::info(name, $sformatf(
                       "%s: L1 0 state %s, %0d CleanInvalid (%0d with data), %0d ReadClean %s",
                       what,
                       st_name(
                           l1a, x
                       ),
                       l1a.n_snoop[1] - ci0,
                       l1a.n_snoop_data - cd0,
                       l1a.n_snoop[0] - rc0,
                       "snoops since the exclusive write"
                       ));
      check(
          l1a.n_snoop[1] - ci0 == exp_ci && l1a.n_snoop_data - cd0 == exp_ci_data &&
                l1a.n_snoop[0] == rc0,
          $sformatf(
          "%s: L1 0 received %0d CleanInvalid (%0d with data), %0d ReadClean, expected %0d (%0d)",
          what,
          l1a.n_snoop[1] - ci0,
          l1a.n_snoop_data - cd0,
          l1a.n_snoop[0] - rc0,
          exp_ci,
          exp_ci_data
          ));
      expect_state(0, x, gib_ace_l1::L1_I, {what, ": after the exclusive write"});
      read8(dp, a, 8'h66, 1'b0, d, r, ok, {what, ": plain read after the exclusive write"});
      if (!ok) return;
      gib_dv_log::info(name, $sformatf(
                       "%s: plain read after the exclusive write %016h (image %016h, %s %016h)",
                       what,
                       d,
                       cur8(
                           a
                       ),
                       "exclusive write's data",
                       nd
                       ));
      check(r == OKAY && d == cur8(a), $sformatf(
            "%s: plain read after the exclusive write: RRESP %0d, %016h, expected OKAY, %016h",
            what,
            r,
            d,
            cur8(
                a
            )
            ));
      check_line_read(dp, x, 8'h67, {what, ": line read after the exclusive write"});
      l1a.load(a, 8, d);
      check(
          d == cur8(a), $sformatf(
          "%s: L1 0 load after the exclusive write returns %016h, expected %016h", what, d, cur8(a)
          ));
    end
    model_read(dp, la(0, 44, 'h3710), "ordinary line read");
    snoop_end();
    foreach (xs[i]) check_line_read(dp, xs[i], 8'h68, $sformatf("read-back of %010h", xs[i]));
  endtask
endclass
