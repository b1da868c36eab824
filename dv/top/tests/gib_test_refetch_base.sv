// gib_test_refetch_base: base class of the tests of a refetch of a line an L1 reads or holds
//   (Errors chapter, Error table: uncorrectable, clean line; Snoop filter and coherent ports
//   chapter: Directory, "the filter is inclusive"; Decisions at T3).
//
// Function: adds to the tracking read test base: a line of a chosen bank and set whose line
//   address falls in a chosen set of the L1 models; the line's memory data (the memory
//   model's initial image, for lines no test wrote) merged with the test's own writes, checked
//   against the reference model's single candidate per byte; an uncorrectable word (two data
//   bits of one 72-bit word) injected into the cache's copy through the error injector, which
//   only takes a valid, clean way: every way of the line's set is offered the error and
//   exactly one (the line's, the only valid way of a set the test keeps to that line) must
//   take it; the uncorrectable log and counter cleared and checked against the injection;
//   L1 operations and DMA line reads waited for with a bound; a DMA read of an ordinary line
//   against memory's bytes (and the scoreboard's model); snoop counts per L1 since a
//   snapshot; every compare printed with its values ("ok:" or "FAILED:").
// Latency, handshakes: one operation at a time; ANSWER_LIMIT is the bound of a read that
//   meets the uncorrectable word (reason at the constant).
class gib_test_refetch_base extends gib_test_track_base;
  // A read that meets an uncorrectable word of a clean line is invalidated, missed and fetched
  // again (Errors chapter), behind at most one back-invalidation snoop: hit pipeline about 10
  // cycles, the refetch's pass through the scrub queue and T1 to T4 about 10, the L1 models'
  // snoop answer at most 20 cycles after AC (plus AC backpressure) and the update pass, memory
  // 20 to 60 cycles and 8 beats, the fill and the replayed hit another 10 to 20, the R beats at
  // most 8 with 90% RREADY: under 300 cycles. 2,000 leaves a factor of six and stays below the
  // snoop timeout at reset (4,096 cycles), so an answer that only a timeout gives fails too.
  localparam int unsigned ANSWER_LIMIT = 2000;
  localparam int unsigned OP_LIMIT = 20000;  // operations that meet no injected error
  localparam int unsigned UE_WORD = 2;  // the injected word: bytes 16 to 23 of the line
  localparam int unsigned UE_BIT0 = 3;  // data bits of that word flipped
  localparam int unsigned UE_BIT1 = 41;
  localparam int unsigned WR_OFF = 40;  // bytes [40, 48) written by the DMA port

  bit     stuck[int unsigned];  // L1s left with an operation not done
  longint snap_ci[int unsigned];  // CleanInvalid snoops per L1 at the last snapshot
  longint snap_rc[int unsigned];  // ReadClean snoops per L1 at the last snapshot
  longint coh_fail_mark;

  function new(gib_tb_env env_i, string name_i);
    super.new(env_i, name_i);
    coh_fail_mark = 0;
  endfunction

  // "w" or "not w" (a string, as a conditional of two literals would pad the shorter one)
  function string done_str(bit ok, string w);
    string r;
    r = w;
    if (!ok) r = {"not ", w};
    return r;
  endfunction

  // A compare that is printed whether it holds or not (the log prints only the first errors)
  function void expect_true(bit cond, string msg);
    string v;
    check(cond, msg);
    v = "ok: ";
    if (!cond) v = "FAILED: ";
    gib_dv_log::info(name, {v, msg});
  endfunction

  // A line (byte address) of bank b whose line address is in set l1s of the L1 models, in set
  // s or the first set after it that has one (s returns the set); tag0: the first tag tried.
  // In the smallest configuration the bank and set fix the L1 set; distinct L1 sets therefore
  // also keep the lines of a test in distinct sets of the cache
  function longint pick_line(int unsigned b, inout int unsigned s, input longint tag0,
                             input int unsigned l1s);
    longint a;
    for (int unsigned k = 0; k < 32; k++) begin
      for (longint t = tag0; t < tag0 + 8; t++) begin
        a = la(b, (s + k) % env.cfg.sets_per_bank, t);
        if (int'((a >> 6) % gib_ace_l1::SETS) == l1s) begin
          s = (s + k) % env.cfg.sets_per_bank;
          return a;
        end
      end
    end
    check(0, $sformatf("no line of bank %0d from set %0d in L1 set %0d", b, s, l1s));
    return la(b, s, tag0);
  endfunction

  // The line's data in memory before any write of the test (the memory model's image)
  function logic [511:0] mem_line(longint a);
    logic [511:0] d;
    for (int unsigned i = 0; i < 64; i++)
    d[8*i+:8] = gib_dv_agents_pkg::gib_axi_mem_slave::init_byte((a & ~longint'(63)) + i);
    return d;
  endfunction

  // Bytes [a, a + 8) of the memory model's image
  function logic [63:0] mem8(longint a);
    logic [63:0] r;
    for (int unsigned k = 0; k < 8; k++) r[8*k+:8] = env.mem.peek(a + k);
    return r;
  endfunction

  // The test's expected line against the reference model's one candidate per byte
  function void model_agrees(longint a, logic [511:0] exp, string what);
    int unsigned nbad;
    int          m;
    nbad = 0;
    for (int unsigned i = 0; i < 64; i++) begin
      m = env.model.expected_byte((a & ~longint'(63)) + i);
      if (m != int'(exp[8*i+:8])) nbad++;
    end
    expect_true(nbad == 0, $sformatf(
                "%s: the test's image of line %010h and the reference model differ in %0d bytes",
                what,
                a,
                nbad
                ));
  endfunction

  // Bytewise line compare, printed
  function void line_is(logic [511:0] got, logic [511:0] exp, string what);
    int unsigned nbad;
    string       s;
    nbad = 0;
    s    = "";
    for (int unsigned i = 0; i < 64; i++) begin
      if (got[8*i+:8] !== exp[8*i+:8]) begin
        if (nbad < 3)
          s = {s, $sformatf(" byte %0d %02h (expected %02h)", i, got[8*i+:8], exp[8*i+:8])};
        nbad++;
      end
    end
    expect_true(nbad == 0, $sformatf(
                {
                  "%s: bytes [0, 8) %016h, [16, 24) %016h, [40, 48) %016h (expected %016h, ",
                  "%016h, %016h); %0d bytes differ%s"
                },
                what,
                bytes8(
                    got, 0
                ),
                bytes8(
                    got, 16
                ),
                bytes8(
                    got, WR_OFF
                ),
                bytes8(
                    exp, 0
                ),
                bytes8(
                    exp, 16
                ),
                bytes8(
                    exp, WR_OFF
                ),
                nbad,
                s
                ));
  endfunction

  // ---- error injection and the uncorrectable log -----------------------------------------
  // Two data bits of word UE_WORD of the cache's copy of line a (bank b, set s); way: the way
  // that took it. Every way of the set is offered the error; only a valid, clean way takes it,
  // and the test keeps every other way of the set invalid, so exactly one must. skip (if >= 0)
  // is a way left out: one that already holds another line's injected word of the set
  task inject_ue(longint a, int unsigned b, int unsigned s, string what, output int unsigned way,
                 output bit ok, input int skip = -1);
    int unsigned n;
    int unsigned b0;
    int unsigned b1;
    n   = 0;
    way = 0;
    b0  = UE_WORD * gib_pkg::ECC_WORD_BITS + UE_BIT0;
    b1  = UE_WORD * gib_pkg::ECC_WORD_BITS + UE_BIT1;
    for (int unsigned w = 0; w < env.cfg.num_ways; w++) begin
      if (int'(w) == skip) continue;
      gib_tb_err_inj::post(b, s, w, gib_tb_err_inj::DATA2, b0, b1);
      while (gib_tb_err_inj::req) @(posedge env.ctrl.clk);
      if (gib_tb_err_inj::result == gib_tb_err_inj::APPLIED) begin
        n++;
        way = w;
      end
    end
    ok = (n == 1);
    expect_true(ok, $sformatf(
                {
                  "%s: uncorrectable word %0d (codeword bits %0d, %0d) injected into line %010h ",
                  "%s %0d"
                },
                what,
                UE_WORD,
                b0,
                b1,
                a,
                "(bank, set) taken by ways: 1 expected, got",
                n
                ));
    if (ok)
      gib_dv_log::info(name, $sformatf("%s: injected into bank %0d set %0d way %0d", what, b, s, way
                       ));
  endtask

  task ue_log_clear(string what);
    wr_ok(R_ERR_CLEAR, (32'd1 << K_ECC_UNCORR) | (32'd1 << (8 + K_ECC_UNCORR)), what);
  endtask

  function logic [31:0] ue_info_exp(int unsigned b, int unsigned way);
    logic [31:0] v;
    v       = '0;
    v[1:0]  = 2'(b);
    v[7:4]  = 4'(way);
    v[10:8] = 3'(UE_WORD);
    v[31]   = 1'b1;
    return v;
  endfunction

  // The uncorrectable log holds the injected word of line a (bank b, way way), counted
  task ue_logged(longint a, int unsigned b, int unsigned way, string what);
    logic [31:0] info;
    logic [31:0] lo;
    logic [31:0] hi;
    logic [31:0] cnt;
    logic [31:0] exp;
    reg_rd(err_reg(K_ECC_UNCORR, 0), info);
    reg_rd(err_reg(K_ECC_UNCORR, 1), lo);
    reg_rd(err_reg(K_ECC_UNCORR, 2), hi);
    reg_rd(err_reg(K_ECC_UNCORR, 3), cnt);
    exp = ue_info_exp(b, way);
    expect_true((info & 32'h8000_07F3) == exp && info[23:16] != 0, $sformatf(
                {
                  "%s: uncorrectable log ERR_INFO %08h, expected VALID, bank %0d, way %0d, ",
                  "word %0d %s"
                },
                what,
                info,
                b,
                way,
                UE_WORD,
                "and a non-zero syndrome"
                ));
    expect_true(lo == {a[31:6], 6'd0} && hi == {24'd0, a[39:32]}, $sformatf(
                "%s: uncorrectable log address %08h_%08h, expected line %010h", what, hi, lo, a));
    expect_true(cnt >= 1, $sformatf(
                "%s: ERR_COUNT of the uncorrectable kind %0d after the clear, at least 1 expected",
                what,
                cnt
                ));
  endtask

  // ---- snoop counts per L1 and the coherence checker ----------------------------------------
  function void snap();
    for (int unsigned p = 0; p < nc; p++) begin
      snap_ci[p] = env.l1[p].n_snoop[1];
      snap_rc[p] = env.l1[p].n_snoop[0];
    end
  endfunction

  function longint ci_since(int unsigned p);
    return env.l1[p].n_snoop[1] - snap_ci[p];
  endfunction

  function longint rc_since(int unsigned p);
    return env.l1[p].n_snoop[0] - snap_rc[p];
  endfunction

  function void coh_mark();
    coh_fail_mark = (env.coh == null) ? 0 : env.coh.fails;
  endfunction

  // The coherence checker (golden image of every L1 load and other port's read, inclusion and
  // unique checks every cycle) found nothing since the mark
  function void coh_clean(string what);
    longint n;
    n = (env.coh == null) ? -1 : env.coh.fails - coh_fail_mark;
    expect_true(n == 0, $sformatf(
                {
                  "%s: the coherence checker reported %0d failures (stale copies, lines held ",
                  "by an %s"
                },
                what,
                n,
                "L1 and not valid or not marked in the directory)"
                ));
  endfunction

  // ---- bounded operations ---------------------------------------------------------------
  // An L1 operation, waited for at most n cycles; an L1 left with it outstanding is stuck
  task l1_bounded(int unsigned p, gib_ace_l1_op::op_e k, longint a, int unsigned nb, logic [63:0] d,
                  int unsigned n, string what, output gib_ace_l1_op o, output bit ok);
    longint t0;
    t0 = env.l1[p].cyc;
    l1_op(p, k, a, nb, d, n, o, ok);
    expect_true(ok, $sformatf(
                "%s: L1 %0d's %s of %010h %s %0d cycles (limit %0d)",
                what,
                p,
                k.name(),
                a,
                done_str(
                    ok, "done after"
                ),
                env.l1[p].cyc - t0,
                n
                ));
    if (!ok) begin
      stuck[p] = 1'b1;
      gib_dv_log::info(name, env.l1[p].state());
    end
  endtask

  // Every L1 of the list is free to run a case; a case that cannot run fails
  function bit l1s_free(int unsigned ps[$], string what);
    foreach (ps[i]) begin
      if (ps[i] >= nc) begin
        expect_true(0, $sformatf(
                    "%s: not run, L1 %0d does not exist (%0d coherent ports)", what, ps[i], nc));
        return 1'b0;
      end
      if (stuck.exists(ps[i])) begin
        expect_true(0, $sformatf(
                    "%s: not run, L1 %0d still has an operation of an earlier case", what, ps[i]));
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // A whole-line read of the DMA port waited for at most n cycles: the line, each word's
  // RRESP, the cycles from issue to the last beat
  task dma_read_bounded(longint a, int unsigned n, output logic [511:0] d,
                        output logic [1:0] wresp[8], output longint lat, output bit ok,
                        input string what);
    gib_dv_agents_pkg::gib_axi_txn t;
    int unsigned                   bw;
    bw = env.cfg.port_data_w / 8;
    t  = env.seq.line(1'b0, a, 8'h5B);
    env.masters[dma_port()].issue(t);
    lat = 0;
    while (t.t_done < 0 && lat < n) begin
      env.cycles(1);
      lat++;
    end
    ok = (t.t_done >= 0);
    expect_true(ok, $sformatf(
                "%s: DMA read of %010h %s %0d cycles (limit %0d)",
                what,
                a,
                done_str(
                    ok, "answered after"
                ),
                lat,
                n
                ));
    d = '0;
    for (int unsigned w = 0; w < 8; w++) wresp[w] = 2'b11;
    if (!ok) return;
    for (int unsigned i = 0; i < t.beats() && i < t.rdata.size(); i++) begin
      for (int unsigned j = 0; j < bw; j++) d[8*(i*bw+j)+:8] = t.rdata[i][8*j+:8];
      for (int unsigned j = 0; j < bw; j += 8) wresp[(i*bw+j)/8] = t.rresp[i];
    end
  endtask

  function void all_okay(logic [1:0] wresp[8], string what);
    int unsigned nbad;
    nbad = 0;
    foreach (wresp[i]) if (wresp[i] != RESP_OKAY) nbad++;
    expect_true(nbad == 0, $sformatf(
                "%s: %0d of 8 words answered other than OKAY (%0d %0d %0d %0d %0d %0d %0d %0d)",
                what,
                nbad,
                wresp[0],
                wresp[1],
                wresp[2],
                wresp[3],
                wresp[4],
                wresp[5],
                wresp[6],
                wresp[7]
                ));
  endfunction

  // A DMA read of an ordinary line (not special): the scoreboard checks its beats against the
  // reference model, and the test against memory's bytes
  task plain_read(string what);
    longint         a;
    longint         lat;
    logic   [511:0] got;
    logic   [  1:0] r   [8];
    bit             ok;
    a = la(1 % env.cfg.num_banks, 9, 'h2240);
    dma_read_bounded(a, OP_LIMIT, got, r, lat, ok, {what, ": DMA read of an ordinary line"});
    if (!ok) return;
    all_okay(r, {what, ": DMA read of an ordinary line"});
    line_is(got, mem_line(a), {what, ": DMA read of an ordinary line against memory's bytes"});
  endtask

  // The R beats of L1 p's last read: all OKAY, as many as the burst has
  function void l1_read_okay(int unsigned p, gib_ace_l1_op::tx_e k, longint a, string what);
    gib_ace_l1_op rt;
    int unsigned  nbad;
    rt = env.l1[p].last_read;
    expect_true(rt != null && rt.tx == k && rt.line == (a >> 6), $sformatf(
                "%s: L1 %0d's last read is its %s of %010h", what, p, gib_ace_l1_op::tx_name(k), a
                ));
    if (rt == null) return;
    nbad = 0;
    for (int unsigned i = 0; i < rt.beats(); i++) if (rt.rresp[i][1:0] != RESP_OKAY) nbad++;
    expect_true(rt.beats_done == rt.beats() && nbad == 0, $sformatf(
                "%s: %0d R beats of %0d taken, %0d not OKAY", what, rt.beats_done, rt.beats(), nbad
                ));
  endfunction

  // The DMA port writes 8 bytes v at a + WR_OFF; B OKAY expected
  task dma_write_off(longint a, logic [63:0] v, string what);
    gib_dv_agents_pkg::gib_axi_txn t;
    dma_write8(a + WR_OFF, v, {what, ": DMA write"}, t);
    expect_true(t.bresp == RESP_OKAY, $sformatf(
                "%s: DMA write of %016h at %010h: BRESP %0d", what, v, a + WR_OFF, t.bresp));
  endtask

  // ---- a refetch of a held line -------------------------------------------------------------
  // A line of bank b in L1 set l1s (pick_line from set s0 and tag0), the only line of its set,
  // is loaded whole by every L1 of hs (SharedClean); L1 drop (if >= 0, one of hs) then drops
  // it silently (its holder bit stays, the directory being conservative); two data bits of one
  // word of the cache's copy are flipped; the line is read by req: the DMA port (ReadOnce,
  // req < 0) or L1 req (ReadShared).
  // Checks: the read answered within ANSWER_LIMIT cycles, OKAY, with the memory data, the line
  // read from memory again, the uncorrectable log; then a DMA write of 8 bytes: by its B every
  // L1 of hs and req is Invalid, each L1 of hs other than req received exactly one
  // CleanInvalid since the read began, L1 req exactly one since its read was answered, no L1
  // a ReadClean and no other L1 anything; each of them reloads the written bytes over the
  // memory data, and so does a DMA read. Printed only: SNP_SENT and SNP_BACKINV over the case.
  task held_case(string what, int unsigned b, int unsigned s0, longint tag0, int unsigned l1s,
                 int unsigned hs[$], int drop, int req);
    int unsigned          way;
    int unsigned          r0;
    int unsigned          ps     [     $];
    bit                   inv    [int unsigned];
    longint               lat;
    longint               c0     [SC_NUM];
    longint               ci_req;
    longint               e_ci;
    logic         [511:0] exp;
    logic         [511:0] got;
    logic         [  1:0] r      [     8];
    logic         [ 63:0] v;
    bit                   ok;
    gib_ace_l1_op         o;
    int unsigned          s;
    longint               x;
    s  = s0;
    x  = pick_line(b, s, tag0, l1s);
    ps = hs;
    if (req >= 0) begin
      ok = 1'b1;
      foreach (hs[i]) if (int'(hs[i]) == req) ok = 1'b0;
      if (ok) ps.push_back(req);
    end
    if (!l1s_free(ps, what)) return;
    foreach (ps[i]) inv[ps[i]] = 1'b1;
    exp = mem_line(x);
    gib_dv_log::info(name, $sformatf(
                     "%s: line %010h (bank %0d, set %0d), %0d holders, drop %0d, read by %s",
                     what,
                     x,
                     b,
                     s,
                     hs.size(),
                     drop,
                     (req < 0) ? "the DMA port" : $sformatf(
                         "L1 %0d", req
                     )
                     ));
    foreach (hs[i]) begin
      l1_bounded(hs[i], gib_ace_l1_op::OP_LOAD_LINE, x, 64, '0, OP_LIMIT, {what, ": load"}, o, ok);
      if (!ok) return;
      line_is(o.data, exp, $sformatf("%s: L1 %0d's load against the memory data", what, hs[i]));
      expect_true(
          env.l1[hs[i]].state_of(x) == gib_ace_l1::L1_SC, $sformatf(
          "%s: L1 %0d holds the line %s, expected L1_SC", what, hs[i], st_name(env.l1[hs[i]], x)));
      wait_l1(hs[i], OP_LIMIT, {what, ": RACK"});
    end
    if (drop >= 0) begin
      env.l1[drop].silent_evict_pct = 100;
      env.l1[drop].evict(x);
      env.l1[drop].silent_evict_pct = 0;
      expect_true(env.l1[drop].state_of(x) == gib_ace_l1::L1_I && env.l1[drop].idle(), $sformatf(
                  "%s: L1 %0d dropped the line silently (%s, no Evict outstanding)",
                  what,
                  drop,
                  st_name(
                      env.l1[drop], x
                  )
                  ));
    end
    env.cycles(20);
    ue_log_clear(what);
    inject_ue(x, b, s, what, way, ok);
    if (!ok) return;
    read_snp_counters();
    c0 = snc;
    snap();
    r0 = mem_reads(x);
    if (req < 0) begin
      dma_read_bounded(x, ANSWER_LIMIT, got, r, lat, ok, {what, ": DMA read"});
      if (!ok) return;
      all_okay(r, {what, ": DMA read"});
      line_is(got, exp, {what, ": DMA read against the memory data"});
    end else begin
      env.l1[req].rd_err_ok = 1'b1;
      l1_bounded(req, gib_ace_l1_op::OP_LOAD_LINE, x, 64, '0, ANSWER_LIMIT, {what, ": ReadShared"},
                 o, ok);
      env.l1[req].rd_err_ok = 1'b0;
      if (!ok) return;
      l1_read_okay(req, gib_ace_l1_op::TX_READ_SHARED, x, what);
      line_is(env.l1[req].line_of_beats(env.l1[req].last_read), exp, $sformatf(
              "%s: L1 %0d's R data against the memory data", what, req));
      expect_true(env.l1[req].state_of(x) == gib_ace_l1::L1_SC, $sformatf(
                  "%s: L1 %0d holds the line %s, expected L1_SC", what, req, st_name(env.l1[req], x)
                  ));
      ci_req = env.l1[req].n_snoop[1];
      wait_l1(req, OP_LIMIT, {what, ": RACK"});
    end
    expect_true(mem_reads(x) > r0, $sformatf(
                "%s: %0d memory reads of the line since the injection, at least 1 (refetch)",
                what,
                mem_reads(
                    x
                ) - r0
                ));
    env.cycles(20);
    ue_logged(x, b, way, what);
    foreach (hs[i])
      gib_dv_log::info(name, $sformatf(
                       "%s: after the read L1 %0d holds the line %s, %0d CleanInvalid so far",
                       what,
                       hs[i],
                       st_name(
                           env.l1[hs[i]], x
                       ),
                       ci_since(
                           hs[i]
                       )
                       ));
    // The write is performed only once no L1 holds a copy
    v = rnd64();
    dma_write_off(x, v, what);
    for (int unsigned q = 0; q < nc; q++) begin
      if (inv.exists(q))
        expect_true(env.l1[q].state_of(x) == gib_ace_l1::L1_I, $sformatf(
                    "%s: after the DMA write's B L1 %0d holds the line %s, expected L1_I",
                    what,
                    q,
                    st_name(
                        env.l1[q], x
                    )
                    ));
      e_ci = inv.exists(q) ? 1 : 0;
      if (req >= 0 && q == req)
        expect_true(env.l1[q].n_snoop[1] - ci_req == 1, $sformatf(
                    "%s: L1 %0d received %0d CleanInvalid from its read's answer to the %s",
                    what,
                    q,
                    env.l1[q].n_snoop[1] - ci_req,
                    "write's B, expected 1"
                    ));
      else
        expect_true(ci_since(q) == e_ci, $sformatf(
                    "%s: L1 %0d received %0d CleanInvalid by the write's B, expected %0d",
                    what,
                    q,
                    ci_since(
                        q
                    ),
                    e_ci
                    ));
      expect_true(rc_since(q) == 0, $sformatf(
                  "%s: L1 %0d received %0d ReadClean, expected none", what, q, rc_since(q)));
    end
    read_snp_counters();
    gib_dv_log::info(name, $sformatf(
                     "%s: over the read and the write (printed only): SNP_SENT +%0d, %s +%0d",
                     what,
                     snc_delta(
                         c0, SC_SENT
                     ),
                     "SNP_BACKINV",
                     snc_delta(
                         c0, SC_BACKINV
                     )
                     ));
    exp = merge(exp, 512'(v) << (8 * WR_OFF), 64'hFF << WR_OFF);
    model_agrees(x, exp, {what, ": after the DMA write"});
    foreach (ps[i]) begin
      l1_bounded(ps[i], gib_ace_l1_op::OP_LOAD_LINE, x, 64, '0, OP_LIMIT, {what, ": reload"}, o,
                 ok);
      if (!ok) return;
      line_is(o.data, exp, $sformatf("%s: L1 %0d's reload after the DMA write", what, ps[i]));
    end
    dma_read_bounded(x, OP_LIMIT, got, r, lat, ok, {what, ": later DMA read"});
    if (!ok) return;
    all_okay(r, {what, ": later DMA read"});
    line_is(got, exp, {what, ": later DMA read"});
  endtask

  // End of the test: the L1s flushed, the cache cleaned, memory against the golden image;
  // not possible while an L1 still waits for a read (a check that cannot run fails)
  task end_of_test();
    int unsigned ps[$];
    case_start();
    foreach (stuck[p]) ps.push_back(p);
    if (ps.size() != 0) begin
      expect_true(0, $sformatf(
                  "end of test: flush, clean and memory compare not run, %0d L1s still wait %s",
                  ps.size(),
                  "for a read"
                  ));
    end else begin
      wait_all(OP_LIMIT, "end of test");
      finish(name);
    end
    case_end("end of test (flush, clean, memory against the golden image)");
  endtask
endclass
