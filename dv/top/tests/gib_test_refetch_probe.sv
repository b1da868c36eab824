// gib_test_refetch_probe: two refetches of one set close together, one of them of a line an L1
//   holds (Errors chapter, Error table: uncorrectable, clean line, "none visible: the request is
//   served from a fresh copy (OKAY)"; Snoop filter and coherent ports chapter: Directory, "a
//   line leaves the cache only after every holder has been invalidated").
//
// Function: SNP_CTRL.EN set for every coherent port, prefetcher off. Three cases, in banks 0, 1
//   and 2 (1 where there are two): L1 0 loads a line (SharedClean), two data bits of word 2 of
//   the cache's copy are flipped (error injector), then the DMA port reads it: a FIXED read of
//   2 beats at line offset 18; two single-beat reads of those bytes (distinct IDs, back to
//   back); or one single-beat read of it and, right behind it, one of another line of its set
//   that no L1 holds and that has an uncorrectable word too. Checks per case: every read
//   answered within FIXED_LIMIT cycles (else later cases of the bank fail as not run, and in
//   the first case reads of lines of other sets of the bank must still be answered, also once
//   two more reads of the held line wait); every beat OKAY with the line's memory data (agreed
//   by the reference model); the held line read from memory again and Invalid in L1 0; the
//   uncorrectable log. The end of the test (L1s flushed, cache cleaned, memory against the
//   golden image) runs only if no read was left unanswered.
// Latency, handshakes: one case at a time; the reads of a case are issued at once.
class gib_test_refetch_probe extends gib_test_refetch_fixed_ue;
  localparam longint TAG_HELD = 40'hC00;  // first tag tried for the held lines
  localparam longint TAG_OTHER = 40'hD00;  // tag of the second line of the third case
  localparam int unsigned L1_SET0 = 5;  // L1 set of the first case's line (one per case)

  bit any_stuck;

  function new(gib_tb_env env_i);
    super.new(env_i);
    name      = "refetch_probe";
    any_stuck = 1'b0;
  endfunction

  // Waits at most FIXED_LIMIT cycles for every read of ts; a case that leaves one unanswered
  // marks its bank
  task wait_reads(gib_dv_agents_pkg::gib_axi_txn ts[$], int unsigned b, string what, output bit ok);
    int unsigned ndone;
    longint      lat;
    wait_answered(ts, FIXED_LIMIT, ndone, lat);
    ok = (ndone == ts.size());
    expect_true(ok, $sformatf(
                "%s: %0d of %0d reads answered after %0d cycles (limit %0d)",
                what,
                ndone,
                ts.size(),
                lat,
                FIXED_LIMIT
                ));
    if (!ok) begin
      stuck_bank[b] = 1'b1;
      any_stuck     = 1'b1;
      gib_dv_log::info(name, $sformatf(
                       "%s: L1 0 received %0d CleanInvalid since the injection; %s",
                       what,
                       ci_since(
                           0
                       ),
                       env.masters[dma_port()].state()
                       ));
    end
  endtask

  // L1 0 loads line x (SharedClean, the memory data) and waits for its RACK
  task held_load(longint x, logic [511:0] exp, string what, output bit ok);
    gib_ace_l1_op o;
    l1_bounded(0, gib_ace_l1_op::OP_LOAD_LINE, x, 64, '0, OP_LIMIT, {what, ": load"}, o, ok);
    if (!ok) return;
    line_is(o.data, exp, {what, ": L1 0's load against the memory data"});
    expect_true(env.l1[0].state_of(x) == gib_ace_l1::L1_SC, $sformatf(
                "%s: L1 0 holds the line %s, expected L1_SC", what, st_name(env.l1[0], x)));
    wait_l1(0, OP_LIMIT, {what, ": RACK"});
  endtask

  // While reads of held line x (bank b, set s) wait: a DMA read of a line of another set of the
  // bank, then two more single-beat reads of x and again a read of a line of another set; the
  // reads of the other lines must be answered within FIXED_LIMIT cycles with their memory data
  task other_reads(int unsigned b, int unsigned s, longint x, string what);
    gib_dv_agents_pkg::gib_axi_txn         t;
    longint                                a;
    longint                                lat;
    logic                          [511:0] got;
    logic                          [  1:0] r   [8];
    bit                                    ok;
    for (int unsigned n = 0; n < 2; n++) begin
      if (n == 1) begin
        for (int unsigned i = 0; i < 2; i++) begin
          t = env.seq.make(
              1'b0,
              x + FIXED_OFF,
              0,
              FIXED_SIZE,
              gib_dv_agents_pkg::gib_axi_txn::INCR,
              8'(8'h30 + i)
          );
          env.masters[dma_port()].issue(t);
        end
        env.cycles(200);
      end
      a = la(b, (s + 1 + n) % env.cfg.sets_per_bank, TAG_OTHER);
      dma_read_bounded(a, FIXED_LIMIT, got, r, lat, ok, $sformatf(
                       "%s: read of a line of another set of the bank, %s",
                       what,
                       (n == 0) ? "no other read of the held line waiting" :
                           "two more reads of the held line waiting"
                       ));
      if (!ok) return;
      all_okay(r, {what, ": read of a line of another set of the bank"});
      line_is(got, mem_line(a), {what, ": read of a line of another set of the bank"});
    end
  endtask

  // Case k on bank b: 0 a FIXED read of 2 beats of the held line, 1 two single-beat reads of
  // it, 2 a single-beat read of it and one of a second line of its set with its own word
  task case_held(int unsigned k, int unsigned b, int unsigned s0, string what);
    gib_dv_agents_pkg::gib_axi_txn         ts    [$];
    gib_dv_agents_pkg::gib_axi_txn         t;
    longint                                x;
    longint                                y;
    longint                                lat;
    logic                          [511:0] exp;
    logic                          [511:0] exp_y;
    logic                          [511:0] got;
    logic                          [  1:0] r     [8];
    int unsigned                           s;
    int unsigned                           way;
    int unsigned                           way_y;
    int unsigned                           r0;
    bit                                    ok;
    if (stuck_bank.exists(b)) begin
      expect_true(0, $sformatf(
                  "%s: not run, an earlier case left reads of bank %0d unanswered", what, b));
      return;
    end
    s     = s0;
    x     = pick_line(b, s, TAG_HELD, L1_SET0 + k);
    y     = la(b, s, TAG_OTHER);
    exp   = mem_line(x);
    exp_y = mem_line(y);
    way_y = 0;
    gib_dv_log::info(name, $sformatf("%s: held line %010h (bank %0d, set %0d)", what, x, b, s));
    model_agrees(x, exp, what);
    // The second line first: alone in its set, it is the only way the injector may take
    if (k == 2) begin
      model_agrees(y, exp_y, what);
      dma_read_bounded(y, OP_LIMIT, got, r, lat, ok, {what, ": install read of the second line"});
      if (!ok) begin
        stuck_bank[b] = 1'b1;
        any_stuck     = 1'b1;
        return;
      end
      line_is(got, exp_y, {what, ": install read of the second line"});
      env.cycles(20);
      inject_ue(y, b, s, {what, ": second line"}, way_y, ok);
      if (!ok) return;
    end
    held_load(x, exp, what, ok);
    if (!ok) return;
    env.cycles(20);
    ue_log_clear(what);
    inject_ue(x, b, s, what, way, ok, (k == 2) ? int'(way_y) : -1);
    if (!ok) return;
    snap();
    r0 = mem_reads(x);
    if (k == 0) begin
      t = env.seq.make(1'b0, x + FIXED_OFF, 1, FIXED_SIZE, gib_dv_agents_pkg::gib_axi_txn::FIXED,
                       8'h0D);
      env.masters[dma_port()].issue(t);
      ts.push_back(t);
    end else begin
      for (int unsigned i = 0; i < 2; i++) begin
        t = env.seq.make(
            1'b0,
            ((k == 2 && i == 1) ? y : x) + FIXED_OFF,
            0,
            FIXED_SIZE,
            gib_dv_agents_pkg::gib_axi_txn::INCR,
            8'(8'h20 + i)
        );
        env.masters[dma_port()].issue(t);
        ts.push_back(t);
      end
    end
    wait_reads(ts, b, what, ok);
    if (!ok) begin
      if (k == 0) other_reads(b, s, x, what);
      return;
    end
    foreach (ts[i])
      beats_are(ts[i], (k == 2 && i == 1) ? exp_y : exp, $sformatf("%s: read %0d", what, i));
    expect_true(mem_reads(x) > r0, $sformatf(
                "%s: %0d memory reads of the held line since the injection, at least 1 expected",
                what,
                mem_reads(
                    x
                ) - r0
                ));
    expect_true(env.l1[0].state_of(x) == gib_ace_l1::L1_I, $sformatf(
                "%s: after the reads L1 0 holds the line %s (%0d CleanInvalid), expected L1_I",
                what,
                st_name(
                    env.l1[0], x
                ),
                ci_since(
                    0
                )
                ));
    env.cycles(20);
    ue_logged(x, b, way, what);
    model_agrees(x, exp, {what, ": after the reads"});
  endtask

  virtual task run();
    prefetch_off();
    setup();
    foreach (env.l1[p]) env.l1[p].silent_evict_pct = 0;
    for (int unsigned k = 0; k < 3; k++) begin
      string what;
      case (k)
        0:       what = "FIXED read of 2 beats of a held line with an uncorrectable word";
        1:       what = "two single-beat reads of a held line with an uncorrectable word";
        default: what = "reads of a held line and of another line of its set, both uncorrectable";
      endcase
      case_start();
      coh_mark();
      case_held(k, (k < env.cfg.num_banks) ? k : env.cfg.num_banks - 1, 40 + 4 * k, what);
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
