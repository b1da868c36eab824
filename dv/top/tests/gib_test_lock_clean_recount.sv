// gib_test_lock_clean_recount: whole-cache clean with dirty cache-as-RAM window lines, then a
//   clean-first quiesce after the window's release keeping its lines (Way lockdown and
//   cache-as-RAM chapter: Writeback suppression, Maintenance, Release, Q-channel and locked
//   dirty lines; Register block chapter: PWR_STATUS.CLEAN; Power and quiesce controller
//   chapter: Quiesce sequence, No dirty line is lost).
//
// Function: way 0 locked; a 4 KiB window (64 lines, each in its own bank and set, over every
//   bank); one 8-byte write of random data at offset 8 of every line zero-fills it, dirty, in
//   the locked way. PWR_STATUS.CLEAN must read 0 in every bank holding a dirty line (bank by
//   the specification's XOR fold, the lockdown base's copy written apart from the design). A
//   whole-cache clean writes no window line and CLEAN stays 0 there. After a release keeping
//   the lines, a clean-first quiesce is accepted; when QACCEPTn falls every line has been
//   written once with its image (zero but the 8 bytes) and its write response given. After
//   the exit every line hits with that data and every bank reads clean. Case 2 repeats this
//   with the next 4 KiB (other sets) and an ordinary dirty line in an unlocked way of a set
//   holding a window line: the whole-cache clean writes that line only.
// Latency, handshakes: ports idle around each register step; the Q-channel agent checks the
//   LPI handshake rules; the checks at QACCEPTn run in the clk edge that samples it low.
class gib_test_lock_clean_recount extends gib_test_lock_base;
  localparam longint WIN_BASE = 40'h00_4400_0000;
  localparam int unsigned WIN_LOG2 = 12;  // 4 KiB: 64 lines
  localparam int unsigned WR_OFFSET = 8;  // byte offset of the 8-byte write in each line
  localparam int unsigned WR_SIZE = 3;  // AWSIZE of that write: 8 bytes
  localparam logic [15:0] LMASK = 16'h1;  // way 0 locked

  int unsigned bank_bits;
  int unsigned set_bits;
  logic [63:0] wr_data[longint];  // the 8 bytes written at WR_OFFSET, by line byte address
  longint dirty_q[$];  // lines the test expects dirty in the cache (byte addresses)

  function new(gib_tb_env env_i);
    super.new(env_i, "lock_clean_recount");
    bank_bits = $clog2(env.cfg.num_banks);
    set_bits  = $clog2(env.cfg.sets_per_bank);
  endfunction

  // Image of a window line: zero-filled, then the 8 bytes written at WR_OFFSET
  function logic [511:0] win_image(longint a);
    logic [511:0] v;
    v                   = '0;
    v[WR_OFFSET*8+:8*8] = wr_data[a];
    return v;
  endfunction

  // Premises of the window: one line per bank and set (one locked way suffices), the bank
  // hash of the specification agrees with the testbench's, and every bank holds a line
  function void check_window_spread(longint q[$], string what);
    bit          seen    [longint];
    int unsigned per_bank[PWR_BANKS];
    int unsigned b;
    int unsigned hb;
    longint      key;
    foreach (per_bank[i]) per_bank[i] = 0;
    foreach (q[i]) begin
      b   = spec_bank_of(q[i] >> 6);
      hb  = env.bank_of_addr(q[i]);
      key = set_key(b, spec_set_of(q[i] >> 6));
      check(!seen.exists(key), $sformatf(
            "%s: two window lines in bank %0d set %0d", what, b, spec_set_of(q[i] >> 6)));
      seen[key] = 1'b1;
      check(b == hb, $sformatf(
            "%s: line %010h: bank %0d by the specification's hash, %0d by the testbench's",
            what,
            q[i],
            b,
            hb
            ));
      per_bank[b]++;
    end
    for (int unsigned i = 0; i < env.cfg.num_banks; i++) begin
      check(per_bank[i] != 0, $sformatf("%s: bank %0d holds no window line", what, i));
    end
    gib_dv_log::info(name, $sformatf(
                     "%s: window lines per bank %0d %0d %0d %0d",
                     what,
                     per_bank[0],
                     per_bank[1],
                     per_bank[2],
                     per_bank[3]
                     ));
  endfunction

  // ---- checks --------------------------------------------------------------------------
  // In the edge that samples QACCEPTn low: every line of q written to memory exactly once with
  // its image, no write of it outstanding (its response given), no memory write at all
  // outstanding
  function void check_at_accept(longint q[$], string what);
    int unsigned bad;
    int unsigned n_wr;
    bit          img_ok;
    bit          b_pend;
    string       img_s;
    string       b_s;
    longint      l;
    check(env.mem.aw_wq.size() == 0 && env.mem.b_pend.size() == 0 && env.mem.b_cur == null,
          $sformatf(
          "%s: memory writes outstanding at QACCEPTn low (%0d without all W, %0d without B)",
          what,
          env.mem.aw_wq.size(),
          env.mem.b_pend.size()
          ));
    bad = 0;
    foreach (q[i]) begin
      l      = q[i] >> 6;
      n_wr   = mem_writes(q[i]);
      img_ok = mem_line(q[i]) == win_image(q[i]);
      b_pend = env.mem.wr_line_busy.exists(l) && env.mem.wr_line_busy[l] != 0;
      if (n_wr == 1 && img_ok && !b_pend) continue;
      img_s = img_ok ? "memory holds its image" : "memory does not hold its image";
      b_s   = b_pend ? "its write response outstanding" : "no write of it outstanding";
      if (bad < 4)
        check(1'b0, $sformatf(
              "%s: at QACCEPTn low line %010h (bank %0d) written %0d times, %s, %s",
              what,
              q[i],
              spec_bank_of(
                  q[i] >> 6
              ),
              n_wr,
              img_s,
              b_s
              ));
      bad++;
    end
    check(bad == 0, $sformatf(
          "%s: %0d of %0d window lines not in memory with their write response at QACCEPTn low",
          what,
          bad,
          q.size()
          ));
  endfunction

  // ---- steps ---------------------------------------------------------------------------
  // One 8-byte write (AWLEN 0, AWSIZE 3) of random data at WR_OFFSET of every line of q,
  // spread over the ports; each answers OKAY and reads no memory (zero-fill)
  task write_window(longint q[$], string what);
    gib_dv_agents_pkg::gib_axi_txn t  [$];
    gib_dv_agents_pkg::gib_axi_txn x;
    longint                        k;
    longint                        r0;
    r0 = env.sb.mem_rd_bursts;
    foreach (q[i]) begin
      wr_data[q[i]] = {$urandom, $urandom};
      x = env.seq.make(1'b1, q[i] + WR_OFFSET, 0, WR_SIZE, gib_dv_agents_pkg::gib_axi_txn::INCR,
                       8'(i % 16));
      x.wdata[0] = '0;
      x.wstrb[0] = '0;
      for (int unsigned n = x.lane_lo(0); n <= x.lane_hi(0); n++) begin
        k                  = x.byte_addr(0, n) - q[i] - WR_OFFSET;
        x.wdata[0][n*8+:8] = wr_data[q[i]][int'(k)*8+:8];
        x.wstrb[0][n]      = 1'b1;
      end
      t.push_back(x);
      env.masters[i%env.np].issue(x);
    end
    env.wait_idle(200000, what);
    foreach (t[i])
      check(t[i].bresp == 2'b00, $sformatf(
            "%s: write of %010h answered %0d, expected OKAY", what, t[i].addr, t[i].bresp));
    check(env.sb.mem_rd_bursts == r0, $sformatf(
          "%s: %0d memory reads by window writes (zero-fill reads none)",
          what,
          env.sb.mem_rd_bursts - r0
          ));
    foreach (q[i]) dirty_q.push_back(q[i]);
  endtask

  // One case: window 0 at base; a dirty ordinary line in the set of the first window line if
  // with_ord. Lines of earlier cases in prev are clean and must not be written again.
  task run_case(longint base, bit with_ord, longint prev[$], string what);
    longint              q        [$];
    longint              ord;
    longint              ord_la;
    logic        [ 31:0] st;
    logic        [ 31:0] rd;
    logic        [511:0] d        [$];
    longint              w0;
    int unsigned         r0;
    int unsigned         wr_prev;
    bit                  accepted;
    bit                  same_set;
    bit                  unlocked;
    region_lines(base, longint'(1) << WIN_LOG2, q);
    check_window_spread(q, what);
    // ---- 1, 2: window on; one 8-byte write per line; each line dirty in the locked way
    car_on(0, base, WIN_LOG2, {what, ": window"});
    write_window(q, {what, ": window writes"});
    check_locked_install(q, LMASK, {what, ": window writes"});
    if (with_ord) begin
      // same bank and set as q[0], another tag: flip two tag bits BB apart (the bank hash
      // folds both into one bank bit, so the bank is unchanged)
      ord_la = (q[0] >> 6) ^ (longint'(1) << (bank_bits + set_bits)) ^
          (longint'(1) << (2 * bank_bits + set_bits));
      ord = ord_la << 6;
      same_set = spec_bank_of(ord_la) == spec_bank_of(q[0] >> 6) &&
          spec_set_of(ord_la) == spec_set_of(q[0] >> 6);
      check(same_set && !lk.in_window(ord), $sformatf(
            "%s: ordinary line %010h not in the bank and set of %010h or in the window",
            what,
            ord,
            q[0]
            ));
      one(0, env.seq.line(1'b1, ord, 8'h3), {what, ": ordinary line write"});
      unlocked = gib_tb_maint_obs::inst_way.exists(ord_la);
      if (unlocked) unlocked = !LMASK[gib_tb_maint_obs::inst_way[ord_la]];
      check(unlocked, $sformatf(
            "%s: ordinary line %010h not installed in an unlocked way", what, ord));
      dirty_q.push_back(ord);
    end
    check_pwr_clean_lines(dirty_q, {what, ": after the window writes"});
    // ---- 3: whole-cache clean: window lines skipped (no status), the ordinary line written
    w0      = env.sb.mem_wr_bursts;
    wr_prev = writes_of(prev);
    maint_cmd(OP_CLEAN, KIND_ALL, {what, ": whole-cache clean"}, st);
    check(st[ST_DONE] && !st[ST_ERROR] && st[ST_WROTE] == with_ord && !st[ST_LOCKED], $sformatf(
          "%s: whole-cache clean: MAINT_STATUS %08h, expected DONE, WROTE %0d, LOCKED 0",
          what,
          st,
          with_ord
          ));
    check(writes_of(q) == 0, $sformatf(
          "%s: the whole-cache clean wrote %0d window lines to memory", what, writes_of(q)));
    check(writes_of(prev) == wr_prev, $sformatf(
          "%s: the whole-cache clean wrote clean lines of the earlier case", what));
    check(env.sb.mem_wr_bursts - w0 == (with_ord ? 1 : 0), $sformatf(
          "%s: the whole-cache clean made %0d memory writes, expected %0d",
          what,
          env.sb.mem_wr_bursts - w0,
          with_ord ? 1 : 0
          ));
    if (with_ord) begin
      check(mem_writes(ord) == 1, $sformatf(
            "%s: ordinary line written %0d times by the clean", what, mem_writes(ord)));
      check_mem_line(ord, {what, ": ordinary line after the clean"});
      void'(dirty_q.pop_back());
    end
    // ---- 4: every bank holding a window line is still not clean
    check_pwr_clean_lines(dirty_q, {what, ": after the whole-cache clean"});
    // ---- 5: release keeping the lines
    car_release_keep(0, 1'b0, {what, ": release keeping the lines"});
    // ---- 6: clean-first quiesce: accepted, every window line in memory at QACCEPTn low
    set_policy(1'b1);
    w0 = env.sb.mem_wr_bursts;
    env.qch.request_quiesce(200000, accepted);
    check(accepted && env.qch.vif.qacceptn === 1'b0, $sformatf(
          "%s: clean-first quiesce not accepted (QDENY %b)", what, env.qch.vif.qdeny));
    if (accepted) check_at_accept(q, {what, ": clean-first quiesce"});
    mem_settle({what, ": clean-first quiesce"});
    check(env.sb.mem_wr_bursts - w0 == q.size(), $sformatf(
          "%s: the quiesce made %0d memory writes, expected %0d (the window lines)",
          what,
          env.sb.mem_wr_bursts - w0,
          q.size()
          ));
    dirty_q.delete();
    env.qch.exit_quiesce(4000);
    // ---- the lines are still valid: every read hits with the image
    r0 = reads_of(q);
    read_lines(q, {what, ": read-back after the quiesce"}, d);
    check(reads_of(q) == r0, $sformatf(
          "%s: %0d memory reads of window lines after the quiesce (hits expected)",
          what,
          reads_of(
              q
          ) - r0
          ));
    foreach (q[i]) begin
      if (d[i] != win_image(q[i])) begin
        check(1'b0, $sformatf(
              "%s: line %010h reads %0128h after the quiesce, expected %0128h",
              what,
              q[i],
              d[i],
              win_image(
                  q[i]
              )
              ));
        break;
      end
    end
    check_pwr_clean_lines(dirty_q, {what, ": after the quiesce"});
    reg_rd(R_LOCK_STATUS, rd);
    check(rd == 0, $sformatf("%s: LOCK_STATUS %08h at the end (no flag expected)", what, rd));
  endtask

  virtual task run();
    longint prev    [$];
    bit     refused;
    prefetch_off();
    lock_ways(LMASK, "lock way 0", refused);
    check(!refused, "LOCK_WAYS write of way 0 refused");
    run_case(WIN_BASE, 1'b0, prev, "case 1");
    // the next 4 KiB maps to other sets, whose locked way is still free for its zero-fills
    region_lines(WIN_BASE, longint'(1) << WIN_LOG2, prev);
    run_case(WIN_BASE + (longint'(1) << WIN_LOG2), 1'b1, prev, "case 2");
    env.readback(name);
  endtask
endclass
