// gib_test_refetch_probe2: three refetches of one set queued together, two of them of lines an
//   L1 holds, behind a burst of reads of the three lines (Errors chapter, Error table:
//   uncorrectable, clean line, "served from a fresh copy (OKAY)"; Ordering chapter, Pipeline
//   input priority: no source a replay waits on is starved).
//
// Function: SNP_CTRL.EN set for every coherent port, prefetcher off. Per attempt k, in bank 0 and
//   set SET0 + k: lines H1, H2 and N installed by DMA reads, H1 and H2 loaded by L1 0
//   (SharedClean), two data bits of word 2 of each of the three copies flipped (error
//   injector: the set holds only these lines). Then BG_MISSES read misses of other sets of the
//   bank (their fills reach T1 while the refetches are queued) and, BG_STEP * k cycles later,
//   N_READS single-beat reads of H1, H2, N in turn from the DMA port (distinct IDs, at once).
//   Checks per attempt: every read answered within FIXED_LIMIT cycles (else the later attempts
//   fail as not run), every beat OKAY with the line's memory data (agreed by the reference
//   model). The end of the test (L1s flushed, cache cleaned, memory against the golden image)
//   runs only if no read was left unanswered.
// Latency, handshakes: one attempt at a time; the reads of an attempt are issued at once.
class gib_test_refetch_probe2 extends gib_test_refetch_probe;
  localparam int unsigned ATTEMPTS = 12;
  localparam int unsigned SET0 = 40;  // set of attempt 0 (below the smallest configuration's 64)
  localparam int unsigned BG_SET0 = 8;  // first set of the background misses
  localparam int unsigned BG_MISSES = 3;
  localparam int unsigned BG_STEP = 5;  // cycles between the misses and the reads, per attempt
  localparam int unsigned N_READS = 9;  // reads of H1, H2 and N in turn (the first three lead)
  localparam longint TAG_H1 = 40'hE00;
  localparam longint TAG_H2 = 40'hE01;
  localparam longint TAG_N = 40'hE02;
  localparam longint TAG_BG = 40'hF00;  // background misses: TAG_BG + attempt

  function new(gib_tb_env env_i);
    super.new(env_i);
    name = "refetch_probe2";
  endfunction

  // Two data bits of word UE_WORD of every valid, clean way of set s (bank b): n ways took it
  task inject_all(int unsigned b, int unsigned s, output int unsigned n);
    int unsigned b0;
    int unsigned b1;
    n  = 0;
    b0 = UE_WORD * gib_pkg::ECC_WORD_BITS + UE_BIT0;
    b1 = UE_WORD * gib_pkg::ECC_WORD_BITS + UE_BIT1;
    for (int unsigned w = 0; w < env.cfg.num_ways; w++) begin
      gib_tb_err_inj::post(b, s, w, gib_tb_err_inj::DATA2, b0, b1);
      while (gib_tb_err_inj::req) @(posedge env.ctrl.clk);
      if (gib_tb_err_inj::result == gib_tb_err_inj::APPLIED) n++;
    end
  endtask

  task attempt(int unsigned k, string what);
    gib_dv_agents_pkg::gib_axi_txn         ts  [$];
    gib_dv_agents_pkg::gib_axi_txn         t;
    longint                                x   [3];
    logic                          [511:0] exp [3];
    logic                          [511:0] got;
    logic                          [  1:0] r   [8];
    longint                                lat;
    int unsigned                           s;
    int unsigned                           n;
    bit                                    ok;
    if (!bank_free(0, what)) return;
    s    = SET0 + k;
    x[0] = la(0, s, TAG_H1);
    x[1] = la(0, s, TAG_H2);
    x[2] = la(0, s, TAG_N);
    foreach (x[i]) begin
      exp[i] = mem_line(x[i]);
      model_agrees(x[i], exp[i], what);
      dma_read_bounded(x[i], OP_LIMIT, got, r, lat, ok, {what, ": install read"});
      if (!ok) begin
        stuck_bank[0] = 1'b1;
        any_stuck     = 1'b1;
        return;
      end
      line_is(got, exp[i], {what, ": install read"});
    end
    for (int unsigned i = 0; i < 2; i++) begin
      held_load(x[i], exp[i], what, ok);
      if (!ok) return;
    end
    env.cycles(20);
    ue_log_clear(what);
    inject_all(0, s, n);
    expect_true(n == 3, $sformatf(
                {
                  "%s: uncorrectable word injected into the lines of bank 0 set %0d: ",
                  "%0d ways took it, 3 expected"
                },
                what,
                s,
                n
                ));
    if (n != 3) return;
    // Background misses, then the reads of the three lines BG_STEP * k cycles later
    for (int unsigned j = 0; j < BG_MISSES; j++) begin
      t = env.seq.make(
          1'b0,
          la(
              0, BG_SET0 + j, TAG_BG + k
          ),
          0,
          FIXED_SIZE,
          gib_dv_agents_pkg::gib_axi_txn::INCR,
          8'(8'h70 + j)
      );
      env.masters[dma_port()].issue(t);
      ts.push_back(t);
    end
    env.cycles(BG_STEP * k);
    for (int unsigned i = 0; i < N_READS; i++) begin
      t = env.seq.make(
          1'b0,
          x[i%3] + FIXED_OFF,
          0,
          FIXED_SIZE,
          gib_dv_agents_pkg::gib_axi_txn::INCR,
          8'(8'h40 + i)
      );
      env.masters[dma_port()].issue(t);
      ts.push_back(t);
    end
    wait_reads(ts, 0, what, ok);
    if (!ok) return;
    for (int unsigned i = 0; i < N_READS; i++) begin
      beats_are(ts[BG_MISSES+i], exp[i%3], $sformatf("%s: read %0d", what, i));
    end
    foreach (x[i]) model_agrees(x[i], exp[i], {what, ": after the reads"});
  endtask

  virtual task run();
    prefetch_off();
    setup();
    foreach (env.l1[p]) env.l1[p].silent_evict_pct = 0;
    for (int unsigned k = 0; k < ATTEMPTS; k++) begin
      string what;
      what = $sformatf("attempt %0d (reads %0d cycles after the misses)", k, BG_STEP * k);
      case_start();
      coh_mark();
      attempt(k, what);
      coh_clean(what);
      case_end(what);
    end
    if (any_stuck) begin
      expect_true(0, "end of test: flush, clean and memory compare not run, reads left waiting");
    end else begin
      end_of_test();
    end
  endtask
endclass
