// gib_test_refetch_fixed_ue: FIXED reads (one line request per beat: Slave port chapter, Read
//   splitter) and back-to-back single-beat reads over a clean line with an uncorrectable word
//   (Errors chapter, Error table: uncorrectable, clean line, "none visible: the request is
//   served from a fresh copy (OKAY)"; the log and the uncorrectable counter).
//
// Function: prefetcher off, every port a plain AXI master. Four cases, each on its own line,
//   the only line of its set: the DMA port reads the line whole (installed, clean); two data
//   bits of word 2 (bytes 16 to 23) are flipped by the error injector; then a FIXED read of
//   2, 4 or 8 beats of ARSIZE 3 at line offset 18 from the DMA port (bank 0), or eight
//   single-beat reads of those bytes from the ports in turn, distinct IDs, issued back to back
//   (bank 1 where there is one). Checks per case: all reads answered within FIXED_LIMIT
//   cycles (else the case fails and the test goes on, never waiting for a watchdog or the
//   suite's time-out); every beat OKAY with the line's bytes on its lanes (memory model
//   image, agreed by the reference model); exactly one memory read of the line after the
//   injection (the refetch's fetch, which the other reads meet or follow); the uncorrectable
//   log holds the word's bank, way, word and line, counted 1 to once per read. A case in a
//   bank where an earlier case left reads unanswered fails as not run.
// Latency, handshakes: one case at a time; the reads of a case are all issued at once.
class gib_test_refetch_fixed_ue extends gib_test_refetch_base;
  // An answer needs the lookups, one refetch through the scrub queue, one memory fetch (20
  // to 60 cycles) and the refetches or replays of the other beats behind it: well under
  // 1,000 cycles for 8 beats; 20,000 only separates a slow answer from none
  localparam int unsigned FIXED_LIMIT = 20000;
  localparam int unsigned FIXED_SIZE = 3;  // ARSIZE: 8-byte beats
  localparam int unsigned FIXED_OFF = 18;  // the beats' line offset, inside word UE_WORD

  function new(gib_tb_env env_i);
    super.new(env_i, "refetch_fixed_ue");
  endfunction

  // Case: line of bank b, set s; k = 0 a FIXED read of nb beats from the DMA port, k = 1 nb
  // single-beat reads from the ports in turn (IDs 0 to nb - 1)
  task case_run(int unsigned k, int unsigned nb, int unsigned b, int unsigned s, string what);
    gib_dv_agents_pkg::gib_axi_txn         ts    [$];
    gib_dv_agents_pkg::gib_axi_txn         t;
    int unsigned                           way;
    int unsigned                           r0;
    int unsigned                           ndone;
    int unsigned                           p;
    longint                                x;
    longint                                lat;
    logic                          [511:0] exp;
    logic                          [511:0] got;
    logic                          [  1:0] r     [8];
    bit                                    ok;
    if (!bank_free(b, what)) return;
    x   = la(b, s, 40'h700 + 40'h10 * s);
    exp = mem_line(x);
    gib_dv_log::info(name, $sformatf("%s: line %010h (bank %0d, set %0d)", what, x, b, s));
    model_agrees(x, exp, what);
    dma_read_bounded(x, OP_LIMIT, got, r, lat, ok, {what, ": install read"});
    if (!ok) begin
      stuck_bank[b] = 1'b1;
      return;
    end
    all_okay(r, {what, ": install read"});
    line_is(got, exp, {what, ": install read against the memory data"});
    env.cycles(20);
    ue_log_clear(what);
    inject_ue(x, b, s, what, way, ok);
    if (!ok) return;
    r0 = mem_reads(x);
    for (int unsigned i = 0; i < ((k == 0) ? 1 : nb); i++) begin
      if (k == 0) begin
        t = env.seq.make(1'b0, x + FIXED_OFF, nb - 1, FIXED_SIZE,
                         gib_dv_agents_pkg::gib_axi_txn::FIXED, 8'h0D);
        p = dma_port();
      end else begin
        t = env.seq.make(1'b0, x + FIXED_OFF, 0, FIXED_SIZE, gib_dv_agents_pkg::gib_axi_txn::INCR,
                         8'(i));
        p = i % env.masters.size();
      end
      env.masters[p].issue(t);
      ts.push_back(t);
    end
    wait_answered(ts, FIXED_LIMIT, ndone, lat);
    expect_true(ndone == ts.size(), $sformatf(
                "%s: %0d of %0d reads answered after %0d cycles (limit %0d)",
                what,
                ndone,
                ts.size(),
                lat,
                FIXED_LIMIT
                ));
    if (ndone != ts.size()) begin
      stuck_bank[b] = 1'b1;
      gib_dv_log::info(name, $sformatf(
                       "%s: %0d memory reads of the line since the injection; %s",
                       what,
                       mem_reads(
                           x
                       ) - r0,
                       env.masters[ts[0].port].state()
                       ));
      return;
    end
    foreach (ts[i])
      beats_are(ts[i], exp, $sformatf("%s: read %0d (port %0d)", what, i, ts[i].port));
    expect_true(mem_reads(x) - r0 == 1, $sformatf(
                "%s: %0d memory reads of the line since the injection, expected 1 (the refetch)",
                what,
                mem_reads(
                    x
                ) - r0
                ));
    env.cycles(20);
    ue_logged(x, b, way, what);
    ue_count_le(nb, what);
    model_agrees(x, exp, {what, ": after the reads"});
  endtask

  virtual task run();
    prefetch_off();
    case_run(0, 2, 0, 60, "FIXED read of 2 beats over an uncorrectable word");
    case_run(0, 4, 0, 61, "FIXED read of 4 beats over an uncorrectable word");
    case_run(1, 8, 1 % env.cfg.num_banks, 62,
             "8 single-beat reads from the ports in turn over an uncorrectable word");
    case_run(0, 8, 0, 63, "FIXED read of 8 beats over an uncorrectable word");
  endtask
endclass
