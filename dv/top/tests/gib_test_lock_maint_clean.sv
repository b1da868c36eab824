// gib_test_lock_maint_clean: the maintenance table of the Way lockdown and cache-as-RAM chapter
//   (Maintenance) against memory, MAINT_STATUS and PWR_STATUS.CLEAN.
//
// Function: one case per operation (clean, invalidate, clean-invalidate), INCL_LOCKED (0, 1)
//   and scope (address range over the window; set and way on a window line's set, its way,
//   then the locked and the ordinary way of that set; whole cache). Each case builds, in its own
//   address region, two locked ways and window 0 (4 KiB) active with dirty window lines
//   (written, or zero-filled by a read) in every bank but FREE_BANK, locked dirty lines outside
//   the window (lockdown fill by partition) and ordinary dirty lines, in the window lines' sets
//   and in others. The test's own tracker (bank by the specification's hash, way by the
//   allocation rules, valid, dirty, data written) applies the chapter's table to each covered
//   line and predicts: the lines written back (once, with their data, by DONE) and no other
//   write; MAINT_STATUS WROTE and LOCKED (LOCK_STATUS.MAINT_LOCKED); PWR_STATUS.CLEAN of each
//   bank (no tracked dirty line in it). Then the window is released keeping its lines and a
//   clean-first quiesce runs: when QACCEPTn falls every line the tracker holds dirty is in
//   memory and no other line was written. A case ends with the cache empty (whole-cache
//   clean-invalidate with INCL_LOCKED, no window active, checked the same way; lock mask 0), and
//   cases share no address, so none depends on another's leftovers.
// Latency, handshakes: APB accesses one at a time; the ports are idle around every command and
//   the quiesce.
class gib_test_lock_maint_clean extends gib_test_lock_base;
  localparam int unsigned FPART = 1;  // partition of the lockdown fills
  localparam int unsigned FREE_BANK = 1;  // the bank without window lines
  localparam longint REGION0 = 40'h00_4000_0000;
  localparam longint REGION_STRIDE = 40'h00_0100_0000;
  localparam longint LOCK_OFS = 40'h00_0001_0000;  // same set, bank bit 0 flipped
  localparam longint ORD_OFS = 40'h00_0002_0000;  // same set, another bank bit flipped
  localparam int unsigned WIN_LOG2 = 12;
  localparam int unsigned WIN_PICK = 32;  // window lines 0..31 are candidates
  // Line kinds while the window is active
  localparam int unsigned K_WIN = 0;  // window line (locked way, address in the window)
  localparam int unsigned K_LCK = 1;  // locked line outside any active window
  localparam int unsigned K_ORD = 2;  // line in an unlocked way
  // Effect of an operation on one covered valid line (chapter, Maintenance table)
  localparam int unsigned A_SKIP = 0;  // left out, no status
  localparam int unsigned A_SKIP_LOCKED = 1;  // left out, MAINT_STATUS.LOCKED
  localparam int unsigned A_CLEAN = 2;  // written back if dirty, stays valid
  localparam int unsigned A_INVAL = 3;  // made invalid, dirty data discarded
  localparam int unsigned A_CINV = 4;  // written back if dirty, made invalid
  // Scopes
  localparam int unsigned S_RANGE = 0;
  localparam int unsigned S_SETWAY = 1;
  localparam int unsigned S_ALL = 2;

  typedef struct {
    longint       la;       // line address
    bit           was_win;  // a window line before the release
    int unsigned  kind;
    int unsigned  bank;
    int unsigned  set;
    int unsigned  way;
    bit           valid;
    bit           dirty;
    logic [511:0] data;     // the line's last written value (zero-fill: 0)
  } line_t;

  line_t ln[$];  // the tracked lines of the case

  logic [15:0] occ[int unsigned];  // ways holding a tracked line, per bank and set
  logic [15:0] lmask;
  int unsigned n_cases;
  int unsigned n_failed;

  function new(gib_tb_env env_i);
    super.new(env_i, "lock_maint_clean");
  endfunction

  function string op_name(int unsigned op);
    case (op)
      OP_CLEAN: return "clean";
      OP_INVAL: return "invalidate";
      default:  return "clean-invalidate";
    endcase
  endfunction

  function string scope_name(int unsigned s);
    case (s)
      S_RANGE:  return "range over the window";
      S_SETWAY: return "set and way";
      default:  return "whole cache";
    endcase
  endfunction

  // ---- tracker -------------------------------------------------------------------------
  // Way of a new line by the allocation rules (chapter, Allocation rules): the lowest invalid
  // allowed way; zero-fill: an invalid locked way; lockdown fill: a locked way holding no
  // window line; ordinary: an unlocked way. The test never fills a set beyond its free ways.
  function int unsigned pick_way(int unsigned key, logic [15:0] allowed, string what);
    logic [15:0] free;
    if (!occ.exists(key)) occ[key] = '0;
    free = allowed & ~occ[key] & all_ways();
    if (free == 0) begin
      check(1'b0, $sformatf("%s: test setup leaves no free way in set %0d", what, key));
      return 0;
    end
    return low_way(free);
  endfunction

  function void track(longint la, int unsigned kind, logic [511:0] data, string what);
    line_t              l;
    int unsigned        key;
    logic        [15:0] allowed;
    l.la            = la;
    l.kind          = kind;
    l.was_win       = kind == K_WIN;
    l.bank          = spec_bank_of(la);
    l.set           = spec_set_of(la);
    l.valid         = 1'b1;
    l.dirty         = 1'b1;
    l.data          = data;
    key             = set_key(l.bank, l.set);
    allowed         = (kind == K_ORD) ? ~lmask : lmask;
    l.way           = pick_way(key, allowed, what);
    occ[key][l.way] = 1'b1;
    ln.push_back(l);
  endfunction

  function logic [511:0] wdata_line(gib_dv_agents_pkg::gib_axi_txn t);
    logic        [511:0] v;
    int unsigned         b;
    b = t.bus_bytes;
    for (int unsigned j = 0; j < 64; j++) v[j*8+:8] = t.wdata[j/b][(j%b)*8+:8];
    return v;
  endfunction

  // The chapter's table: what an operation does to a valid covered line of a kind
  function int unsigned effect(int unsigned op, bit incl, int unsigned kind);
    if (kind == K_ORD) begin
      case (op)
        OP_CLEAN: return A_CLEAN;
        OP_INVAL: return A_INVAL;
        default:  return A_CINV;
      endcase
    end
    if (kind == K_LCK) begin
      case (op)
        OP_CLEAN: return A_CLEAN;
        OP_INVAL: return incl ? A_INVAL : A_SKIP_LOCKED;
        default:  return incl ? A_CINV : A_SKIP_LOCKED;
      endcase
    end
    case (op)
      OP_CLEAN: return A_SKIP;
      OP_INVAL: return incl ? A_INVAL : A_SKIP_LOCKED;
      default:  return A_SKIP_LOCKED;
    endcase
  endfunction

  function bit covered(int unsigned i, int unsigned scope, longint lo, longint hi,
                       int unsigned bank, int unsigned set, int unsigned way);
    if (!ln[i].valid) return 1'b0;
    case (scope)
      S_RANGE:  return ln[i].la >= lo && ln[i].la <= hi;
      S_SETWAY: return ln[i].bank == bank && ln[i].set == set && ln[i].way == way;
      default:  return 1'b1;
    endcase
  endfunction

  function logic [3:0] exp_clean();
    logic [3:0] e;
    e = '0;
    for (int unsigned b = 0; b < env.cfg.num_banks; b++) e[b] = 1'b1;
    foreach (ln[i]) if (ln[i].valid && ln[i].dirty) e[ln[i].bank] = 1'b0;
    return e;
  endfunction

  // PWR_STATUS.CLEAN of every bank against the tracker
  task check_tracker_clean(string what);
    int nd[PWR_BANKS];
    foreach (nd[b]) nd[b] = 0;
    foreach (ln[i]) if (ln[i].valid && ln[i].dirty) nd[ln[i].bank]++;
    check_pwr_clean_n(exp_clean(), nd, what);
  endtask

  function string kind_name(int unsigned i);
    string k;
    if (ln[i].kind == K_WIN) k = "window line";
    else if (ln[i].kind == K_ORD) k = "ordinary line";
    else if (ln[i].was_win) k = "released window line";
    else k = "locked line";
    return k;
  endfunction

  // Memory against the tracker: a line with want[i] set was written exactly once since the
  // snapshot (w0) and holds its data; any other line was not written and is unchanged (m0)
  function int unsigned check_mem(bit want[$], int unsigned w0[$], logic [511:0] m0[$],
                                  string what);
    int unsigned         bad;
    int unsigned         d;
    logic        [511:0] m;
    logic        [511:0] e;
    string               exp_s;
    string               data_s;
    bad = 0;
    foreach (ln[i]) begin
      d     = mem_writes(ln[i].la << 6) - w0[i];
      m     = mem_line(ln[i].la << 6);
      e     = want[i] ? ln[i].data : m0[i];
      exp_s = want[i] ? "written once with its data" : "not written, unchanged";
      if (m == e && d == (want[i] ? 1 : 0)) continue;
      data_s = (m == e) ? "data as expected" : "data not as expected";
      if (bad < 6)
        check(1'b0, $sformatf(
              "%s: line %010h (%s, bank %0d set %0d way %0d): written %0d times, %s; expected %s",
              what,
              ln[i].la << 6,
              kind_name(
                  i
              ),
              ln[i].bank,
              ln[i].set,
              ln[i].way,
              d,
              data_s,
              exp_s
              ));
      bad++;
    end
    if (bad != 0)
      check(1'b0, $sformatf("%s: %0d of %0d tracked lines wrong in memory", what, bad, ln.size()));
    return bad;
  endfunction

  task snapshot(ref int unsigned w0[$], ref logic [511:0] m0[$]);
    w0.delete();
    m0.delete();
    foreach (ln[i]) begin
      w0.push_back(mem_writes(ln[i].la << 6));
      m0.push_back(mem_line(ln[i].la << 6));
    end
  endtask

  // ---- one maintenance command, predicted by the tracker ---------------------------------
  task run_cmd(int unsigned op, bit incl, int unsigned scope, longint lo, longint hi,
               int unsigned bank, int unsigned set, int unsigned way, string what);
    bit                  want     [$];
    bit                  lost     [$];
    int unsigned         w0       [$];
    logic        [511:0] m0       [$];
    int unsigned         act;
    bit                  e_wrote;
    bit                  e_locked;
    int unsigned         n_wr;
    longint              bursts0;
    logic        [ 31:0] st;
    logic        [ 31:0] rd;
    e_wrote  = 1'b0;
    e_locked = 1'b0;
    n_wr     = 0;
    snapshot(w0, m0);
    bursts0 = env.sb.mem_wr_bursts;
    foreach (ln[i]) begin
      want.push_back(1'b0);
      lost.push_back(1'b0);
      if (!covered(i, scope, lo, hi, bank, set, way)) continue;
      act = effect(op, incl, ln[i].kind);
      case (act)
        A_SKIP_LOCKED: e_locked = 1'b1;
        A_CLEAN, A_CINV: begin
          if (ln[i].dirty) begin
            want[i] = 1'b1;
            e_wrote = 1'b1;
            n_wr++;
          end
        end
        A_INVAL:       lost[i] = ln[i].dirty;
        default:       ;
      endcase
    end
    // a discarded dirty line outside a window reads memory's value afterwards
    foreach (ln[i])
      if (lost[i] && ln[i].kind != K_WIN) env.model.allow_memory(env.mem, ln[i].la, ln[i].la);
    clear_lock_flags(what);
    cmd_flags = incl ? CMD_INCL_LOCKED : '0;
    case (scope)
      S_RANGE:  maint_range(op, lo << 6, (hi << 6) | 63, what, st);
      S_SETWAY: maint_setway(op, bank, set, way, what, st);
      default:  maint_cmd(op, KIND_ALL, what, st);
    endcase
    cmd_flags = '0;
    // DONE of a clean or clean-invalidate: its writebacks are in memory
    foreach (ln[i]) begin
      if (want[i] && (mem_writes(ln[i].la << 6) == w0[i] || mem_line(ln[i].la << 6) != ln[i].data))
        check(1'b0, $sformatf("%s: line %010h not in memory at DONE", what, ln[i].la << 6));
    end
    mem_settle(what);
    void'(check_mem(want, w0, m0, {what, ": memory"}));
    check(env.sb.mem_wr_bursts - bursts0 == n_wr, $sformatf(
          "%s: %0d line writes to memory, expected %0d", what, env.sb.mem_wr_bursts - bursts0, n_wr
          ));
    if (st[ST_DONE]) begin
      check(!st[ST_ERROR], $sformatf("%s: MAINT_STATUS %08h: ERROR set", what, st));
      check(st[ST_WROTE] == e_wrote, $sformatf(
            "%s: MAINT_STATUS %08h: WROTE %0d, expected %0d", what, st, st[ST_WROTE], e_wrote));
      check(st[ST_LOCKED] == e_locked, $sformatf(
            "%s: MAINT_STATUS %08h: LOCKED %0d, expected %0d", what, st, st[ST_LOCKED], e_locked));
    end
    lock_status(rd);
    check(rd[LS_MAINT_LOCKED] == e_locked, $sformatf(
          "%s: LOCK_STATUS.MAINT_LOCKED %0d, expected %0d", what, rd[LS_MAINT_LOCKED], e_locked));
    clear_lock_flags(what);
    // the tracker and the reference model follow the operation
    foreach (ln[i]) begin
      if (!covered(i, scope, lo, hi, bank, set, way)) continue;
      act = effect(op, incl, ln[i].kind);
      if (act == A_CLEAN) ln[i].dirty = 1'b0;
      if (act == A_INVAL || act == A_CINV) begin
        if (ln[i].kind == K_WIN) env.model.car_invalidate(ln[i].la, ln[i].la);
        else begin
          if (lost[i]) env.model.adopt_memory(env.mem, ln[i].la, ln[i].la);
          lk.remove_line(ln[i].la);
        end
        ln[i].valid                                    = 1'b0;
        ln[i].dirty                                    = 1'b0;
        occ[set_key(ln[i].bank, ln[i].set)][ln[i].way] = 1'b0;
      end
    end
    check_tracker_clean(what);
  endtask

  // ---- the clean-first quiesce ---------------------------------------------------------
  task quiesce_clean(string what);
    bit                  want     [$];
    int unsigned         w0       [$];
    logic        [511:0] m0       [$];
    int unsigned         n_wr;
    longint              bursts0;
    bit                  accepted;
    snapshot(w0, m0);
    bursts0 = env.sb.mem_wr_bursts;
    n_wr    = 0;
    foreach (ln[i]) begin
      want.push_back(ln[i].valid && ln[i].dirty);
      if (want[i]) n_wr++;
    end
    env.qch.request_quiesce(200000, accepted);
    check(accepted, $sformatf("%s: clean-first quiesce with no window active not accepted", what));
    // the cycle QACCEPTn is seen low: every dirty line is in memory
    void'(check_mem(want, w0, m0, {what, ": memory when QACCEPTn falls"}));
    gib_dv_log::info(name, $sformatf(
                     "%s: QACCEPTn after %0d cycles, %0d dirty lines expected in memory",
                     what,
                     env.qch.accept_cycles,
                     n_wr
                     ));
    env.qch.exit_quiesce(2000);
    mem_settle(what);
    void'(check_mem(want, w0, m0, {what, ": memory after the exit"}));
    check(env.sb.mem_wr_bursts - bursts0 == n_wr, $sformatf(
          "%s: %0d line writes to memory, expected %0d", what, env.sb.mem_wr_bursts - bursts0, n_wr
          ));
    foreach (ln[i]) ln[i].dirty = 1'b0;
    check_tracker_clean({what, ": after the exit"});
  endtask

  // ---- one case ------------------------------------------------------------------------
  task run_case(int unsigned c, int unsigned op, bit incl, int unsigned scope);
    string                         what;
    longint                        wla;
    longint                        q       [$];
    bit                            refused;
    int unsigned                   k;
    int unsigned                   tgt;
    int unsigned                   tl;
    int unsigned                   to;
    int unsigned                   e0;
    string                         verdict;
    gib_dv_agents_pkg::gib_axi_txn t;
    what = $sformatf("case %0d (%s, INCL_LOCKED %0d, %s)", c, op_name(op), incl, scope_name(scope));
    e0 = gib_dv_log::errors;
    wla = (REGION0 + longint'(c) * REGION_STRIDE) >> 6;
    ln.delete();
    occ.delete();
    check_tracker_clean({what, ": empty cache"});
    lock_ways(lmask, {what, ": lock"}, refused);
    car_on(0, wla << 6, WIN_LOG2, {what, ": window"});
    // window lines in every bank but FREE_BANK: every fourth zero-filled by a read
    k = 0;
    for (int unsigned i = 0; i < WIN_PICK; i++) begin
      if (spec_bank_of(wla + i) == FREE_BANK) continue;
      t = env.seq.line((k % 4) != 3, (wla + i) << 6, 8'(k % 16));
      track(wla + i, K_WIN, t.is_write ? wdata_line(t) : '0, what);
      env.masters[k%env.np].issue(t);
      k++;
    end
    env.wait_idle(100000, {what, ": window lines"});
    // locked dirty lines outside the window: full-line writes as lockdown fills by partition,
    // in the sets of window lines 0..7 and of the unused window lines 40..43
    lock_fill(1'b1, 1'b1, 1'b0, FPART, what);
    k = 0;
    for (int unsigned i = 0; i < 44; i++) begin
      if (i >= 8 && i < 40) continue;
      t      = env.seq.line(1'b1, (wla + i) << 6 | LOCK_OFS, 8'(k % 16));
      t.user = user_of(0, FPART, 1'b1);
      track((wla + i) | (LOCK_OFS >> 6), K_LCK, wdata_line(t), what);
      lk.add_locked((wla + i) | (LOCK_OFS >> 6));
      env.masters[k%env.np].issue(t);
      k++;
    end
    env.wait_idle(100000, {what, ": locked lines"});
    lock_fill(1'b0, 1'b0, 1'b0, 0, what);
    // ordinary dirty lines in the unlocked ways, the same sets
    k = 0;
    for (int unsigned i = 0; i < 44; i++) begin
      if (i >= 8 && i < 40) continue;
      t      = env.seq.line(1'b1, (wla + i) << 6 | ORD_OFS, 8'(k % 16));
      t.user = user_of(0, 0, 1'b1);
      track((wla + i) | (ORD_OFS >> 6), K_ORD, wdata_line(t), what);
      env.masters[k%env.np].issue(t);
      k++;
    end
    env.wait_idle(100000, {what, ": ordinary lines"});
    // each line went where the allocation rules put it
    foreach (ln[i]) begin
      if (!gib_tb_maint_obs::inst_way.exists(ln[i].la)) begin
        check(1'b0, $sformatf("%s: line %010h never installed", what, ln[i].la << 6));
        continue;
      end
      check(
          gib_tb_maint_obs::inst_bank[ln[i].la] == ln[i].bank &&
            gib_tb_maint_obs::inst_way[ln[i].la] == ln[i].way,
          $sformatf(
          "%s: line %010h installed in bank %0d way %0d, expected bank %0d way %0d",
          what,
          ln[i].la << 6,
          gib_tb_maint_obs::inst_bank[ln[i].la],
          gib_tb_maint_obs::inst_way[ln[i].la],
          ln[i].bank,
          ln[i].way
          ));
    end
    check_tracker_clean({what, ": after the writes"});
    // the operation
    case (scope)
      S_RANGE: run_cmd(op, incl, S_RANGE, wla, wla + 63, 0, 0, 0, what);
      S_SETWAY: begin
        // the first window line, then the locked and the ordinary line of its set
        tgt = 0;
        tl  = 0;
        to  = 0;
        foreach (ln[i]) begin
          if (ln[i].kind == K_WIN) begin
            tgt = i;
            break;
          end
        end
        foreach (ln[i]) begin
          if (ln[i].bank != ln[tgt].bank || ln[i].set != ln[tgt].set) continue;
          if (ln[i].kind == K_LCK) tl = i;
          if (ln[i].kind == K_ORD) to = i;
        end
        check(ln[tl].kind == K_LCK && ln[to].kind == K_ORD, $sformatf(
              "%s: test setup: no locked or ordinary line in the set of line %010h",
              what,
              ln[tgt].la << 6
              ));
        run_cmd(op, incl, S_SETWAY, 0, 0, ln[tgt].bank, ln[tgt].set, ln[tgt].way, {
                what, ": window line's way"});
        run_cmd(op, incl, S_SETWAY, 0, 0, ln[tl].bank, ln[tl].set, ln[tl].way, {
                what, ": locked line's way"});
        run_cmd(op, incl, S_SETWAY, 0, 0, ln[to].bank, ln[to].set, ln[to].way, {
                what, ": ordinary line's way"});
      end
      default: run_cmd(op, incl, S_ALL, 0, 0, 0, 0, 0, what);
    endcase
    // release keeping the lines: window lines become ordinary dirty lines in locked ways
    car_release_keep(0, 1'b0, {what, ": release"});
    foreach (ln[i]) begin
      if (ln[i].kind != K_WIN) continue;
      ln[i].kind = K_LCK;
      // a window line discarded by the operation: memory's value is the line's from now on
      if (!ln[i].valid) begin
        env.model.allow_memory(env.mem, ln[i].la, ln[i].la);
        env.model.adopt_memory(env.mem, ln[i].la, ln[i].la);
      end
    end
    check_tracker_clean({what, ": after the release"});
    quiesce_clean({what, ": quiesce"});
    // empty the cache for the next case
    run_cmd(OP_CLEAN_INVAL, 1'b1, S_ALL, 0, 0, 0, 0, 0, {what, ": closing clean-invalidate"});
    lock_ways(16'h0, {what, ": unlock"}, refused);
    if (gib_dv_log::errors == e0) n_cases++;
    else n_failed++;
    verdict = (gib_dv_log::errors == e0) ? "as specified" : "FAILED";
    gib_dv_log::info(name, $sformatf("%s: %s", what, verdict));
  endtask

  virtual task run();
    int unsigned c;
    env.set_full_speed();
    env.mem.set_latency(20, 40, 10, 30);
    prefetch_off();
    lmask    = top_ways(2);
    n_cases  = 0;
    n_failed = 0;
    set_policy(1'b1);
    c = 0;
    for (int unsigned s = S_RANGE; s <= S_ALL; s++) begin
      for (int unsigned op = OP_CLEAN; op <= OP_CLEAN_INVAL; op++) begin
        for (int unsigned incl = 0; incl < 2; incl++) begin
          run_case(c, op, 1'(incl), s);
          c++;
        end
      end
    end
    gib_dv_log::info(name, $sformatf("%0d of %0d cases as specified", n_cases, c));
    set_policy(1'b0);
    env.readback(name);
  endtask
endclass
