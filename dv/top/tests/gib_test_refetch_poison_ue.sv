// gib_test_refetch_poison_ue: FIXED reads (one line request per beat: Slave port chapter, Read
//   splitter) and single-beat reads from every port over a clean line whose word 2 the cache
//   holds poisoned (Errors chapter, Poison encoding: a line cleaned with a poisoned word stays
//   valid and clean holding it; Error table, uncorrectable, clean line: served from a fresh copy).
//
// Function: each case after a reset, prefetcher off, SNP_CTRL.EN = 1 (port 0 to its L1 model):
//   L1 0 stores 8 bytes into word 2 of the line (ReadUnique, UniqueDirty); the DMA port reads
//   word 6 (ReadOnce): its ReadClean snoop takes the L1's dirty line with CDPOISON on word 2 and
//   the L1 keeps no copy; a clean by address range of the line alone (DONE, ERROR, WROTE)
//   writes it back with WUSER poison on word 2 only; the memory model's poison flag of that
//   word is cleared (its data kept); ERR_CLEAR = 0x3F3F. Then a FIXED read of 8, 2 or 4 beats
//   (ARSIZE 3, at byte 16) from the DMA port, or eight single-beat reads of word 2 from the
//   ports in turn (distinct IDs, in one cycle; port 0 given back to its AXI agent). Checks:
//   every read answered within POISON_LIMIT cycles (else the case fails and the next case
//   starts from a reset), every beat OKAY with the line's memory bytes, one memory read of the
//   line after its clean, the uncorrectable log (bank, word 2, poison syndrome, line) and
//   count; then the flush, a whole-cache clean and memory against the golden image.
// Latency, handshakes: one case at a time; the reads of a case are issued at once. A reset
//   between cases drops reads a hung bank left, so each case runs on its own.
class gib_test_refetch_poison_ue extends gib_test_refetch_fixed_ue;
  // An answer needs the lookups, one refetch through the scrub queue, one memory fetch (20 to
  // 60 cycles and 2 or 8 beats), the fill, and the other beats' replays or hits behind it, then
  // at most 8 R beats at 90% RREADY: under 500 cycles. 5,000 leaves a factor of ten, and a hang
  // fails here, long before the watchdog (3,000,000 cycles) or the suite's time-out
  localparam int unsigned POISON_LIMIT = 5000;
  localparam int unsigned POISON_OFF = 8 * UE_WORD;  // byte 16: the poisoned word 2
  localparam int unsigned RO_OFF = 48;  // the ReadOnce that snoops reads word 6 (bytes 48 to 55)
  localparam int unsigned BEAT_SIZE = 3;  // ARSIZE of every read: 8 bytes
  localparam int unsigned SB_READS = 8;  // reads of the single-beat case
  localparam int unsigned MAINT_POLLS = 2000;  // MAINT_STATUS reads before a clean fails
  localparam int unsigned RESET_CYCLES = 20;
  localparam int unsigned K_ECC_UNCORR_VICT = 2;
  localparam int unsigned K_SNP_POISON = 2;  // SNP_ERR_LOG.KIND of poisoned snoop data
  localparam logic [7:0] SYN_POISON = 8'h03;  // ECC_POISON_MASK (Errors chapter)
  localparam logic [31:0] ERR_CLEAR_ALL = 32'h0000_3F3F;  // every log and counter
  localparam logic [31:0] INFO_MASK = 32'h80FF_0703;  // ERR_INFO VALID, SYNDROME, WORD, BANK
  localparam logic [4:0] MST_EXP = 5'b01110;  // MAINT_STATUS: DONE, ERROR, WROTE
  localparam int unsigned MAIN_BANKS = 4;
  // The line of the FIXED cases (X) and of the single-beat case, per configuration, and the
  // banks they were chosen for
  localparam longint MAIN_X = 40'h00_1582_36C0;
  localparam longint MAIN_XB = 40'h00_1580_3440;
  localparam longint SMALL_X = 40'h00_02B0_5B40;
  localparam longint SMALL_XB = 40'h00_02B0_1A40;
  localparam int unsigned MAIN_X_BANK = 2;
  localparam int unsigned SMALL_X_BANK = 0;
  localparam int unsigned XB_BANK = 0;
  // Case kinds
  localparam int unsigned K_FIXED = 0;
  localparam int unsigned K_SINGLE = 1;

  bit l1_started;  // port 0's L1 model runs (enable_l1 forks it once)

  function new(gib_tb_env env_i);
    super.new(env_i);
    name       = "refetch_poison_ue";
    l1_started = 1'b0;
  endfunction

  // Bank of byte address a by the specification's hash (Architecture chapter, Address fields
  // and the bank hash): bit j is the XOR of every line address bit i with i mod BB = j
  function int unsigned spec_bank(longint a);
    int unsigned bb;
    int unsigned b;
    longint      l;
    bb = $clog2(env.cfg.num_banks);
    b  = 0;
    l  = a >> 6;
    if (bb == 0) return 0;
    for (int unsigned i = 0; i < gib_pkg::LINE_ADDR_W; i++) b ^= int'((l >> i) & 1) << (i % bb);
    return b;
  endfunction

  // The memory model's bytes of line x
  function logic [511:0] memory_line(longint x);
    logic [511:0] d;
    for (int unsigned k = 0; k < 64; k++) d[8*k+:8] = env.mem.peek((x & ~longint'(63)) + k);
    return d;
  endfunction

  // Waits at most n cycles for every read of ts; ok when all are answered
  task reads_bounded(gib_dv_agents_pkg::gib_axi_txn ts[$], int unsigned n, string what,
                     output bit ok);
    int unsigned ndone;
    longint      lat;
    wait_answered(ts, n, ndone, lat);
    ok = (ndone == ts.size());
    expect_true(
        ok, $sformatf(
        "%s: %0d of %0d reads answered after %0d cycles (limit %0d)", what, ndone, ts.size(), lat, n
        ));
  endtask

  // Log of kind k: VALID, bank b, word 2, the poison syndrome, line x
  task poison_logged(int unsigned k, longint x, int unsigned b, string what);
    logic [31:0] info;
    logic [31:0] lo;
    logic [31:0] hi;
    logic [31:0] exp;
    reg_rd(err_reg(k, 0), info);
    reg_rd(err_reg(k, 1), lo);
    reg_rd(err_reg(k, 2), hi);
    exp = 32'h8000_0000 | (32'(SYN_POISON) << 16) | (32'(UE_WORD) << 8) | 32'(b);
    expect_true((info & INFO_MASK) == exp && lo == {x[31:6], 6'd0} && hi == {24'd0, x[39:32]},
                $sformatf(
                "%s: log of kind %0d ERR_INFO %08h, address %08h_%08h; expected VALID, %s %0d, %s",
                what,
                k,
                info,
                hi,
                lo,
                "bank",
                b,
                $sformatf(
                    "word %0d, syndrome %02h, line %010h", UE_WORD, SYN_POISON, x
                )
                ));
  endtask

  // Clean by address range of line x alone, polled until DONE; st: MAINT_STATUS then
  task clean_line(longint x, string what, output logic [31:0] st);
    logic [31:0] rd;
    bit          err;
    wr_ok(R_MAINT_FIRST_LO, x[31:0] & 32'hFFFF_FFC0, what);
    wr_ok(R_MAINT_FIRST_HI, 32'(x[39:32]), what);
    wr_ok(R_MAINT_LAST_LO, x[31:0] & 32'hFFFF_FFC0, what);
    wr_ok(R_MAINT_LAST_HI, 32'(x[39:32]), what);
    xfer(1'b1, R_MAINT_CMD, 32'h8000_0000 | 32'(MAINT_KIND_RANGE << 4) | 32'(MAINT_OP_CLEAN), 4'hf,
         rd, err);
    expect_true(!err, $sformatf("%s: MAINT_CMD clean by range, PSLVERR %0d", what, err));
    maint_done_wait(MAINT_POLLS, what);
    reg_rd(R_MAINT_STATUS, st);
    wr_ok(R_MAINT_STATUS, 32'hE, {what, ": MAINT_STATUS W1C"});
  endtask

  // After reset: prefetcher off, port 0 to its L1 model, SNP_CTRL.EN = 1
  task case_setup();
    prefetch_off();
    if (!l1_started) env.enable_l1(0);
    env.l1_vif[0].active       = 1'b1;
    l1_started                 = 1'b1;
    env.l1[0].silent_evict_pct = 0;
    env.l1[0].rc_drop_pct      = 100;
    env.l1[0].cr_delay_max     = 4;
    snp_enable(4'h1);
  endtask

  // Steps 1 to 3 on line x (bank b): exp the line then (memory's bytes, word 2 the L1's); ok
  // when every step completed
  task prepare(longint x, int unsigned b, string what, output logic [511:0] exp, output bit ok);
    int unsigned                          w0;
    longint                               wa;
    logic                          [63:0] v;
    logic                          [31:0] st;
    bit                                   p;
    int unsigned                          nbad;
    gib_ace_l1_op                         o;
    gib_dv_agents_pkg::gib_axi_txn        t;
    gib_dv_agents_pkg::gib_axi_txn        ts   [$];
    v   = rnd64();
    exp = merge(memory_line(x), 512'(v) << (8 * POISON_OFF), 64'hFF << POISON_OFF);
    gib_dv_log::info(
        name, $sformatf(
        "%s: line %010h (bank %0d), L1 0 stores %016h in word %0d", what, x, b, v, UE_WORD));
    // Step 1: ReadUnique and the store, UniqueDirty
    l1_bounded(0, gib_ace_l1_op::OP_STORE, x + POISON_OFF, 8, v, OP_LIMIT, {what, ": step 1"}, o,
               ok);
    if (!ok) return;
    expect_true(env.l1[0].state_of(x) == gib_ace_l1::L1_UD, $sformatf(
                "%s: step 1: L1 0 holds the line %s, expected L1_UD", what, st_name(env.l1[0], x)));
    wait_l1(0, OP_LIMIT, {what, ": step 1 RACK"});
    // Step 2: the DMA ReadOnce of word 6 snoops L1 0, which passes its line with word 2
    // poisoned and drops it (IsShared 0)
    snap();
    env.l1[0].inj_poison_n = 1;
    env.l1[0].inj_poison_word = UE_WORD;
    t = env.seq.make(1'b0, x + RO_OFF, 0, BEAT_SIZE, gib_dv_agents_pkg::gib_axi_txn::INCR, 8'h21);
    env.masters[dma_port()].issue(t);
    ts.push_back(t);
    reads_bounded(ts, OP_LIMIT, {what, ": step 2 ReadOnce of word 6"}, ok);
    if (!ok) return;
    beats_are(t, exp, {what, ": step 2 ReadOnce of word 6"});
    expect_true(rc_since(0) == 1 && ci_since(0) == 0 && env.l1[0].inj_poison_n == 0, $sformatf(
                "%s: step 2: L1 0 received %0d ReadClean, %0d CleanInvalid, %s",
                what,
                rc_since(
                    0
                ),
                ci_since(
                    0
                ),
                done_str(
                    env.l1[0].inj_poison_n == 0, "passed CDPOISON"
                )
                ));
    expect_true(env.l1[0].state_of(x) == gib_ace_l1::L1_I, $sformatf(
                "%s: step 2: L1 0 holds the line %s, expected L1_I", what, st_name(env.l1[0], x)));
    env.cycles(20);
    check_log(1'b1, K_SNP_POISON, 0, x, {what, ": step 2"});
    // Step 3: the clean writes the line back with word 2 poisoned; the line stays in the cache
    w0                      = mem_writes(x);
    env.sb.expect_no_poison = 1'b0;
    clean_line(x, {what, ": step 3 clean by range"}, st);
    env.sb.expect_no_poison = 1'b1;
    expect_true(
        st[4:0] == MST_EXP, $sformatf(
        "%s: step 3: MAINT_STATUS %08h, expected DONE, ERROR and WROTE (%02h)", what, st, MST_EXP));
    expect_true(mem_writes(x) - w0 == 1, $sformatf(
                "%s: step 3: %0d memory writes of the line, expected 1", what, mem_writes(x) - w0));
    nbad = 0;
    for (int unsigned w = 0; w < 8; w++) begin
      wa = (x >> 3) + w;
      p  = env.mem.img.poison.exists(wa) && env.mem.img.poison[wa];
      if (p != (w == UE_WORD)) nbad++;
    end
    expect_true(nbad == 0, $sformatf(
                "%s: step 3: WUSER poison on %0d words other than expected (word %0d alone)",
                what,
                nbad,
                UE_WORD
                ));
    line_is(memory_line(x), exp, {what, ": step 3: memory after the clean"});
    poison_logged(K_ECC_UNCORR_VICT, x, b, {what, ": step 3"});
    // A RAM word gone bad while memory holds good data: the flag goes, the data stays
    env.mem.img.poison[(x+POISON_OFF)>>3] = 1'b0;
    wr_ok(R_ERR_CLEAR, ERR_CLEAR_ALL, {what, ": ERR_CLEAR"});
    model_agrees(x, exp, what);
  endtask

  // One case from reset: steps 1 to 3 on line x, then its reads (step 4), all presented at
  // once: a FIXED read of nb beats from the DMA port (k = K_FIXED) or nb single-beat reads from
  // the ports in turn (k = K_SINGLE)
  task poison_case(int unsigned k, int unsigned nb, longint x, string what);
    gib_dv_agents_pkg::gib_axi_txn         ts  [ $];
    gib_dv_agents_pkg::gib_axi_txn         t;
    int unsigned                           b;
    int unsigned                           r0;
    int unsigned                           p;
    int unsigned                           ard [];
    logic                          [511:0] exp;
    bit                                    ok;
    case_start();
    case_setup();
    b = spec_bank(x);
    expect_true(b == env.bank_of_addr(x), $sformatf(
                "%s: line %010h in bank %0d by the specification's hash, %0d by gib_pkg::bank_of",
                what,
                x,
                b,
                env.bank_of_addr(
                    x
                )
                ));
    prepare(x, b, {what, ": preparation"}, exp, ok);
    if (!ok) begin
      stuck_bank[b] = 1'b1;
      expect_true(0, $sformatf("%s: reads not run, the preparation did not complete", what));
      case_end(what);
      return;
    end
    // Port 0 reads as a plain AXI master: its L1 holds no line and waits for nothing (after
    // the ReadClean the directory marks no port)
    if (k == K_SINGLE) env.l1_vif[0].active = 1'b0;
    // ARVALID in the cycle after the issue on every port
    ard = new[env.masters.size()];
    foreach (env.masters[q]) begin
      ard[q]                      = env.masters[q].ar_delay_max;
      env.masters[q].ar_delay_max = 0;
    end
    r0 = mem_reads(x);
    for (int unsigned i = 0; i < ((k == K_FIXED) ? 1 : nb); i++) begin
      if (k == K_FIXED) begin
        t = env.seq.make(1'b0, x + POISON_OFF, nb - 1, BEAT_SIZE,
                         gib_dv_agents_pkg::gib_axi_txn::FIXED, 8'h0E);
        p = dma_port();
      end else begin
        t = env.seq.make(1'b0, x + POISON_OFF, 0, BEAT_SIZE, gib_dv_agents_pkg::gib_axi_txn::INCR,
                         8'(i));
        p = i % env.masters.size();
      end
      env.masters[p].issue(t);
      ts.push_back(t);
    end
    reads_bounded(ts, POISON_LIMIT, what, ok);
    foreach (env.masters[q]) env.masters[q].ar_delay_max = ard[q];
    if (!ok) begin
      stuck_bank[b] = 1'b1;
      gib_dv_log::info(name, $sformatf(
                       "%s: bank %0d left with reads unanswered, %0d memory reads of the %s",
                       what,
                       b,
                       mem_reads(
                           x
                       ) - r0,
                       "line since its clean"
                       ));
      foreach (ts[i])
      if (ts[i].t_done < 0)
        gib_dv_log::info(name, $sformatf(
                         "%s: read %0d unanswered, port %0d: %s",
                         what,
                         i,
                         ts[i].port,
                         env.masters[ts[i].port].state()
                         ));
      case_end(what);
      return;
    end
    foreach (ts[i])
      beats_are(ts[i], exp, $sformatf("%s: read %0d (port %0d)", what, i, ts[i].port));
    expect_true(mem_reads(x) - r0 == 1, $sformatf(
                "%s: %0d memory reads of the line since its clean, expected 1 (the fresh copy)",
                what,
                mem_reads(
                    x
                ) - r0
                ));
    env.cycles(20);
    poison_logged(K_ECC_UNCORR, x, b, what);
    ue_count_le(nb, what);
    model_agrees(x, exp, {what, ": after the reads"});
    case_end(what);
  endtask

  // A reset ends the previous case: the reads a hung bank left are dropped with it
  task next_case();
    env.reset(RESET_CYCLES, 1'b1);
    stuck_bank.delete();
  endtask

  virtual task run();
    bit          is_main;
    longint      xa;
    longint      xb;
    int unsigned xbank;
    is_main = (env.cfg.num_banks == MAIN_BANKS);
    xa      = is_main ? MAIN_X : SMALL_X;
    xb      = is_main ? MAIN_XB : SMALL_XB;
    xbank   = is_main ? MAIN_X_BANK : SMALL_X_BANK;
    expect_true(spec_bank(xa) == xbank && spec_bank(xb) == XB_BANK, $sformatf(
                "lines %010h and %010h in banks %0d and %0d by the specification's hash %s",
                xa,
                xb,
                spec_bank(
                    xa
                ),
                spec_bank(
                    xb
                ),
                $sformatf(
                    "(%0d and %0d intended)", xbank, XB_BANK
                )
                ));
    poison_case(K_FIXED, 8, xa, "FIXED read of 8 beats over the poisoned word");
    next_case();
    poison_case(K_FIXED, 2, xa, "FIXED read of 2 beats over the poisoned word");
    next_case();
    poison_case(K_FIXED, 4, xa, "FIXED read of 4 beats over the poisoned word");
    next_case();
    poison_case(K_SINGLE, SB_READS, xb, $sformatf(
                "%0d single-beat reads from the ports in turn over the poisoned word", SB_READS));
    if (stuck_bank.size() != 0) begin
      next_case();
      case_setup();
    end
    end_of_test();
  endtask
endclass
