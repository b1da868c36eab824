// gib_test_track_vb: tracking reads of a line whose dirty victim waits in the victim buffer for
//   its write response (Snoop filter and coherent ports chapter: Directory, "the filter is
//   inclusive"; Decisions at T3, tracking read misses answered under a grant; Architecture,
//   memory ordering: a victim entry stays until its write response returns).
//
// Function: SNP_CTRL.EN set for every coherent port, prefetcher off. Three cases, each on a
//   fresh line made dirty in the cache by a full-line write of the DMA port (the first port
//   without an L1), no L1 holding it, and put into the victim buffer while the memory model
//   holds back the B of its writeback (3,000 cycles):
//   - ReadUnique: the line is evicted (line reads of other lines of its set); the L1 of port 0
//     stores 8 bytes at byte 40 (ReadUnique), then evicts the line (WriteBack, OKAY). A DMA
//     read of the line must return the DMA's line with the stored bytes (the WriteBack
//     written), and the L1 must hold the line UniqueDirty before its WriteBack;
//   - ReadShared: the line is evicted; the L1 loads 8 bytes at byte 40 (ReadShared, the DMA's
//     bytes); a DMA write of those 8 bytes must send one CleanInvalid to that L1 (none to the
//     others), leave it Invalid, and the L1's next load returns the DMA's new bytes;
//   - clean-invalidate and ReadNotSharedDirty: a maintenance clean-invalidate of the line by
//     address range puts it into the victim buffer; the L1 loads it with ReadNotSharedDirty.
//     With a second L1 (main configuration), that L1 stores 8 bytes at byte 48 (ReadUnique):
//     the first L1 must get one CleanInvalid and end Invalid, the second UniqueDirty; with one
//     L1 (smallest), a DMA write of those bytes must send the L1 one CleanInvalid. A DMA read
//     then returns the line with the new bytes.
//   Throughout, the coherence checker checks every L1 load against the golden image and, each
//   cycle, that every line an L1 holds is valid in the cache and marked for that port in the
//   directory (unique when held Unique), and that no two L1s hold a line when one holds it
//   Unique; the reference model checks every DMA read; at the end the L1s are flushed, the cache
//   cleaned and memory compared with the golden image. Printed per case: the cycle the held B
//   was given, the cycle the tracking read was answered, data and snoop counts.
// Latency, handshakes: one operation at a time; a tracking read may wait for the held B.
class gib_test_track_vb extends gib_test_track_base;
  int unsigned op_limit;

  function new(gib_tb_env env_i);
    super.new(env_i, "track_vb");
    op_limit = hold_cycles + 20000;
  endfunction

  function void report_times(string what, gib_dv_agents_pkg::gib_axi_txn wb, longint t_ans);
    string b;
    if (wb == null) b = "none seen";
    else if (wb.t_done < 0) b = "still held";
    else b = $sformatf("given in cycle %0d", wb.t_done);
    gib_dv_log::info(
        name, $sformatf(
        "%s: tracking read answered in cycle %0d; B of the line's writeback %s", what, t_ans, b));
  endfunction

  // ReadUnique of a line in the victim buffer, then the L1's store and WriteBack
  task case_read_unique();
    string                                 what;
    longint                                x;
    logic                          [511:0] d0;
    logic                          [511:0] got;
    logic                          [  1:0] r    [8];
    logic                          [  1:0] b;
    logic                          [ 63:0] v;
    gib_dv_agents_pkg::gib_axi_txn         wb;
    gib_ace_l1_op                          o;
    bit                                    ok;
    what = "ReadUnique of a line in the victim buffer";
    x    = la(0, 20, 40'h700);
    d0   = rand_line();
    v    = rnd64();
    dma_write(x, d0, '1, b, {what, ": DMA write"});
    check(b == RESP_OKAY, $sformatf("%s: DMA full-line write BRESP %0d", what, b));
    evict_held(x, 0, 20, 40'h710, what, wb);
    l1_op(0, gib_ace_l1_op::OP_STORE, x + 40, 8, v, op_limit, o, ok);
    check(ok, $sformatf("%s: the L1's store not done within %0d cycles", what, op_limit));
    if (!ok) return;
    report_times(what, wb, env.mem.cyc);
    expect_state(0, x, gib_ace_l1::L1_UD, {what, ": after the store"});
    env.l1[0].evict(x);
    wait_l1(0, op_limit, {what, ": WriteBack"});
    expect_state(0, x, gib_ace_l1::L1_I, {what, ": after the WriteBack"});
    dma_read(x, got, r, {what, ": DMA read"});
    foreach (r[i])
      check(r[i] == RESP_OKAY, $sformatf("%s: DMA read RRESP %0d on word %0d", what, r[i], i));
    gib_dv_log::info(name, $sformatf(
                     "%s: stored %016h at byte 40, DMA read returns %016h", what, v, bytes8(got, 40)
                     ));
    check(bytes8(got, 40) == v, $sformatf(
          "%s: DMA read of byte 40 returns %016h, the L1 stored %016h (WriteBack lost)",
          what,
          bytes8(
              got, 40
          ),
          v
          ));
    check_line(got, merge(d0, 512'(v) << 320, 64'hFF << 40), {what, ": DMA read of the line"});
  endtask

  // ReadShared of a line in the victim buffer, then a DMA write that must snoop the L1
  task case_read_shared();
    string                                 what;
    longint                                y;
    logic                          [511:0] d1;
    logic                          [  1:0] b;
    logic                          [ 63:0] w;
    gib_dv_agents_pkg::gib_axi_txn         wb;
    gib_dv_agents_pkg::gib_axi_txn         t;
    gib_ace_l1_op                          o;
    bit                                    ok;
    int unsigned                           ci   [int unsigned];
    int unsigned                           rc   [int unsigned];
    what = "ReadShared of a line in the victim buffer";
    y    = la(1 % env.cfg.num_banks, 21, 40'h720);
    d1   = rand_line();
    w    = rnd64();
    dma_write(y, d1, '1, b, {what, ": DMA write"});
    check(b == RESP_OKAY, $sformatf("%s: DMA full-line write BRESP %0d", what, b));
    evict_held(y, 1 % env.cfg.num_banks, 21, 40'h730, what, wb);
    l1_op(0, gib_ace_l1_op::OP_LOAD, y + 40, 8, '0, op_limit, o, ok);
    check(ok, $sformatf("%s: the L1's load not done within %0d cycles", what, op_limit));
    if (!ok) return;
    report_times(what, wb, env.mem.cyc);
    check(o.data[63:0] == bytes8(d1, 40), $sformatf(
          "%s: L1 load returns %016h, the DMA wrote %016h", what, o.data[63:0], bytes8(d1, 40)));
    expect_state(0, y, gib_ace_l1::L1_SC, {what, ": after the load"});
    mark();
    dma_write8(y + 40, w, {what, ": DMA write of 8 bytes"}, t);
    check(t.bresp == RESP_OKAY, $sformatf("%s: DMA write BRESP %0d", what, t.bresp));
    gib_dv_log::info(name, $sformatf(
                     "%s: DMA write of 8 bytes: L1 0 received %0d CleanInvalid, %0d ReadClean",
                     what,
                     snoops_since(
                         0, 1
                     ),
                     snoops_since(
                         0, 0
                     )
                     ));
    ci[0] = 1;
    expect_snoops(rc, ci, {what, ": DMA write of a line the L1 holds SharedClean"});
    expect_state(0, y, gib_ace_l1::L1_I, {what, ": after the DMA write"});
    l1_op(0, gib_ace_l1_op::OP_LOAD, y + 40, 8, '0, op_limit, o, ok);
    check(ok && o.data[63:0] == w, $sformatf(
          "%s: L1 load after the DMA write returns %016h (done %0d), the DMA wrote %016h",
          what,
          o.data[63:0],
          ok,
          w
          ));
  endtask

  // Clean-invalidate puts the dirty line into the victim buffer; ReadNotSharedDirty of it;
  // then a ReadUnique of another L1 (or a DMA write) must invalidate the first L1's copy
  task case_clean_inval_rnsd();
    string                                 what;
    longint                                z;
    logic                          [511:0] d2;
    logic                          [511:0] got;
    logic                          [511:0] exp;
    logic                          [  1:0] r    [8];
    logic                          [  1:0] b;
    logic                          [ 63:0] v;
    gib_dv_agents_pkg::gib_axi_txn         wb;
    gib_dv_agents_pkg::gib_axi_txn         t;
    gib_ace_l1_op                          o;
    bit                                    ok;
    int unsigned                           ci   [int unsigned];
    int unsigned                           rc   [int unsigned];
    what = "ReadNotSharedDirty after a clean-invalidate";
    z    = la(0, 22, 40'h740);
    d2   = rand_line();
    v    = rnd64();
    dma_write(z, d2, '1, b, {what, ": DMA write"});
    check(b == RESP_OKAY, $sformatf("%s: DMA full-line write BRESP %0d", what, b));
    clean_inval_held(z, what, wb);
    env.l1[0].rs_arsnoop = gib_pkg::ARSNOOP_READ_NOT_SHARED_DIRTY;
    l1_op(0, gib_ace_l1_op::OP_LOAD, z + 40, 8, '0, op_limit, o, ok);
    env.l1[0].rs_arsnoop = gib_pkg::ARSNOOP_READ_SHARED;
    check(ok, $sformatf("%s: the L1's load not done within %0d cycles", what, op_limit));
    if (!ok) return;
    report_times(what, wb, env.mem.cyc);
    check(o.data[63:0] == bytes8(d2, 40), $sformatf(
          "%s: L1 load returns %016h, the DMA wrote %016h", what, o.data[63:0], bytes8(d2, 40)));
    expect_state(0, z, gib_ace_l1::L1_SC, {what, ": after the load"});
    mark();
    if (nc >= 2) begin
      l1_op(1, gib_ace_l1_op::OP_STORE, z + 48, 8, v, op_limit, o, ok);
      check(ok, $sformatf("%s: L1 1's store not done within %0d cycles", what, op_limit));
      gib_dv_log::info(name, $sformatf(
                       "%s: ReadUnique of L1 1: L1 0 received %0d CleanInvalid, %0d ReadClean",
                       what,
                       snoops_since(
                           0, 1
                       ),
                       snoops_since(
                           0, 0
                       )
                       ));
      ci[0] = 1;
      expect_snoops(rc, ci, {what, ": ReadUnique of L1 1 of a line L1 0 holds SharedClean"});
      expect_state(0, z, gib_ace_l1::L1_I, {what, ": L1 0 after L1 1's ReadUnique"});
      expect_state(1, z, gib_ace_l1::L1_UD, {what, ": L1 1 after its store"});
    end else begin
      dma_write8(z + 48, v, {what, ": DMA write of 8 bytes"}, t);
      check(t.bresp == RESP_OKAY, $sformatf("%s: DMA write BRESP %0d", what, t.bresp));
      gib_dv_log::info(name, $sformatf(
                       "%s: DMA write of 8 bytes: L1 0 received %0d CleanInvalid, %0d ReadClean",
                       what,
                       snoops_since(
                           0, 1
                       ),
                       snoops_since(
                           0, 0
                       )
                       ));
      ci[0] = 1;
      expect_snoops(rc, ci, {what, ": DMA write of a line the L1 holds SharedClean"});
      expect_state(0, z, gib_ace_l1::L1_I, {what, ": after the DMA write"});
    end
    dma_read(z, got, r, {what, ": DMA read"});
    foreach (r[i])
      check(r[i] == RESP_OKAY, $sformatf("%s: DMA read RRESP %0d on word %0d", what, r[i], i));
    exp = merge(d2, 512'(v) << 384, 64'hFF << 48);
    check_line(got, exp, {what, ": DMA read of the line"});
  endtask

  virtual task run();
    prefetch_off();
    setup();
    foreach (env.l1[p]) env.l1[p].silent_evict_pct = 0;
    case_start();
    case_read_unique();
    case_end("ReadUnique case");
    case_start();
    case_read_shared();
    case_end("ReadShared case");
    case_start();
    case_clean_inval_rnsd();
    case_end("clean-invalidate and ReadNotSharedDirty case");
    case_start();
    wait_all(op_limit, "tracking reads of victim buffer lines");
    finish(name);
    case_end("end of test (flush, clean, memory against the golden image)");
  endtask
endclass
