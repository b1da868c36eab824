// gib_test_lock_base: base class of the top-level way lockdown and cache-as-RAM tests.
//
// Function: adds to the maintenance operations base the registers of the Way lockdown and
//   cache-as-RAM chapter (LOCK_WAYS, LOCK_FILL and its window, CAR_BASE/SIZE/CTRL(n),
//   LOCK_STATUS, LOCK_ERR_*), each write checked against the chapter's rules through the
//   lockdown model (gib_ref_lock: refused LOCK_WAYS writes, window activity, release keeping or
//   discarding the lines); fetch and lock by range and INCL_LOCKED maintenance; the lock error
//   interrupt (IRQ bit 7); line lists of a region that covers every set of every bank a given
//   number of times (a region of k * way_bytes, way_bytes = banks x sets x 64, holds k lines of
//   every set); checks that a line was installed in a locked way (bank probe
//   gib_tb_maint_cov) and that lines never read memory (watched lines of the memory model);
//   the bank and set of a line by the specification's hash, written apart from the design
//   package; PWR_STATUS.CLEAN of every bank against an expected mask or a list of dirty lines;
//   full-line writes and line reads of a list spread over the ports; the thrashing traffic
//   generator.
// Latency, handshakes: APB accesses one at a time; model updates after the APB write's
//   completion, when no access to the lines concerned is outstanding (chapter, Ordering).
class gib_test_lock_base extends gib_test_maint_ops;
  localparam logic [11:0] R_LOCK_WAYS = 12'h300;
  localparam logic [11:0] R_LOCK_FILL = 12'h304;
  localparam logic [11:0] R_LOCK_FILL_BASE_LO = 12'h308;
  localparam logic [11:0] R_LOCK_FILL_BASE_HI = 12'h30C;
  localparam logic [11:0] R_LOCK_FILL_SIZE = 12'h310;
  localparam logic [11:0] R_CAR_BASE_LO0 = 12'h320;
  localparam logic [11:0] R_CAR_BASE_HI0 = 12'h324;
  localparam logic [11:0] R_CAR_SIZE0 = 12'h328;
  localparam logic [11:0] R_CAR_CTRL0 = 12'h32C;
  localparam logic [11:0] R_LOCK_STATUS = 12'h340;
  localparam logic [11:0] R_LOCK_ERR_INFO = 12'h344;
  localparam logic [11:0] R_LOCK_ERR_ADDR_LO = 12'h348;
  localparam logic [11:0] R_LOCK_ERR_ADDR_HI = 12'h34C;
  localparam logic [11:0] R_LOCK_ERR_COUNT = 12'h350;
  // CAR_CTRL(n) fields
  localparam logic [31:0] CAR_EN = 32'h1;
  localparam logic [31:0] CAR_RELEASE = 32'h10;
  localparam logic [31:0] CAR_DISCARD = 32'h20;
  localparam int unsigned CAR_BUSY = 8;
  // LOCK_STATUS bits
  localparam int unsigned LS_NOWAY = 0;
  localparam int unsigned LS_SHUT_REFUSED = 1;
  localparam int unsigned LS_WAYS_REFUSED = 2;
  localparam int unsigned LS_MAINT_LOCKED = 3;
  localparam int unsigned LS_CAR_ACTIVE = 8;
  // Maintenance additions
  localparam int unsigned OP_FETCH_LOCK = 3;
  localparam logic [31:0] CMD_INCL_LOCKED = 32'h100;
  localparam int unsigned ST_LOCKED = 4;
  localparam int unsigned IRQ_LOCK = 7;
  localparam int unsigned IRQ_MAINT_DONE = 6;
  localparam int unsigned LINE_ADDR_BITS = 34;  // line address = address[39:6]
  localparam int unsigned PWR_BANKS = 4;  // PWR_STATUS fields: a bit per bank, up to 4 banks

  gib_test_lock_thrash           thr;
  longint                        way_bytes;  // one line of every set of every bank
  int unsigned                   way_log2;
  gib_dv_model_pkg::gib_ref_lock lk;

  function new(gib_tb_env env_i, string name_i);
    super.new(env_i, name_i);
    way_bytes = longint'(env.cfg.num_banks) * env.cfg.sets_per_bank * 64;
    way_log2  = $clog2(way_bytes);
    lk        = env.model.lock;
    thr       = new(env_i, 40'h00_8000_0000);
  endfunction

  // ---- registers -----------------------------------------------------------------------
  task lock_status(output logic [31:0] st);
    reg_rd(R_LOCK_STATUS, st);
  endtask

  // W1C of every LOCK_STATUS flag and of the lock interrupt bit
  task clear_lock_flags(string what);
    wr_ok(R_LOCK_STATUS, 32'hF, what);
    wr_ok(R_IRQ_STATUS, 32'h1 << IRQ_LOCK, what);
  endtask

  // LOCK_WAYS write: the chapter's refusal rules (model) decide the expected register value
  // and LOCK_STATUS.WAYS_REFUSED; a refusal also raises IRQ_RAW bit 7. Returns the refusal.
  task lock_ways(logic [15:0] mask, string what, output bit refused);
    logic [31:0] rd;
    logic [15:0] prev;
    bit          exp_ref;
    clear_lock_flags(what);
    prev    = lk.ways;
    exp_ref = lk.write_ways(mask, 1'b0);
    wr_ok(R_LOCK_WAYS, 32'(mask), what);
    rd_exp(R_LOCK_WAYS, 32'(exp_ref ? prev : mask & all_ways()), '1, {what, ": LOCK_WAYS"});
    lock_status(rd);
    check(rd[LS_WAYS_REFUSED] == exp_ref, $sformatf(
          "%s: LOCK_WAYS write of %04h (was %04h): WAYS_REFUSED %0d, expected %0d",
          what,
          mask,
          prev,
          rd[LS_WAYS_REFUSED],
          exp_ref
          ));
    reg_rd(R_IRQ_RAW, rd);
    check(rd[IRQ_LOCK] == exp_ref, $sformatf(
          "%s: IRQ_RAW bit 7 = %0d after a %s LOCK_WAYS write",
          what,
          rd[IRQ_LOCK],
          exp_ref ? "refused" : "accepted"
          ));
    clear_lock_flags(what);
    refused = exp_ref;
  endtask

  // LOCK_FILL and its window
  task lock_fill(bit en, bit part_en, bit win_en, int unsigned part, string what);
    logic [31:0] v;
    v = 32'(en) | (32'(part_en) << 1) | (32'(win_en) << 2) | (32'(part & 7) << 4);
    reg_wr_chk(R_LOCK_FILL, v, v);
  endtask

  task fill_window(longint base, int unsigned log2, string what);
    reg_wr_chk(R_LOCK_FILL_BASE_LO, 32'(base) & 32'hFFFF_F000, 32'(base) & 32'hFFFF_F000);
    reg_wr_chk(R_LOCK_FILL_BASE_HI, 32'((base >> 32) & 8'hFF), 32'((base >> 32) & 8'hFF));
    reg_wr_chk(R_LOCK_FILL_SIZE, 32'(log2), 32'(gib_dv_model_pkg::gib_ref_lock::clamp_log2(log2)));
  endtask

  function logic [11:0] car_reg(logic [11:0] r0, int unsigned n);
    return r0 + 12'(16 * n);
  endfunction

  // Window n at base, 2^log2 bytes, then enabled; the model's window turns on once the
  // enabling write has completed
  task car_on(int unsigned n, longint base, int unsigned log2, string what);
    logic [31:0] rd;
    reg_wr_chk(car_reg(R_CAR_BASE_LO0, n), 32'(base) & 32'hFFFF_F000, 32'(base) & 32'hFFFF_F000);
    reg_wr_chk(car_reg(R_CAR_BASE_HI0, n), 32'((base >> 32) & 8'hFF), 32'((base >> 32) & 8'hFF));
    reg_wr_chk(car_reg(R_CAR_SIZE0, n), 32'(log2), 32'(gib_dv_model_pkg::gib_ref_lock::clamp_log2(
               log2)));
    wr_ok(car_reg(R_CAR_CTRL0, n), CAR_EN, what);
    lk.window_on(n, base, log2);
    rd_exp(car_reg(R_CAR_CTRL0, n), CAR_EN, '1, {what, ": CAR_CTRL after enabling"});
    lock_status(rd);
    check(rd[LS_CAR_ACTIVE], $sformatf("%s: LOCK_STATUS.CAR_ACTIVE 0 with window %0d on", what, n));
  endtask

  // Release of window n keeping its lines: by RELEASE (DISCARD 0) or by writing EN 0
  task car_release_keep(int unsigned n, bit by_en, string what);
    wr_ok(car_reg(R_CAR_CTRL0, n), by_en ? 32'h0 : (CAR_RELEASE | CAR_EN), what);
    env.model.car_release_keep(n);
    rd_exp(car_reg(R_CAR_CTRL0, n), 32'h0, '1, {what, ": CAR_CTRL after a release keeping"});
  endtask

  // Release of window n discarding its lines: BUSY until the invalidate with INCL_LOCKED
  // completes (MAINT_STATUS DONE, IRQ_RAW.MAINT_DONE), then EN and BUSY 0 together
  task car_release_discard(int unsigned n, string what);
    logic        [31:0] rd;
    int unsigned        k;
    bit                 busy_seen;
    wr_ok(R_MAINT_STATUS, 32'h1E, what);  // W1C of DONE, ERROR, WROTE, LOCKED
    wr_ok(R_IRQ_STATUS, 32'h1 << IRQ_MAINT_DONE, what);
    wr_ok(car_reg(R_CAR_CTRL0, n), CAR_RELEASE | CAR_DISCARD | CAR_EN, what);
    k         = 0;
    busy_seen = 1'b0;
    do begin
      reg_rd(car_reg(R_CAR_CTRL0, n), rd);
      if (rd[CAR_BUSY]) begin
        busy_seen = 1'b1;
        check(rd[0], $sformatf("%s: CAR_CTRL %08h: BUSY without EN", what, rd));
      end
      k++;
    end while (rd[CAR_BUSY] && k < max_polls);
    check(!rd[CAR_BUSY] && rd[0] == 1'b0, $sformatf(
          "%s: CAR_CTRL reads %08h after %0d polls, expected EN 0 and BUSY 0", what, rd, k));
    env.model.car_release_discard(n, env.mem);
    reg_rd(R_MAINT_STATUS, rd);
    check(rd[ST_DONE] && !rd[ST_BUSY] && !rd[ST_WROTE] && !rd[ST_LOCKED], $sformatf(
          "%s: MAINT_STATUS %08h after the discard release (DONE only expected)", what, rd));
    reg_rd(R_IRQ_RAW, rd);
    check(rd[IRQ_MAINT_DONE], $sformatf("%s: IRQ_RAW %08h without MAINT_DONE", what, rd));
    gib_dv_log::info(name, $sformatf("%s: BUSY seen %0d, %0d polls", what, busy_seen, k));
  endtask

  // Range command with further MAINT_CMD bits (INCL_LOCKED)
  task maint_range_x(int unsigned op, logic [31:0] flags, longint first, longint last, string what,
                     output logic [31:0] st);
    cmd_flags = flags;
    maint_range(op, first, last, what, st);
    cmd_flags = '0;
  endtask

  // Expected LOCK_ERR log
  task lock_log_exp(bit valid, bit ovf, int unsigned bank, longint addr, int unsigned count,
                    string what);
    rd_exp(R_LOCK_ERR_INFO, 32'(valid) | (32'(ovf) << 1) | (32'(bank & 3) << 4), '1, {
           what, ": LOCK_ERR_INFO"});
    rd_exp(R_LOCK_ERR_ADDR_LO, 32'(addr) & 32'hFFFF_FFC0, '1, {what, ": LOCK_ERR_ADDR_LO"});
    rd_exp(R_LOCK_ERR_ADDR_HI, 32'((addr >> 32) & 8'hFF), '1, {what, ": LOCK_ERR_ADDR_HI"});
    rd_exp(R_LOCK_ERR_COUNT, 32'(count), '1, {what, ": LOCK_ERR_COUNT"});
  endtask

  // PWR_STATUS.CLEAN against exp (bank b clean when exp[b]) in every bank; the bits of banks at
  // or above NUM_BANKS must read 0 (Register block chapter, PWR_STATUS). nd[b]: the dirty lines
  // the test knows in bank b, printed with a mismatch; -1 where the test does not count them
  task check_pwr_clean_n(logic [3:0] exp, int nd[PWR_BANKS], string what);
    logic  [31:0] rd;
    string        n_s;
    reg_rd(R_PWR_STATUS, rd);
    gib_dv_log::info(name, $sformatf(
                     "%s: PWR_STATUS.CLEAN %h, expected %h", what, rd[PWR_CLEAN_LSB+:PWR_BANKS], exp
                     ));
    for (int unsigned b = 0; b < PWR_BANKS; b++) begin
      if (b >= env.cfg.num_banks) begin
        check(!rd[PWR_CLEAN_LSB+b], $sformatf(
              "%s: PWR_STATUS %08h: CLEAN set for bank %0d beyond the banks", what, rd, b));
        continue;
      end
      n_s = (nd[b] < 0) ? "" : $sformatf(" (%0d dirty lines)", nd[b]);
      check(rd[PWR_CLEAN_LSB+b] == exp[b], $sformatf(
            "%s: PWR_STATUS %08h: CLEAN of bank %0d reads %0d, expected %0d%s",
            what,
            rd,
            b,
            rd[PWR_CLEAN_LSB+b],
            exp[b],
            n_s
            ));
    end
  endtask

  // The same with no count of dirty lines
  task check_pwr_clean(logic [3:0] exp, string what);
    int nd[PWR_BANKS];
    foreach (nd[b]) nd[b] = -1;
    check_pwr_clean_n(exp, nd, what);
  endtask

  // PWR_STATUS.CLEAN 0 exactly in the banks that hold a line of d (byte addresses; bank by the
  // specification's hash)
  task check_pwr_clean_lines(longint d[$], string what);
    int         nd  [PWR_BANKS];
    logic [3:0] exp;
    foreach (nd[b]) nd[b] = 0;
    foreach (d[i]) nd[spec_bank_of(d[i]>>6)]++;
    exp = '0;
    for (int unsigned b = 0; b < env.cfg.num_banks; b++) exp[b] = nd[b] == 0;
    check_pwr_clean_n(exp, nd, what);
  endtask

  // ---- the specification's address fields ----------------------------------------------
  // Bank of line address la by the specification's hash (Architecture chapter, Address fields
  // and the bank hash), written here from the chapter, independently of the design package's
  // gib_pkg::bank_of, so that the banks a test expects do not come from the design: bank bit j
  // is the XOR of every line address bit i with i mod BB = j (BB = log2 of the bank count)
  function int unsigned spec_bank_of(longint la);
    int unsigned bb;
    int unsigned b;
    bb = $clog2(env.cfg.num_banks);
    b  = 0;
    if (bb == 0) return 0;
    for (int unsigned i = 0; i < LINE_ADDR_BITS; i++) if (la[i]) b = b ^ (32'd1 << (i % bb));
    return b;
  endfunction

  // Set index of line address la by the same chapter: la[BB+SW-1:BB]
  function int unsigned spec_set_of(longint la);
    return int'((la >> $clog2(env.cfg.num_banks)) & longint'(env.cfg.sets_per_bank - 1));
  endfunction

  // One number per bank and set: bank * sets + set
  function int unsigned set_key(int unsigned bank, int unsigned set);
    return bank * env.cfg.sets_per_bank + set;
  endfunction

  // ---- lines ---------------------------------------------------------------------------
  // Byte addresses of the lines of [base, base + bytes)
  function void region_lines(longint base, longint bytes, ref longint q[$]);
    q.delete();
    for (longint a = base; a < base + bytes; a += 64) q.push_back(a);
  endfunction

  // Lines of q per set index (bank * sets + set); every set of every bank must hold exactly k
  function void check_every_set(longint q[$], int unsigned k, string what);
    int unsigned n   [int unsigned];
    int unsigned s;
    int unsigned bad;
    for (int unsigned i = 0; i < env.cfg.num_banks * env.cfg.sets_per_bank; i++) n[i] = 0;
    foreach (q[i]) begin
      s = lk.set_index(q[i] >> 6);
      n[s]++;
    end
    bad = 0;
    foreach (n[i]) if (n[i] != k) bad++;
    check(
        bad == 0, $sformatf(
        "%s: %0d of %0d sets do not hold exactly %0d of the region's lines", what, bad, n.size(), k
        ));
  endfunction

  // The latest install of each line of q (bank probe) was into a locked way of its bank
  function void check_locked_install(longint q[$], logic [15:0] mask, string what);
    longint      l;
    int unsigned bad;
    bad = 0;
    foreach (q[i]) begin
      l = q[i] >> 6;
      if (!gib_tb_maint_obs::inst_way.exists(l)) begin
        if (bad++ < 4) check(1'b0, $sformatf("%s: line %010h never installed", what, q[i]));
        continue;
      end
      if (!mask[gib_tb_maint_obs::inst_way[l]] ||
          gib_tb_maint_obs::inst_bank[l] != env.bank_of_addr(
              q[i]
          )) begin
        if (bad++ < 4)
          check(1'b0, $sformatf(
                "%s: line %010h installed in bank %0d way %0d, not in a locked way (%04h)",
                what,
                q[i],
                gib_tb_maint_obs::inst_bank[l],
                gib_tb_maint_obs::inst_way[l],
                mask
                ));
      end
    end
    check(bad == 0, $sformatf(
          "%s: %0d of %0d lines not installed in a locked way", what, bad, q.size()));
  endfunction

  // Lines of q watched by the memory model: from now on a read of one fails the test
  function void watch_lines(longint q[$]);
    foreach (q[i]) env.mem.watch(q[i] >> 6);
    env.mem.watch_fail = 1'b1;
  endfunction

  function void unwatch_lines();
    env.mem.unwatch_all();
    env.mem.watch_fail = 1'b0;
  endfunction

  // Memory holds, in every byte of line a, a value the reference model allows there (several
  // when concurrent writes raced); false and an error otherwise
  function bit check_mem_allowed(longint a, string what);
    logic         [255:0] ok;
    byte unsigned         m;
    for (int unsigned i = 0; i < 64; i++) begin
      m = env.mem.peek(a + i);
      if (env.model.bytes.exists(a + i)) ok = env.model.bytes[a+i].values();
      else begin
        ok                            = '0;
        ok[env.model.init_value(a+i)] = 1'b1;
      end
      if (!ok[m]) begin
        check(1'b0, $sformatf(
              "%s: memory byte %010h holds %02h, allowed %s", what, a + i, m, env.model.mask_str(ok)
              ));
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Sum of the memory's writes of the lines of q
  function int unsigned writes_of(longint q[$]);
    int unsigned n;
    n = 0;
    foreach (q[i]) n += mem_writes(q[i]);
    return n;
  endfunction

  function int unsigned reads_of(longint q[$]);
    int unsigned n;
    n = 0;
    foreach (q[i]) n += mem_reads(q[i]);
    return n;
  endfunction

  // Full-line writes of every line of q spread over the ports, issued at once and waited for,
  // 400000 cycles and per_line more a line at the most (the dirty-count tests keep one line of
  // a set per list, so that window misses of one set never overlap)
  task write_spread(longint q[$], string what, int unsigned per_line = 100);
    foreach (q[i]) env.masters[i%env.np].issue(env.seq.line(1'b1, q[i], 8'(i % 16)));
    env.wait_idle(400000 + per_line * q.size(), what);
  endtask

  // Line reads of every line of q spread over the ports, issued at once and waited for
  task read_lines_spread(longint q[$], string what);
    foreach (q[i]) env.masters[i%env.np].issue(env.seq.line(1'b0, q[i], 8'(i % 16)));
    env.wait_idle(200000 + 100 * q.size(), what);
  endtask

  // Mask of k ways at the top of the way range
  function logic [15:0] top_ways(int unsigned k);
    return 16'(((32'd1 << k) - 1) << (env.cfg.num_ways - k));
  endfunction

  // Lowest set bit of a mask
  function int unsigned low_way(logic [15:0] m);
    for (int unsigned w = 0; w < 16; w++) if (m[w]) return w;
    return 0;
  endfunction
endclass
