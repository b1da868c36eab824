// gib_test_recount_parity: a suspect dirty-line count and a whole-cache clean with a cache-as-RAM
//   window active (Bank chapter, Events, status and power; Errors chapter, note 2; Way lockdown
//   and cache-as-RAM chapter, Maintenance, Release; power controller specification, Quiesce
//   sequence and Timing of QACCEPTn on a clean idle cache).
//
// Function: two ways locked; a window (one way's capacity) whose lines of every set of the
//   banks below bank P = NUM_BANKS / 2 are written (dirty window lines); ordinary dirty lines
//   in a few sets of every bank but P. In bank P a clean ordinary line (way 0: the lowest
//   invalid unlocked way) gets a one-bit tag error through the injection backdoor; a read
//   finds it (a miss: one memory read; ERR_TAG_PARITY logged with bank P, way 0 and the line,
//   count 1; IRQ_RAW bit 3), and PWR_STATUS.CLEAN of P falls although P holds no dirty line.
//   A whole-cache clean with the window active (DONE, WROTE, no ERROR, no LOCKED) writes each
//   ordinary line once and no window line; a sweep with a window active never recounts, so
//   CLEAN then reads 0 in every bank with window lines and in P (still suspect), 1 in the
//   others (exact count, nothing dirty). The window is released keeping its lines; a second
//   whole-cache clean writes each window line once (memory holds its data) and recounts:
//   CLEAN reads 1 in every bank. A clean-first quiesce then finds a clean idle cache: QACCEPTn
//   within the specification's 9 cycles (and the requirement's 64) with no memory write, and
//   the stopped state holds (every bank clean, memory equal to the model). Exit, read-back.
// Latency, handshakes: ports at full speed; Q-channel figures counted as in gib_test_pwr_base.
class gib_test_recount_parity extends gib_test_recount_base;
  localparam longint WBASE = 40'h00_5000_0000;
  localparam int unsigned PSET = 5;  // set of bank P with the tag error
  localparam int unsigned OSET0 = 16;  // first set of the ordinary dirty lines
  localparam int unsigned NOSETS = 8;

  function new(gib_tb_env env_i);
    super.new(env_i, "recount_parity");
  endfunction

  virtual task run();
    longint             lw       [$];
    longint             lo       [$];
    longint             la;
    int unsigned        lw_w0    [$];
    int unsigned        lo_w0    [$];
    logic        [15:0] lmask;
    logic        [ 3:0] wmask;
    logic        [ 3:0] exp;
    logic        [31:0] st;
    logic        [31:0] rd;
    bit                 refused;
    bit                 ok;
    bit                 accepted;
    int unsigned        pbank;
    int unsigned        r0;
    longint             fig;
    longint             w0;
    env.set_full_speed();
    env.mem.set_latency(20, 40, 10, 30);
    prefetch_off();
    lmask = top_ways(2);
    lock_ways(lmask, "lock two ways", refused);
    pbank = nb / 2;
    wmask = '0;
    for (int unsigned b = 0; b < pbank; b++) wmask[b] = 1'b1;
    // ---- dirty window lines in the banks below P, ordinary dirty lines in every bank but P
    car_on(0, WBASE, way_log2, "window");
    for (int unsigned b = 0; b < pbank; b++)
      for (int unsigned s = 0; s < ns; s++) lw.push_back(win_line(WBASE, b, s));
    write_spread(lw, "window lines", SPREAD_WAIT);
    for (int unsigned b = 0; b < nb; b++) begin
      if (b == pbank) continue;
      for (int unsigned k = 0; k < NOSETS; k++) lo.push_back(ord_line(b, OSET0 + k));
    end
    write_spread(lo, "ordinary dirty lines", SPREAD_WAIT);
    check_pwr_clean(4'(32'h1 << pbank), "dirty lines everywhere but bank P");
    // ---- a tag parity error in bank P, in an unlocked way holding a clean line
    la = ord_line(pbank, PSET, OTAG + 1);
    one(0, env.seq.line(1'b0, la, 8'h21), "read of the line that gets the tag error");
    env.cycles(50);
    par.clear_tag_log("clear of the tag parity log");
    wr_ok(R_IRQ_STATUS, 32'h1 << gib_test_parity_base::IRQ_TAG_PARITY, "clear of IRQ bit 3");
    par.inject_tag(pbank, PSET, 0, la, 1'b0, "tag error in bank P", ok);
    r0 = mem_reads(la);
    one(0, env.seq.line(1'b0, la, 8'h22), "read of the line with the tag error");
    check(mem_reads(la) == r0 + 1, $sformatf(
          "line %010h with a tag parity error: %0d memory reads, expected 1 (a miss)",
          la,
          mem_reads(
              la
          ) - r0
          ));
    par.check_tag_log(pbank, 0, la, "tag parity error in bank P");
    reg_rd(R_IRQ_RAW, rd);
    check(rd[gib_test_parity_base::IRQ_TAG_PARITY], $sformatf(
          "IRQ_RAW %08h without the tag parity bit", rd));
    check_pwr_clean(4'h0, "after the tag parity error (bank P suspect)");
    // ---- whole-cache clean with the window active
    wr_counts(lw, lw_w0);
    wr_counts(lo, lo_w0);
    maint_cmd(OP_CLEAN, KIND_ALL, "whole-cache clean with the window active", st);
    check_clean_status(st, 1'b1, "whole-cache clean with the window active");
    mem_settle("whole-cache clean with the window active");
    check_writes(lo, lo_w0, 1, "ordinary lines after the clean with the window active");
    check_mem_model(lo, "ordinary lines after the first clean");
    check_writes(lw, lw_w0, 0, "window lines after the clean with the window active");
    exp = all_banks() & ~wmask & ~4'(32'h1 << pbank);
    check_pwr_clean(exp, "after the whole-cache clean with the window active");
    // ---- release keeping the lines, then a whole-cache clean that recounts
    car_release_keep(0, 1'b0, "release keeping the lines");
    maint_cmd(OP_CLEAN, KIND_ALL, "whole-cache clean after the release", st);
    check_clean_status(st, 1'b1, "whole-cache clean after the release");
    mem_settle("whole-cache clean after the release");
    check_writes(lw, lw_w0, 1, "window lines after the clean following the release");
    check_mem_model(lw, "window lines after the release and the clean");
    check_writes(lo, lo_w0, 1, "ordinary lines after the second clean");
    check_pwr_clean(all_banks(), "after the whole-cache clean following the release");
    // ---- clean-first quiesce of a clean idle cache
    clean_first_policy();
    env.cycles(200);
    w0 = env.sb.mem_wr_bursts;
    quiesce_accept(2000, "clean-first quiesce of a clean cache", accepted, fig);
    if (accepted)
      check(fig <= QACCEPT_SPEC_MAX && fig <= QACCEPT_TARGET, $sformatf(
            "clean-first quiesce of a clean idle cache: QACCEPTn after %0d cycles, at most %0d",
            fig,
            QACCEPT_SPEC_MAX
            ));
    check(
        env.sb.mem_wr_bursts == w0, $sformatf(
        "clean-first quiesce of a clean cache wrote %0d lines to memory", env.sb.mem_wr_bursts - w0
        ));
    if (accepted) begin
      pw.check_stopped(40, "stopped after the clean-first quiesce");
      check(env.sb.mem_wr_bursts == w0, "memory written in Q_STOPPED");
      exit_quiesce("exit");
    end
    check(reads_of(lw) == 0, $sformatf("%0d memory reads of window lines", reads_of(lw)));
    env.readback(name);
    lock_ways(16'h0, "unlock", refused);
  endtask
endclass
