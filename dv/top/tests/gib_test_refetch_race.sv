// gib_test_refetch_race: requests racing the refetch of a clean line with an uncorrectable word
//   (Errors chapter, Error table: uncorrectable, clean line, "served from a fresh copy (OKAY)";
//   Bank chapter, Data array and ECC; Ordering chapter, Pipeline input priority).
//
// Function: prefetcher off, every port a plain AXI master. Each case on its own lines (bank and
//   set checked against the Architecture chapter's bank hash), each installed clean by a DMA
//   read and given a two-bit error in word 2 by the error injector: (1) two such lines of one
//   set and bank, single-beat reads of each from every port in turn, interleaved, distinct IDs,
//   and a FIXED read of 8 beats over each from the DMA port; (2) every MSHR of the bank held by
//   line read misses (memory latency MISS_LAT), then 8 line reads of the line; (3) a clean by
//   address range of the line started while 8 reads wait for its refetch (latency MISS_LAT);
//   (4) an 8-byte write and two line reads from every other port at once. Checks: every read
//   answered within CASE_LIMIT cycles, every beat OKAY with memory's bytes (case 4: the whole
//   line old or written); one memory read of each uncorrectable line, the log and count; (3)
//   DONE, ERROR and WROTE 0, no memory write; (4) the write read back and, after a clean
//   (WROTE 1), in memory. A case that leaves requests unanswered fails and the cache is then
//   reset (the model adopts memory), so each later case starts from a clean state.
// Latency, handshakes: one case at a time; the requests of a case are issued at once; MISS_LAT
//   and the memory model's defaults (20 to 60 cycles) for reads. +case_limit=N: diagnosis only.
class gib_test_refetch_race extends gib_test_refetch_base;
  // Bound of every case, from the issue of its requests. Cases 1 and 4: per uncorrectable line
  // one refetch pass (scrub queue to T4, about 10 cycles), one fetch (at most 60 cycles and 8
  // beats), the fill (about 10), then each of at most 40 line requests one more pass of about
  // 6 cycles; the two lines of case 1 one after the other: under 500 cycles. Cases 2 and 3
  // add MISS_LAT once (the misses' fills, or the refetch's own fetch) and the APB command and
  // status reads of case 3 (a few hundred cycles): under 1,000. CASE_LIMIT leaves a factor of
  // four and only separates a slow answer from none.
  localparam int unsigned CASE_LIMIT = 4000;
  localparam int unsigned MISS_LAT = 300;  // memory read latency that holds the MSHRs
  // The UE reads of case 2 must reach the bank while every MSHR is held: accepted at the port
  // at least this many cycles before the first miss's fill can arrive (AR to T4 and D2, and
  // the refetch's way to its T4)
  localparam int unsigned REFETCH_MARGIN = 30;
  localparam int unsigned BEAT_SIZE = 3;  // ARSIZE of the single-beat and FIXED reads
  localparam int unsigned UE_OFF = 8 * UE_WORD;  // single-beat reads: the uncorrectable word
  localparam int unsigned FIXED_OFF = 18;  // FIXED reads: inside the uncorrectable word
  localparam int unsigned FIXED_BEATS = 8;
  localparam int unsigned N_READS = 8;  // reads of the line in cases 2 and 3
  localparam int unsigned ROUNDS_MAX = 2;  // case 1: reads of each line per port, at most
  localparam int unsigned LA_BITS = 34;  // line address bits (Architecture chapter)
  localparam int unsigned RESET_CYCLES = 20;
  // MAINT_STATUS bits (Register block chapter)
  localparam int unsigned ST_DONE = 1;
  localparam int unsigned ST_ERROR = 2;
  localparam int unsigned ST_WROTE = 3;
  // Sets and first tags of the cases (every set below the smallest configuration's 64)
  localparam int unsigned SET_TWO = 10;
  localparam int unsigned SET_MSHR = 20;  // the misses take the sets after it
  localparam int unsigned SET_MAINT = 40;
  localparam int unsigned SET_WRITE = 50;
  localparam longint TAG_TWO = 'h910;
  localparam longint TAG_MSHR = 'h920;
  localparam longint TAG_MAINT = 'h930;
  localparam longint TAG_WRITE = 'h940;
  // AXI IDs of the cases
  localparam logic [7:0] ID_SINGLE = 8'h40;
  localparam logic [7:0] ID_FIXED = 8'h60;
  localparam logic [7:0] ID_MISS = 8'h30;
  localparam logic [7:0] ID_MAINT = 8'h70;
  localparam logic [7:0] ID_WRITE = 8'h50;
  localparam logic [7:0] ID_WRITE_RD = 8'h51;

  int unsigned case_limit;  // CASE_LIMIT, or +case_limit=N to tell a slow answer from none

  function new(gib_tb_env env_i);
    super.new(env_i, "refetch_race");
    if (!$value$plusargs("case_limit=%d", case_limit)) case_limit = CASE_LIMIT;
  endfunction

  // ---- lines ------------------------------------------------------------------------------
  // Bank and set of byte address a, computed here from the line address bits by the bank hash
  // and the address fields of the Architecture chapter (Address fields and the bank hash)
  function void hash_place(longint a, output int unsigned b, output int unsigned s);
    logic        [LA_BITS-1:0] l;
    int unsigned               bb;
    int unsigned               sw;
    l  = LA_BITS'(a >> 6);
    bb = $clog2(env.cfg.num_banks);
    sw = $clog2(env.cfg.sets_per_bank);
    b  = 0;
    // bit j of the bank: the XOR of every line address bit whose index is j modulo bb
    for (int unsigned i = 0; i < LA_BITS && bb != 0; i++) begin
      if (l[i]) b ^= 1 << (i % bb);
    end
    s = int'((l >> bb) & ((LA_BITS'(1) << sw) - 1));
  endfunction

  // Line of bank b, set s and tag t, its place checked against the bank hash
  function longint case_line(int unsigned b, int unsigned s, longint t, string what);
    longint      a;
    int unsigned hb;
    int unsigned hs;
    a = la(b, s, t);
    hash_place(a, hb, hs);
    expect_true(hb == b && hs == s, $sformatf(
                "%s: line %010h in bank %0d, set %0d by the bank hash (bank %0d, set %0d chosen)",
                what,
                a,
                hb,
                hs,
                b,
                s
                ));
    return a;
  endfunction

  // Line a installed clean by a whole-line DMA read, OKAY with memory's bytes
  task install(longint a, string what, output bit ok);
    logic   [511:0] got;
    logic   [  1:0] r   [8];
    longint         lat;
    model_agrees(a, mem_line(a), what);
    dma_read_bounded(a, OP_LIMIT, got, r, lat, ok, {what, ": install read"});
    if (!ok) return;
    all_okay(r, {what, ": install read"});
    line_is(got, mem_line(a), {what, ": install read against the memory data"});
  endtask

  // The one uncorrectable clean line of a case: line x of set s (tag t) in bank b, installed
  // whole, an error injected into word UE_WORD (way: the way that took it), the log cleared
  task ue_line(int unsigned b, int unsigned s, longint t, string what, output longint x,
               output int unsigned way, output bit ok);
    x = case_line(b, s, t, what);
    gib_dv_log::info(name, $sformatf("%s: line %010h (bank %0d, set %0d)", what, x, b, s));
    install(x, what, ok);
    if (!ok) return;
    inject_ue(x, b, s, what, way, ok);
    if (!ok) return;
    env.cycles(20);
    ue_log_clear(what);
  endtask

  // The line image of a whole-line read
  function logic [511:0] txn_line(gib_dv_agents_pkg::gib_axi_txn t);
    logic [511:0] d;
    d = '0;
    for (int unsigned n = 0; n < t.beats() && n < t.rdata.size(); n++) begin
      for (int unsigned l = t.lane_lo(n); l <= t.lane_hi(n); l++) begin
        d[8*int'(t.byte_addr(n, l)&63)+:8] = t.rdata[n][8*l+:8];
      end
    end
    return d;
  endfunction

  // ---- reads, bounds and recovery ----------------------------------------------------------
  function gib_dv_agents_pkg::gib_axi_txn rd_beat(int unsigned p, longint a, logic [7:0] id);
    gib_dv_agents_pkg::gib_axi_txn t;
    t = env.seq.make(1'b0, a, 0, BEAT_SIZE, gib_dv_agents_pkg::gib_axi_txn::INCR, id);
    env.masters[p].issue(t);
    return t;
  endfunction

  function gib_dv_agents_pkg::gib_axi_txn rd_fixed(int unsigned p, longint a, logic [7:0] id);
    gib_dv_agents_pkg::gib_axi_txn t;
    t = env.seq.make(1'b0, a, FIXED_BEATS - 1, BEAT_SIZE, gib_dv_agents_pkg::gib_axi_txn::FIXED,
                     id);
    env.masters[p].issue(t);
    return t;
  endfunction

  function gib_dv_agents_pkg::gib_axi_txn rd_line(int unsigned p, longint a, logic [7:0] id);
    gib_dv_agents_pkg::gib_axi_txn t;
    t = env.seq.line(1'b0, a, id);
    env.masters[p].issue(t);
    return t;
  endfunction

  // Every burst of ts answered within case_limit cycles of cycle t0 (env.cyc, their issue);
  // lat: the cycles from t0
  task answered(gib_dv_agents_pkg::gib_axi_txn ts[$], longint t0, string what, output longint lat,
                output bit ok);
    int unsigned ndone;
    longint      left;
    left = longint'(case_limit) - (env.cyc - t0);
    if (left < 0) left = 0;
    wait_answered(ts, int'(left), ndone, lat);
    lat = env.cyc - t0;
    ok  = (ndone == ts.size());
    expect_true(ok, $sformatf(
                "%s: %0d of %0d requests answered after %0d cycles (limit %0d)",
                what,
                ndone,
                ts.size(),
                lat,
                case_limit
                ));
  endtask

  // After a case: memory latency back to the defaults; a case that left requests unanswered
  // has failed, and both resets then clear the cache and the agents (the model adopts the
  // memory image, lines dirty in the cache being lost), so that the next case can be judged
  task case_close(string what);
    env.mem.set_latency(RD_LAT_MIN, RD_LAT_MAX, WR_LAT_MIN, WR_LAT_MAX);
    if (env.all_idle()) return;
    foreach (env.masters[p])
      if (!env.masters[p].idle()) gib_dv_log::info(name, {what, ": ", env.masters[p].state()});
    gib_dv_log::info(name, $sformatf("%s: requests left unanswered; cache reset", what));
    env.reset(RESET_CYCLES, 1'b1);
    foreach (env.masters[p]) check(env.masters[p].idle(), {what, ": port not cleared by reset"});
    prefetch_off();
  endtask

  // ---- checks ----------------------------------------------------------------------------
  function void one_fetch(longint a, int unsigned r0, string what);
    expect_true(mem_reads(a) - r0 == 1, $sformatf(
                "%s: %0d memory reads of line %010h since the injection, expected 1 (the refetch)",
                what,
                mem_reads(
                    a
                ) - r0,
                a
                ));
  endfunction

  // The uncorrectable log holds the first of the lines xs (ways ws, bank b) that met the word
  task ue_logged_any(longint xs[$], int unsigned ws[$], int unsigned b, string what);
    logic        [31:0] lo;
    logic        [31:0] hi;
    int unsigned        k;
    reg_rd(err_reg(K_ECC_UNCORR, 1), lo);
    reg_rd(err_reg(K_ECC_UNCORR, 2), hi);
    k = 0;
    foreach (xs[i]) if (lo == {xs[i][31:6], 6'd0} && hi == {24'd0, xs[i][39:32]}) k = i;
    ue_logged(xs[k], b, ws[k], what);
  endtask

  // Starts a clean by address range of the line set by maint_range_line
  task clean_start(string what);
    logic [31:0] rd;
    bit          err;
    xfer(1'b1, R_MAINT_CMD, 32'h8000_0000 | 32'(MAINT_KIND_RANGE << 4) | 32'(MAINT_OP_CLEAN), 4'hf,
         rd, err);
    expect_true(!err, $sformatf("%s: clean by range started (PSLVERR %0d)", what, err));
  endtask

  // MAINT_STATUS polled until DONE, for at most n cycles from cycle t0 (env.cyc); st: the last
  // status read, lat: the cycles from t0 to it
  task clean_wait(longint t0, int unsigned n, output logic [31:0] st, output longint lat);
    bit err;
    do begin
      xfer(1'b0, R_MAINT_STATUS, '0, 4'h0, st, err);
      check(!err, "MAINT_STATUS read answered PSLVERR");
      lat = env.cyc - t0;
    end while (!st[ST_DONE] && lat < n);
  endtask

  function void status_is(logic [31:0] st, longint lat, bit wrote, string what);
    expect_true(st[ST_DONE] && !st[ST_ERROR] && st[ST_WROTE] == wrote, $sformatf(
                {
                  "%s: MAINT_STATUS %08h %0d cycles after the start (limit %0d): expected DONE, ",
                  "ERROR 0, WROTE %0d"
                },
                what,
                st,
                lat,
                case_limit,
                wrote
                ));
  endfunction

  // ---- case 1: two uncorrectable lines of one set ---------------------------------------------
  task case_two_lines(int unsigned b, string what);
    gib_dv_agents_pkg::gib_axi_txn         ts     [$];
    longint                                xs     [$];
    int unsigned                           ws     [$];
    logic                          [511:0] exp    [$];
    int unsigned                           r0     [$];
    int unsigned                           ln     [$];
    int unsigned                           way;
    int unsigned                           rounds;
    int unsigned                           dp;
    int unsigned                           nreq;
    longint                                t0;
    longint                                lat;
    bit                                    ok;
    for (int unsigned k = 0; k < 2; k++) begin
      xs.push_back(case_line(b, SET_TWO, TAG_TWO + k, what));
      exp.push_back(mem_line(xs[k]));
      gib_dv_log::info(name, $sformatf(
                       "%s: line %0d %010h (bank %0d, set %0d)", what, k, xs[k], b, SET_TWO));
      install(xs[k], what, ok);
      if (!ok) return;
      // the second line's error is offered to every way but the first line's
      inject_ue(xs[k], b, SET_TWO, what, way, ok, (k == 0) ? -1 : int'(ws[0]));
      if (!ok) return;
      ws.push_back(way);
    end
    env.cycles(20);
    ue_log_clear(what);
    foreach (xs[k]) r0.push_back(mem_reads(xs[k]));
    // Two IDs a round on every port and the two FIXED reads' IDs on the DMA port fit the ports'
    // ID tables, so that no read waits at AR for an ID entry
    rounds = (env.cfg.ids_tracked - 2) / 2;
    if (rounds > ROUNDS_MAX) rounds = ROUNDS_MAX;
    if (rounds < 1) rounds = 1;
    dp = dma_port();
    t0 = env.cyc;
    ts.push_back(rd_fixed(dp, xs[0] + FIXED_OFF, ID_FIXED));
    ln.push_back(0);
    for (int unsigned r = 0; r < rounds; r++) begin
      for (int unsigned p = 0; p < env.np; p++) begin
        for (int unsigned k = 0; k < 2; k++) begin
          ts.push_back(rd_beat(p, xs[k] + UE_OFF, ID_SINGLE + 8'(ts.size())));
          ln.push_back(k);
        end
      end
    end
    ts.push_back(rd_fixed(dp, xs[1] + FIXED_OFF, ID_FIXED + 8'd1));
    ln.push_back(1);
    nreq = 2 * FIXED_BEATS + 2 * rounds * env.np;
    gib_dv_log::info(name, $sformatf(
                     "%s: %0d bursts (%0d line requests): %0d single-beat reads of each line, %s",
                     what,
                     ts.size(),
                     nreq,
                     rounds * env.np,
                     "and a FIXED read of each"
                     ));
    answered(ts, t0, what, lat, ok);
    if (!ok) begin
      foreach (xs[k])
      gib_dv_log::info(
          name, $sformatf(
          "%s: %0d memory reads of line %0d since the injection", what, mem_reads(xs[k]) - r0[k], k
          ));
      return;
    end
    foreach (ts[i])
      beats_are(
          ts[i], exp[ln[i]], $sformatf(
          "%s: read %0d (port %0d, line %0d, %0d beats)", what, i, ts[i].port, ln[i], ts[i].beats()
          ));
    foreach (xs[k]) one_fetch(xs[k], r0[k], $sformatf("%s: line %0d", what, k));
    env.cycles(20);
    ue_logged_any(xs, ws, b, what);
    ue_count_le(nreq, what, 2);
    foreach (xs[k]) model_agrees(xs[k], exp[k], {what, ": after the reads"});
  endtask

  // ---- case 2: no MSHR free for the refetch -------------------------------------------------
  task case_mshrs_held(int unsigned b, string what);
    gib_dv_agents_pkg::gib_axi_txn tf      [$];
    gib_dv_agents_pkg::gib_axi_txn tu      [$];
    gib_dv_agents_pkg::gib_axi_txn ts      [$];
    longint                        f       [$];
    int unsigned                   rf0     [$];
    int unsigned                   way;
    int unsigned                   r0;
    int unsigned                   nm;
    int unsigned                   nseen;
    int unsigned                   nacc;
    longint                        t_first;
    longint                        t_acc;
    longint                        t0;
    longint                        x;
    longint                        lat;
    bit                            ok;
    nm = env.cfg.mshrs_per_bank;
    ue_line(b, SET_MSHR, TAG_MSHR, what, x, way, ok);
    if (!ok) return;
    gib_dv_log::info(name, $sformatf("%s: %0d misses", what, nm));
    r0 = mem_reads(x);
    // One miss per MSHR, each in a set of its own after the line's; a port's misses share an
    // ID (its first UE read's), so that the smallest configuration's ID tables take them all
    for (int unsigned j = 0; j < nm; j++) begin
      f.push_back(case_line(b, SET_MSHR + 1 + j, TAG_MSHR + 1 + j, what));
      rf0.push_back(mem_reads(f[j]));
    end
    env.mem.set_latency(MISS_LAT, MISS_LAT, WR_LAT_MIN, WR_LAT_MAX);
    for (int unsigned j = 0; j < nm; j++) tf.push_back(rd_line(j % env.np, f[j], ID_MISS));
    // Every miss at memory (each has its MSHR until its fill, MISS_LAT cycles after its AR)
    t0      = env.cyc;
    t_first = -1;
    nseen   = 0;
    while (nseen < nm && env.cyc - t0 < case_limit) begin
      env.cycles(1);
      nseen = 0;
      foreach (f[j]) if (mem_reads(f[j]) > rf0[j]) nseen++;
      if (nseen != 0 && t_first < 0) t_first = env.cyc;
    end
    expect_true(
        nseen == nm, $sformatf(
        "%s: %0d of %0d misses reached memory within %0d cycles", what, nseen, nm, env.cyc - t0));
    t0 = env.cyc;
    for (int unsigned i = 0; i < N_READS; i++)
      tu.push_back(rd_line(i % env.np, x, ID_MISS + 8'(i / env.np)));
    nacc = 0;
    while (nacc < N_READS && env.cyc - t0 < case_limit) begin
      env.cycles(1);
      nacc = 0;
      foreach (tu[i]) if (tu[i].t_addr >= 0) nacc++;
    end
    t_acc = env.cyc;
    expect_true(nacc == N_READS && t_first >= 0 && t_acc - t_first + REFETCH_MARGIN < MISS_LAT,
                $sformatf(
                {
                  "%s: premise: %0d of %0d reads of the line accepted %0d cycles after the ",
                  "first miss reached memory (fills after %0d, margin %0d): every MSHR held"
                },
                what,
                nacc,
                N_READS,
                t_acc - t_first,
                MISS_LAT,
                REFETCH_MARGIN
                ));
    // The refetch's own fetch comes only after a fill: the default latency again
    env.mem.set_latency(RD_LAT_MIN, RD_LAT_MAX, WR_LAT_MIN, WR_LAT_MAX);
    ts = {tf, tu};
    answered(ts, t0, what, lat, ok);
    if (!ok) begin
      gib_dv_log::info(
          name, $sformatf(
          "%s: %0d memory reads of the line since the injection", what, mem_reads(x) - r0));
      return;
    end
    foreach (tf[j])
      beats_are(tf[j], mem_line(f[j]), $sformatf("%s: miss %0d (port %0d)", what, j, tf[j].port));
    foreach (f[j])
      expect_true(
          mem_reads(f[j]) - rf0[j] == 1, $sformatf(
          "%s: %0d memory reads of miss %0d's line, expected 1", what, mem_reads(f[j]) - rf0[j], j
          ));
    foreach (tu[i])
      beats_are(tu[i], mem_line(x), $sformatf("%s: read %0d (port %0d)", what, i, tu[i].port));
    one_fetch(x, r0, what);
    env.cycles(20);
    ue_logged(x, b, way, what);
    ue_count_le(N_READS, what);
    model_agrees(x, mem_line(x), {what, ": after the reads"});
  endtask

  // ---- case 3: a clean by range while reads wait for the refetch ----------------------------
  task case_maint_clean(int unsigned b, string what);
    gib_dv_agents_pkg::gib_axi_txn        ts    [$];
    int unsigned                          way;
    int unsigned                          r0;
    int unsigned                          w0;
    int unsigned                          ndone;
    longint                               x;
    longint                               t0;
    longint                               lat;
    longint                               mlat;
    logic                          [31:0] st;
    bit                                   ok;
    ue_line(b, SET_MAINT, TAG_MAINT, what, x, way, ok);
    if (!ok) return;
    maint_range_line(x, what);
    r0 = mem_reads(x);
    w0 = mem_writes(x);
    // The refetch's fetch takes MISS_LAT cycles, so the reads still wait when the command starts
    env.mem.set_latency(MISS_LAT, MISS_LAT, WR_LAT_MIN, WR_LAT_MAX);
    for (int unsigned i = 0; i < N_READS; i++)
      ts.push_back(rd_beat(i % env.np, x + UE_OFF, ID_MAINT + 8'(i)));
    t0 = env.cyc;
    clean_start(what);
    ndone = 0;
    foreach (ts[i]) if (ts[i].t_done >= 0) ndone++;
    expect_true(ndone == 0, $sformatf(
                "%s: premise: %0d of %0d reads answered when the clean started (%0d cycles)",
                what,
                ndone,
                N_READS,
                env.cyc - t0
                ));
    clean_wait(t0, case_limit, st, mlat);
    status_is(st, mlat, 1'b0, what);
    answered(ts, t0, what, lat, ok);
    gib_dv_log::info(name, $sformatf(
                     "%s: DONE read %0d cycles after the reads' issue; reads answered by %0d",
                     what,
                     mlat,
                     env.cyc - t0
                     ));
    if (!ok) begin
      gib_dv_log::info(
          name, $sformatf(
          "%s: %0d memory reads of the line since the injection", what, mem_reads(x) - r0));
      return;
    end
    foreach (ts[i])
      beats_are(ts[i], mem_line(x), $sformatf("%s: read %0d (port %0d)", what, i, ts[i].port));
    one_fetch(x, r0, what);
    expect_true(mem_writes(x) == w0, $sformatf(
                "%s: %0d memory writes of the clean line, expected none", what, mem_writes(x) - w0
                ));
    env.cycles(20);
    ue_logged(x, b, way, what);
    ue_count_le(N_READS, what);
    model_agrees(x, mem_line(x), {what, ": after the reads"});
  endtask

  // ---- case 4: a partial write and reads together --------------------------------------------
  task case_write_race(int unsigned b, string what);
    gib_dv_agents_pkg::gib_axi_txn         ts   [$];
    gib_dv_agents_pkg::gib_axi_txn         tw;
    int unsigned                           way;
    int unsigned                           r0;
    int unsigned                           w0;
    int unsigned                           wp;
    int unsigned                           nnew;
    int unsigned                           nbad;
    longint                                x;
    longint                                t0;
    longint                                lat;
    longint                                mlat;
    logic                          [511:0] old;
    logic                          [511:0] nw;
    logic                          [511:0] got;
    logic                          [  1:0] r    [8];
    logic                          [ 63:0] v;
    logic                          [ 31:0] st;
    bit                                    ok;
    ue_line(b, SET_WRITE, TAG_WRITE, what, x, way, ok);
    if (!ok) return;
    old = mem_line(x);
    v   = rnd64();
    nw  = merge(old, 512'(v) << (8 * WR_OFF), 64'hFF << WR_OFF);
    r0  = mem_reads(x);
    w0  = mem_writes(x);
    wp  = dma_port();
    tw  = mk8(1'b1, x + WR_OFF, v, ID_WRITE, 1'b0);
    t0  = env.cyc;
    env.masters[wp].issue(tw);
    ts.push_back(tw);
    for (int unsigned p = 0; p < env.np; p++) begin
      if (p == wp) continue;
      for (int unsigned k = 0; k < 2; k++) ts.push_back(rd_line(p, x, ID_WRITE_RD + 8'(k)));
    end
    answered(ts, t0, what, lat, ok);
    if (!ok) begin
      gib_dv_log::info(name, $sformatf(
                       "%s: write %s; %0d memory reads of the line since the injection",
                       what,
                       done_str(
                           tw.t_done >= 0, "answered"
                       ),
                       mem_reads(
                           x
                       ) - r0
                       ));
      return;
    end
    expect_true(tw.bresp == RESP_OKAY, $sformatf(
                "%s: write of %016h at %010h: BRESP %0d", what, v, x + WR_OFF, tw.bresp));
    // Each read is one line request, performed before or after the write (one order of the
    // line's accesses, Ordering chapter); the scoreboard checks that order against the model
    nnew = 0;
    for (int unsigned i = 1; i < ts.size(); i++) begin
      got  = txn_line(ts[i]);
      nbad = 0;
      for (int unsigned n = 0; n < ts[i].rresp.size(); n++) begin
        if (ts[i].rresp[n] != RESP_OKAY) nbad++;
      end
      if (got == nw) nnew++;
      expect_true(nbad == 0 && (got == old || got == nw), $sformatf(
                  {
                    "%s: read %0d (port %0d): %0d beats not OKAY; bytes [16, 24) %016h, ",
                    "[40, 48) %016h, expected memory's %016h and the old %016h or the written %016h"
                  },
                  what,
                  i,
                  ts[i].port,
                  nbad,
                  bytes8(
                      got, UE_OFF
                  ),
                  bytes8(
                      got, WR_OFF
                  ),
                  bytes8(
                      old, UE_OFF
                  ),
                  bytes8(
                      old, WR_OFF
                  ),
                  v
                  ));
    end
    gib_dv_log::info(name, $sformatf(
                     "%s: %0d of %0d reads saw the write, answered within %0d cycles",
                     what,
                     nnew,
                     ts.size() - 1,
                     lat
                     ));
    dma_read_bounded(x, OP_LIMIT, got, r, lat, ok, {what, ": read after the write's B"});
    if (!ok) return;
    all_okay(r, {what, ": read after the write's B"});
    line_is(got, nw, {what, ": read after the write's B"});
    one_fetch(x, r0, what);
    maint_range_line(x, what);
    t0 = env.cyc;
    clean_start(what);
    clean_wait(t0, case_limit, st, mlat);
    status_is(st, mlat, 1'b1, {what, ": clean after the write"});
    got = '0;
    for (int unsigned i = 0; i < 64; i++) got[8*i+:8] = env.mem.peek(x + i);
    line_is(got, nw, {what, ": memory after the clean"});
    expect_true(
        mem_writes(x) - w0 == 1, $sformatf(
        "%s: %0d memory writes of the line by the clean, expected 1", what, mem_writes(x) - w0));
    env.cycles(20);
    ue_logged(x, b, way, what);
    ue_count_le(ts.size(), what);
    model_agrees(x, nw, {what, ": after the clean"});
  endtask

  virtual task run();
    string what;
    prefetch_off();
    what = "two uncorrectable lines of one set read at once";
    case_start();
    case_two_lines(0, what);
    case_close(what);
    case_end(what);
    what = "refetch with every MSHR of its bank held";
    case_start();
    case_mshrs_held(1 % env.cfg.num_banks, what);
    case_close(what);
    case_end(what);
    what = "clean by range while reads wait for the refetch";
    case_start();
    case_maint_clean(2 % env.cfg.num_banks, what);
    case_close(what);
    case_end(what);
    what = "partial write and reads together";
    case_start();
    case_write_race(3 % env.cfg.num_banks, what);
    case_close(what);
    case_end(what);
  endtask
endclass
