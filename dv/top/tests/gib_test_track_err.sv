// gib_test_track_err: a tracking read whose fetch fails (Errors chapter, Error table, memory
//   read error: every merged target gets the fill's code on every beat, the line is not
//   installed; Snoop filter and coherent ports chapter: Directory, Decisions at T3).
//
// Function: SNP_CTRL.EN set for every coherent port, prefetcher off; memory answers every read
//   of one line SLVERR (an error range of the memory model; the reference model expects SLVERR
//   on every beat of every read of it). The L1 of port 0 loads 8 bytes of the line (ReadShared):
//   - the read must complete within TRK_LIMIT cycles of its issue (a read fetched again for as
//     long as memory fails never completes: the test stops there with the count of memory
//     reads of the line);
//   - every R beat of the ReadShared answers SLVERR;
//   - memory is read exactly once for it: the read is the one target of its own fetch, and a
//     memory read error is answered to every target of the failing fill, not fetched again
//     (only an uncorrectable clean line is re-fetched, and then "gets the memory's error if
//     that fetch fails");
//   - the line is not installed: a later DMA read of it (the first port without an L1) is a
//     miss, a new memory read, answered SLVERR on every word;
//   - no directory entry: a later 8-byte DMA write of the line (answered SLVERR, its fetch
//     failing) sends no snoop to the L1, and the coherence checker finds no line held by an L1
//     that the directory does not mark.
//   Printed: the answer latency, the responses, the memory read counts. Diagnosis only:
//   +diag_release=1 lets memory answer the line OKAY after a timeout until the read is done,
//   so that the checks after it run (and show how they fail) on a design that re-fetches.
// Latency, handshakes: one operation at a time.
class gib_test_track_err extends gib_test_track_base;
  localparam int unsigned TRK_LIMIT = 2000;

  bit diag_release;  // diagnosis (+diag_release=1): on a timeout, let the read complete

  function new(gib_tb_env env_i);
    super.new(env_i, "track_err");
    if (!$value$plusargs("diag_release=%d", diag_release)) diag_release = 1'b0;
  endfunction

  virtual task run();
    string                                 what;
    longint                                e;
    gib_ace_l1_op                          o;
    gib_ace_l1_op                          rt;
    gib_dv_agents_pkg::gib_axi_txn         t;
    logic                          [511:0] got;
    logic                          [  1:0] r     [8];
    bit                                    ok;
    int unsigned                           r0;
    int unsigned                           n_rd;
    int unsigned                           n_bad;
    longint                                t0;
    longint                                ac0;
    what = "ReadShared of a line whose memory reads answer SLVERR";
    case_start();
    prefetch_off();
    setup();
    e = la(0, 23, 40'h760);
    env.mem.add_error_range(e, e + 63, 2, 1'b0);
    env.model.add_persistent_error(e, e + 63, 2);
    env.l1[0].rd_err_ok = 1'b1;
    r0                  = mem_reads(e);
    t0                  = env.mem.cyc;
    l1_op(0, gib_ace_l1_op::OP_LOAD, e + 8, 8, '0, TRK_LIMIT, o, ok);
    n_rd = mem_reads(e) - r0;
    gib_dv_log::info(name, $sformatf(
                     "%s: done %0d after %0d cycles, response %0d, %0d memory reads of the line",
                     what,
                     ok,
                     env.mem.cyc - t0,
                     o.resp,
                     n_rd
                     ));
    check(ok, $sformatf(
          "%s: no answer within %0d cycles (%0d memory reads of the line)", what, TRK_LIMIT, n_rd));
    if (!ok && diag_release) begin
      // Diagnosis only: memory answers the line OKAY until the read is done, then fails again
      env.mem.err_lo.pop_back();
      env.mem.err_hi.pop_back();
      env.mem.err_resp.pop_back();
      env.mem.err_on_wr.pop_back();
      env.mem.err_on_rd.pop_back();
      for (int unsigned i = 0; i < 20000 && !o.done; i++) env.cycles(1);
      env.mem.add_error_range(e, e + 63, 2, 1'b0);
      ok   = o.done;
      n_rd = mem_reads(e) - r0;
      gib_dv_log::info(
          name, $sformatf(
          "diagnosis: memory errors released: done %0d, %0d memory reads of the line", ok, n_rd));
    end
    if (!ok) return;
    // Every R beat of the ReadShared answers SLVERR
    rt = env.l1[0].last_read;
    check(rt != null && rt.tx == gib_ace_l1_op::TX_READ_SHARED && rt.line == (e >> 6), $sformatf(
          "%s: the L1's last read is not the ReadShared of %010h", what, e));
    if (rt != null) begin
      n_bad = 0;
      for (int unsigned i = 0; i < rt.beats(); i++) if (rt.rresp[i][1:0] != RESP_SLVERR) n_bad++;
      gib_dv_log::info(name, $sformatf("%s: %0d R beats, %0d not SLVERR", what, rt.beats(), n_bad));
      check(rt.beats_done == rt.beats() && n_bad == 0, $sformatf(
            "%s: %0d of %0d R beats not SLVERR", what, n_bad, rt.beats()));
    end
    check(o.resp == RESP_SLVERR, $sformatf("%s: worst RRESP %0d, expected SLVERR", what, o.resp));
    check(n_rd == 1, $sformatf("%s: %0d memory reads of the line, expected exactly 1", what, n_rd));
    expect_state(0, e, gib_ace_l1::L1_I, {what, ": the L1 installed nothing"});
    // Not installed: a later read is a miss
    r0 = mem_reads(e);
    dma_read(e, got, r, {what, ": later DMA read"});
    n_rd  = mem_reads(e) - r0;
    n_bad = 0;
    foreach (r[i]) if (r[i] != RESP_SLVERR) n_bad++;
    gib_dv_log::info(name, $sformatf(
                     "%s: later DMA read: %0d words not SLVERR, %0d memory reads", what, n_bad, n_rd
                     ));
    check(n_rd >= 1, $sformatf(
          "%s: a later DMA read of the line read memory %0d times (a hit: the line was installed)",
          what,
          n_rd
          ));
    check(n_bad == 0, $sformatf("%s: later DMA read: %0d words not SLVERR", what, n_bad));
    // No directory entry: a later write of the DMA port snoops no L1
    ac0 = env.l1[0].n_ac;
    dma_write8(e + 16, rnd64(), {what, ": later DMA write"}, t);
    gib_dv_log::info(
        name, $sformatf(
        "%s: later DMA write: BRESP %0d, %0d snoops to L1 0", what, t.bresp, env.l1[0].n_ac - ac0));
    check(env.l1[0].n_ac == ac0, $sformatf(
          "%s: a later DMA write sent %0d snoops to L1 0 (a directory entry left)",
          what,
          env.l1[0].n_ac - ac0
          ));
    check(t.bresp == RESP_SLVERR, $sformatf(
          "%s: later partial DMA write BRESP %0d, expected SLVERR (its fetch fails)", what, t.bresp
          ));
    env.l1[0].rd_err_ok = 1'b0;
    wait_all(20000, what);
    case_end(what);
    case_start();
    finish(name);
    case_end("end of test (flush, clean, memory against the golden image)");
  endtask
endclass
