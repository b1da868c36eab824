// gib_ace_l1: write-back L1 data cache model on one coherent slave port (ACE master).
//
// Function: a small cache (SETS x WAYS lines of 64 bytes, LRU) with the ACE states of the
//   snoop filter chapter (UniqueDirty, UniqueClean, SharedClean, Invalid) behind a core that
//   runs the tests' operations in call order, one at a time:
//     load(addr, n, data)           hit, or ReadShared of the whole line (INCR, aligned)
//     store(addr, n, data)          hit Unique; SharedClean -> CleanUnique; miss -> ReadUnique
//     load_line(la, v), store_line(la, v)  whole line; a store miss uses MakeUnique
//     read_once / read_nosnoop(addr, n, data, resp)    non-cached, within a line (the L1
//                                   first writes back or evicts its own copy)
//     write_unique / write_nosnoop(addr, n, data, bresp)
//     atomic(addr, atop, n, opnd, cmp, old, resp)   shareable AXI5 atomic (ATOP_SWAP,
//                                   ATOP_CMP: n = 4 with outbound 8 bytes, ATOP_LDADD); an
//                                   atomic queued with nonshare set is non-shareable (the L1
//                                   first writes back or evicts its own copy)
//     evict(la)                     WriteBack (dirty), Evict or silently dropped (clean)
//     flush()                       every line out (WriteBack or Evict, never silent)
//   n = 1, 2, 4 or 8 bytes, aligned; byte k of an access is data[8k+:8]. A victim is evicted
//   as evict() does. A line with a WriteBack or Evict outstanding stays in the write-back
//   buffer, answers snoops from there, and no new transaction goes to it until its B.
//   RACK follows the last R beat of every read (0 to rack_delay_max cycles later), none an
//   atomic's R data (an atomic is a write transaction) unless rack_atomic is set (a protocol
//   error, for negative tests only), WACK every B.
//   Snoops: AC taken with acready_pct; each response is given in AC order 0 to cr_delay_max
//   cycles later, never waiting for the L1's own transactions. CleanInvalid invalidates;
//   ReadClean keeps SharedClean (or drops the line, rc_drop_pct, IsShared = 0); dirty data is
//   passed on CD with PassDirty = 1; IsShared is the state kept, WasUnique the state before.
//   Error injection: inj_cr_error_n responses with CRRESP.Error, inj_poison_n data responses
//   with CDPOISON on word inj_poison_word, inj_hold_n snoops not answered until
//   release_held(). Knobs of a load's read: rs_arsnoop (ARSNOOP of its ReadShared: ReadShared,
//   ReadClean or ReadNotSharedDirty, all read as ReadShared by the cache), rd_err_ok (a
//   ReadShared or ReadUnique answered with an error completes its operation with resp set and
//   nothing installed, for a test that checks the error itself). Checks: RRESP[3:2] of every
//   read per the chapter's tables, RLAST, one R beat for CleanUnique and MakeUnique, OKAY on
//   fills (unless rd_err_ok), WriteBack and Evict. Observers (gib_ace_l1_obs) see every store,
//   load, port transaction and snoop.
// Timing: step() once per rising clk edge samples the handshakes of the cycle that ended,
//   applies fills, B responses and snoops, runs the core, then drives the next cycle.
class gib_ace_l1;
  typedef enum int {
    L1_I  = 0,
    L1_SC = 1,
    L1_UC = 2,
    L1_UD = 3
  } l1_state_e;
  typedef struct {
    logic [4:0]   cr;
    bit           data;
    logic [511:0] line_data;
    logic [7:0]   poison;
    longint       ready;
    bit           held;
    longint       addr;
  } snp_rsp_s;

  localparam int unsigned SETS = 8;
  localparam int unsigned WAYS = 2;
  localparam int unsigned IDS = 16;
  localparam logic [5:0] ATOP_LDADD = 6'b100000;
  localparam logic [5:0] ATOP_SWAP = 6'b110000;
  localparam logic [5:0] ATOP_CMP = 6'b110001;
  localparam logic [1:0] DOM_NONSHARE = 2'b00;
  localparam logic [1:0] DOM_INNER = 2'b01;

  virtual gib_ace_l1_if vif;
  string name;
  int unsigned port;
  int unsigned bus_bytes;
  int unsigned line_beats;
  gib_ace_l1_obs obs[$];
  // Knobs
  int unsigned acready_pct;
  int unsigned cr_delay_max;
  int unsigned rack_delay_max;
  bit rack_atomic;  // RACK also after an atomic's last R beat (a protocol error)
  int unsigned silent_evict_pct;
  int unsigned rc_drop_pct;
  int unsigned rready_pct;
  int unsigned bready_pct;
  int unsigned ar_delay_max;
  // Error injection
  int unsigned inj_cr_error_n;
  int unsigned inj_poison_n;
  int unsigned inj_poison_word;
  int unsigned inj_hold_n;
  // Read knobs
  logic [3:0] rs_arsnoop;
  bit rd_err_ok;
  // Cache
  l1_state_e st[SETS][WAYS];
  longint tag[SETS][WAYS];  // line address
  logic [511:0] dat[SETS][WAYS];
  bit reserved[SETS][WAYS];  // a fill is outstanding into the way
  int unsigned lru[SETS];  // way replaced next
  // Write-back buffer, by line: the WriteBack or Evict, the data, dirty until a snoop took it
  gib_ace_l1_op wb_op[longint];
  logic [511:0] wb_data[longint];
  bit wb_dirty[longint];
  // Core
  gib_ace_l1_op ops[$];
  gib_ace_l1_op cur;
  gib_ace_l1_op cur_tx;  // the port transaction the current operation waits for
  // Channels
  gib_ace_l1_op ar_q[$];
  gib_ace_l1_op aw_q[$];
  gib_ace_l1_op w_q[$];
  gib_ace_l1_op ar_cur;
  gib_ace_l1_op aw_cur;
  gib_ace_l1_op w_cur;
  gib_ace_l1_op rd_id[IDS];
  gib_ace_l1_op wr_id[IDS];
  int unsigned ar_wait;
  int unsigned w_beat;
  longint rack_due[$];
  longint wack_due[$];
  longint last_rack;
  longint last_wack;
  snp_rsp_s cr_q[$];
  logic [255:0] cd_data_q[$];
  logic [3:0] cd_poison_q[$];
  bit cd_last_q[$];
  longint cyc;
  gib_ace_l1_op last_read;  // the last read completed on the port (latency measurements)
  // Statistics
  longint n_ac;
  longint n_snoop[2];  // ReadClean, CleanInvalid
  longint n_snoop_data;
  longint n_snoop_wb;
  longint n_tx[16];  // by gib_ace_l1_op::tx_e
  longint n_loads;
  longint n_stores;
  longint n_hits;

  function new(string name_i, int unsigned port_i, virtual gib_ace_l1_if vif_i,
               int unsigned bus_bytes_i);
    name             = name_i;
    port             = port_i;
    vif              = vif_i;
    bus_bytes        = bus_bytes_i;
    line_beats       = 64 / bus_bytes;
    acready_pct      = 70;
    cr_delay_max     = 20;
    rack_delay_max   = 3;
    rack_atomic      = 1'b0;
    silent_evict_pct = 25;
    rc_drop_pct      = 0;
    rready_pct       = 90;
    bready_pct       = 90;
    ar_delay_max     = 2;
    inj_cr_error_n   = 0;
    inj_poison_n     = 0;
    inj_poison_word  = 0;
    inj_hold_n       = 0;
    rs_arsnoop       = gib_pkg::ARSNOOP_READ_SHARED;
    rd_err_ok        = 1'b0;
    cyc              = 0;
    last_read        = null;
    n_ac             = 0;
    n_snoop[0]       = 0;
    n_snoop[1]       = 0;
    n_snoop_data     = 0;
    n_snoop_wb       = 0;
    n_loads          = 0;
    n_stores         = 0;
    n_hits           = 0;
    foreach (n_tx[i]) n_tx[i] = 0;
    clear();
  endfunction

  // Empty cache and channels (reset)
  function void clear();
    for (int unsigned s = 0; s < SETS; s++) begin
      lru[s] = 0;
      for (int unsigned w = 0; w < WAYS; w++) begin
        st[s][w]       = L1_I;
        tag[s][w]      = -1;
        dat[s][w]      = '0;
        reserved[s][w] = 1'b0;
      end
    end
    wb_op.delete();
    wb_data.delete();
    wb_dirty.delete();
    ar_q.delete();
    aw_q.delete();
    w_q.delete();
    ar_cur = null;
    aw_cur = null;
    w_cur  = null;
    cur    = null;
    cur_tx = null;
    for (int unsigned i = 0; i < IDS; i++) begin
      rd_id[i] = null;
      wr_id[i] = null;
    end
    ar_wait   = 0;
    w_beat    = 0;
    last_rack = 0;
    last_wack = 0;
    rack_due.delete();
    wack_due.delete();
    cr_q.delete();
    cd_data_q.delete();
    cd_poison_q.delete();
    cd_last_q.delete();
  endfunction

  // ---------------------------------------------------------------- test operations ----
  function gib_ace_l1_op queue_op(gib_ace_l1_op::op_e k, longint a, int unsigned n,
                                  logic [511:0] d);
    gib_ace_l1_op o;
    o          = new(k);
    o.addr     = a;
    o.n        = n;
    o.data     = d;
    o.t_queued = cyc;
    ops.push_back(o);
    return o;
  endfunction

  task wait_op(gib_ace_l1_op o);
    while (!o.done) @(posedge vif.clk);
  endtask

  task load(longint a, int unsigned n, output logic [63:0] d);
    gib_ace_l1_op o;
    o = queue_op(gib_ace_l1_op::OP_LOAD, a, n, '0);
    wait_op(o);
    d = o.data[63:0];
  endtask

  task store(longint a, int unsigned n, logic [63:0] d);
    gib_ace_l1_op o;
    o = queue_op(gib_ace_l1_op::OP_STORE, a, n, 512'(d));
    wait_op(o);
  endtask

  task load_line(longint la, output logic [511:0] d);
    gib_ace_l1_op o;
    o = queue_op(gib_ace_l1_op::OP_LOAD_LINE, la & ~longint'(63), 64, '0);
    wait_op(o);
    d = o.data;
  endtask

  task store_line(longint la, logic [511:0] d);
    gib_ace_l1_op o;
    o = queue_op(gib_ace_l1_op::OP_STORE_LINE, la & ~longint'(63), 64, d);
    wait_op(o);
  endtask

  task read_once(longint a, int unsigned n, output logic [63:0] d, output logic [1:0] resp);
    gib_ace_l1_op o;
    o = queue_op(gib_ace_l1_op::OP_READ_ONCE, a, n, '0);
    wait_op(o);
    d    = o.data[63:0];
    resp = o.resp;
  endtask

  task read_nosnoop(longint a, int unsigned n, output logic [63:0] d, output logic [1:0] resp);
    gib_ace_l1_op o;
    o = queue_op(gib_ace_l1_op::OP_READ_NOSNOOP, a, n, '0);
    wait_op(o);
    d    = o.data[63:0];
    resp = o.resp;
  endtask

  task write_unique(longint a, int unsigned n, logic [63:0] d, output logic [1:0] bresp);
    gib_ace_l1_op o;
    o = queue_op(gib_ace_l1_op::OP_WRITE_UNIQUE, a, n, 512'(d));
    wait_op(o);
    bresp = o.resp;
  endtask

  task write_nosnoop(longint a, int unsigned n, logic [63:0] d, output logic [1:0] bresp);
    gib_ace_l1_op o;
    o = queue_op(gib_ace_l1_op::OP_WRITE_NOSNOOP, a, n, 512'(d));
    wait_op(o);
    bresp = o.resp;
  endtask

  // Shareable atomic of n target bytes at a; opnd: the swap value or the addend; cmp: the
  // compare value of ATOP_CMP; old: the returned original value
  task atomic(longint a, logic [5:0] atop, int unsigned n, logic [63:0] opnd, logic [63:0] cmp,
              output logic [63:0] old, output logic [1:0] resp);
    gib_ace_l1_op o;
    o      = queue_op(gib_ace_l1_op::OP_ATOMIC, a, n, 512'(opnd));
    o.atop = atop;
    o.cmp  = cmp;
    wait_op(o);
    old  = o.data[63:0];
    resp = o.resp;
  endtask

  task evict(longint la);
    gib_ace_l1_op o;
    o = queue_op(gib_ace_l1_op::OP_EVICT, la & ~longint'(63), 64, '0);
    wait_op(o);
  endtask

  task flush();
    gib_ace_l1_op o;
    o = queue_op(gib_ace_l1_op::OP_FLUSH, 0, 0, '0);
    wait_op(o);
  endtask

  function void release_held();
    foreach (cr_q[i]) cr_q[i].held = 1'b0;
  endfunction

  function bit idle();
    return ops.size() == 0 && cur == null && wb_op.size() == 0 && ar_q.size() == 0 &&
        aw_q.size() == 0 && ar_cur == null && aw_cur == null && w_cur == null &&
        w_q.size() == 0 && outstanding() == 0;
  endfunction

  function int unsigned outstanding();
    int unsigned k;
    k = 0;
    for (int unsigned i = 0; i < IDS; i++) begin
      if (rd_id[i] != null) k++;
      if (wr_id[i] != null) k++;
    end
    return k;
  endfunction

  function bit snoop_idle();
    return cr_q.size() == 0 && cd_data_q.size() == 0;
  endfunction

  // ---------------------------------------------------------------- cache lookup ----
  function int unsigned set_of(longint la);
    return int'(la % SETS);
  endfunction

  function bit find(longint la, output int unsigned s, output int unsigned w);
    s = set_of(la);
    w = 0;
    for (int unsigned k = 0; k < WAYS; k++) begin
      if (st[s][k] != L1_I && tag[s][k] == la) begin
        w = k;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function l1_state_e state_of(longint la);
    int unsigned s;
    int unsigned w;
    la = la >> 6;
    if (find(la, s, w)) return st[s][w];
    return L1_I;
  endfunction

  function bit in_wb(longint la);
    return wb_op.exists(la >> 6);
  endfunction

  // Lines held (valid), for the checker's invariants
  function void held_lines(ref longint la[$], ref l1_state_e sq[$]);
    la.delete();
    sq.delete();
    for (int unsigned s = 0; s < SETS; s++)
    for (int unsigned w = 0; w < WAYS; w++)
    if (st[s][w] != L1_I) begin
      la.push_back(tag[s][w]);
      sq.push_back(st[s][w]);
    end
  endfunction

  // Line addresses held (valid), for the testbench top's directory probe
  function void held_addrs(ref longint la[$]);
    la.delete();
    for (int unsigned s = 0; s < SETS; s++)
    for (int unsigned w = 0; w < WAYS; w++) if (st[s][w] != L1_I) la.push_back(tag[s][w]);
  endfunction

  // 1 when the L1 holds line la (line address) UniqueClean or UniqueDirty
  function bit holds_unique(longint la);
    int unsigned s;
    int unsigned w;
    if (!find(la, s, w)) return 1'b0;
    return st[s][w] == L1_UC || st[s][w] == L1_UD;
  endfunction

  function void touch(int unsigned s, int unsigned w);
    lru[s] = (w + 1) % WAYS;
  endfunction

  // Bytes [off, off + n) of line v, as byte k at [8k+:8]
  static function logic [511:0] extract(logic [511:0] v, int unsigned off, int unsigned n);
    logic [511:0] r;
    r = '0;
    for (int unsigned k = 0; k < n; k++) r[k*8+:8] = v[(off+k)*8+:8];
    return r;
  endfunction

  static function logic [511:0] insert(logic [511:0] v, int unsigned off, int unsigned n,
                                       logic [511:0] d);
    for (int unsigned k = 0; k < n; k++) v[(off+k)*8+:8] = d[k*8+:8];
    return v;
  endfunction

  // ---------------------------------------------------------------- transactions ----
  function gib_ace_l1_op new_tx(gib_ace_l1_op::tx_e k, longint la, gib_ace_l1_op parent);
    gib_ace_l1_op t;
    t        = new();
    t.tx     = k;
    t.line   = la;
    t.parent = parent;
    t.axaddr = 40'(la << 6);
    t.len    = line_beats - 1;
    t.size   = $clog2(bus_bytes);
    t.burst  = 1;
    t.has_r  = 1'b1;
    t.has_w  = 1'b0;
    n_tx[int'(k)]++;
    return t;
  endfunction

  // A single-beat access of n bytes at a (non-cached reads and writes, atomics)
  function void narrow(gib_ace_l1_op t, longint a, int unsigned n);
    t.axaddr = 40'(a);
    t.len    = 0;
    t.size   = $clog2(n);
  endfunction

  function void set_wdata_line(gib_ace_l1_op t, logic [511:0] v);
    t.wdata = new[line_beats];
    t.wstrb = new[line_beats];
    for (int unsigned b = 0; b < line_beats; b++) begin
      t.wdata[b] = '0;
      t.wstrb[b] = '0;
      for (int unsigned l = 0; l < bus_bytes; l++) begin
        t.wdata[b][l*8+:8] = v[(b*bus_bytes+l)*8+:8];
        t.wstrb[b][l]      = 1'b1;
      end
    end
  endfunction

  // One beat carrying the bytes of d (byte k at [8k+:8]) at a, n bytes strobed
  function void set_wdata_narrow(gib_ace_l1_op t, longint a, int unsigned n, logic [511:0] d);
    int unsigned lane;
    t.wdata    = new[1];
    t.wstrb    = new[1];
    t.wdata[0] = '0;
    t.wstrb[0] = '0;
    for (int unsigned k = 0; k < n; k++) begin
      lane                  = int'((a + k) % bus_bytes);
      t.wdata[0][lane*8+:8] = d[k*8+:8];
      t.wstrb[0][lane]      = 1'b1;
    end
  endfunction

  // The burst for the checkers (gib_axi_txn layout)
  function void build_axi(gib_ace_l1_op t, bit is_write);
    gib_axi_txn x;
    x           = new();
    x.is_write  = is_write;
    x.port      = port;
    x.addr      = t.axaddr;
    x.len       = t.len;
    x.size      = t.size;
    x.burst     = t.burst;
    x.atop      = (t.tx == gib_ace_l1_op::TX_ATOMIC) ? t.parent.atop : '0;
    x.bus_bytes = bus_bytes;
    x.t_start   = cyc;
    if (is_write) begin
      x.wdata = new[t.beats()];
      x.wstrb = new[t.beats()];
      x.wuser = new[t.beats()];
      for (int unsigned b = 0; b < t.beats(); b++) begin
        x.wdata[b] = t.has_w ? t.wdata[b] : '0;
        x.wstrb[b] = t.has_w ? t.wstrb[b] : '0;
        x.wuser[b] = '0;
      end
    end
    x.rdata = new[t.beats()];
    x.rresp = new[t.beats()];
    foreach (x.rdata[i]) begin
      x.rdata[i] = '0;
      x.rresp[i] = '0;
    end
    t.axi = x;
  endfunction

  function void clear_rdata(gib_ace_l1_op t);
    t.rdata = new[t.beats()];
    t.rresp = new[t.beats()];
    foreach (t.rdata[i]) begin
      t.rdata[i] = '0;
      t.rresp[i] = '0;
    end
  endfunction

  function void issue_read(gib_ace_l1_op t);
    clear_rdata(t);
    if (t.axi == null) build_axi(t, 1'b0);
    ar_q.push_back(t);
  endfunction

  function void issue_write(gib_ace_l1_op t);
    if (t.axi == null) build_axi(t, 1'b1);
    if (t.has_r) clear_rdata(t);
    aw_q.push_back(t);
  endfunction

  // Evicts way w of set s: WriteBack (dirty), Evict or, if allowed, silent (clean)
  function void start_evict(int unsigned s, int unsigned w, bit allow_silent);
    gib_ace_l1_op t;
    longint       la;
    la = tag[s][w];
    if (st[s][w] == L1_UD) begin
      t       = new_tx(gib_ace_l1_op::TX_WRITE_BACK, la, null);
      t.has_w = 1'b1;
      t.has_r = 1'b0;
      set_wdata_line(t, dat[s][w]);
      wb_op[la]    = t;
      wb_data[la]  = dat[s][w];
      wb_dirty[la] = 1'b1;
      issue_write(t);
    end else if (!(allow_silent && ($urandom % 100) < silent_evict_pct)) begin
      t            = new_tx(gib_ace_l1_op::TX_EVICT, la, null);
      t.has_r      = 1'b0;
      wb_op[la]    = t;
      wb_data[la]  = dat[s][w];
      wb_dirty[la] = 1'b0;
      issue_write(t);
    end
    st[s][w] = L1_I;
  endfunction

  // A way of line la's set for a fill: an invalid one, else the LRU victim evicted
  function bit alloc_way(longint la, output int unsigned s, output int unsigned w);
    s = set_of(la);
    w = 0;
    for (int unsigned k = 0; k < WAYS; k++) begin
      if (st[s][k] == L1_I && !reserved[s][k]) begin
        w = k;
        return 1'b1;
      end
    end
    for (int unsigned j = 0; j < WAYS; j++) begin
      w = (lru[s] + j) % WAYS;
      if (!reserved[s][w]) begin
        start_evict(s, w, 1'b1);
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------- the core ----
  function void finish_op(gib_ace_l1_op o);
    o.done   = 1'b1;
    o.t_done = cyc;
    cur      = null;
    cur_tx   = null;
  endfunction

  function void do_load(gib_ace_l1_op o, int unsigned s, int unsigned w);
    int unsigned off;
    off    = int'(o.addr % 64);
    o.data = extract(dat[s][w], off, o.n);
    n_loads++;
    foreach (obs[i]) obs[i].l1_load(port, o.addr, o.n, o.data, cyc);
    touch(s, w);
    finish_op(o);
  endfunction

  function void do_store(gib_ace_l1_op o, int unsigned s, int unsigned w);
    int unsigned off;
    off       = int'(o.addr % 64);
    dat[s][w] = insert(dat[s][w], off, o.n, o.data);
    st[s][w]  = L1_UD;
    n_stores++;
    foreach (obs[i]) obs[i].l1_store(port, o.addr, o.n, o.data, cyc);
    touch(s, w);
    finish_op(o);
  endfunction

  function void exec_core();
    gib_ace_l1_op o;
    gib_ace_l1_op t;
    longint       la;
    int unsigned  s;
    int unsigned  w;
    bit           hit;
    if (cur == null && ops.size() != 0) cur = ops.pop_front();
    if (cur == null || cur_tx != null) return;
    o  = cur;
    la = o.addr >> 6;
    case (o.op)
      gib_ace_l1_op::OP_FLUSH: begin
        for (s = 0; s < SETS; s++)
        for (w = 0; w < WAYS; w++) if (st[s][w] != L1_I) start_evict(s, w, 1'b0);
        if (wb_op.size() == 0) finish_op(o);
        return;
      end
      gib_ace_l1_op::OP_EVICT: begin
        if (find(la, s, w)) start_evict(s, w, 1'b1);
        if (!wb_op.exists(la)) finish_op(o);
        return;
      end
      default: ;
    endcase
    if (wb_op.exists(la)) return;  // no new transaction to a line being evicted
    hit = find(la, s, w);
    case (o.op)
      gib_ace_l1_op::OP_LOAD, gib_ace_l1_op::OP_LOAD_LINE: begin
        if (hit) begin
          n_hits++;
          do_load(o, s, w);
          return;
        end
        if (!alloc_way(la, s, w)) return;
        t              = new_tx(gib_ace_l1_op::TX_READ_SHARED, la, o);
        t.way          = w;
        reserved[s][w] = 1'b1;
        cur_tx         = t;
        issue_read(t);
      end
      gib_ace_l1_op::OP_STORE, gib_ace_l1_op::OP_STORE_LINE: begin
        if (hit && (st[s][w] == L1_UC || st[s][w] == L1_UD)) begin
          n_hits++;
          do_store(o, s, w);
          return;
        end
        if (hit) begin
          t      = new_tx(gib_ace_l1_op::TX_CLEAN_UNIQUE, la, o);
          t.way  = w;
          cur_tx = t;
          issue_read(t);
          return;
        end
        if (!alloc_way(la, s, w)) return;
        t = new_tx(
            (o.op == gib_ace_l1_op::OP_STORE_LINE) ? gib_ace_l1_op::TX_MAKE_UNIQUE :
                       gib_ace_l1_op::TX_READ_UNIQUE,
            la,
            o
        );
        t.way = w;
        reserved[s][w] = 1'b1;
        cur_tx = t;
        issue_read(t);
      end
      gib_ace_l1_op::OP_READ_ONCE, gib_ace_l1_op::OP_READ_NOSNOOP: begin
        // A non-cached read of a line this L1 holds would miss its own dirty data
        if (hit) begin
          start_evict(s, w, 1'b0);
          return;
        end
        t = new_tx(
            (o.op == gib_ace_l1_op::OP_READ_ONCE) ? gib_ace_l1_op::TX_READ_ONCE :
                       gib_ace_l1_op::TX_READ_NOSNOOP,
            la,
            o
        );
        narrow(t, o.addr, o.n);
        cur_tx = t;
        issue_read(t);
      end
      gib_ace_l1_op::OP_WRITE_UNIQUE, gib_ace_l1_op::OP_WRITE_NOSNOOP: begin
        // WriteNoSnoop is not snooped: the L1 gives up its own copy first
        if (hit && o.op == gib_ace_l1_op::OP_WRITE_NOSNOOP) begin
          start_evict(s, w, 1'b0);
          return;
        end
        t = new_tx(
            (o.op == gib_ace_l1_op::OP_WRITE_UNIQUE) ? gib_ace_l1_op::TX_WRITE_UNIQUE :
                       gib_ace_l1_op::TX_WRITE_NOSNOOP,
            la,
            o
        );
        narrow(t, o.addr, o.n);
        t.has_w = 1'b1;
        t.has_r = 1'b0;
        set_wdata_narrow(t, o.addr, o.n, o.data);
        cur_tx = t;
        issue_write(t);
      end
      gib_ace_l1_op::OP_ATOMIC: begin
        logic [511:0] d;
        // A non-shareable atomic is not snooped: the L1 gives up its own copy first
        if (hit && o.nonshare) begin
          start_evict(s, w, 1'b0);
          return;
        end
        t       = new_tx(gib_ace_l1_op::TX_ATOMIC, la, o);
        t.has_w = 1'b1;
        t.has_r = 1'b1;
        if (o.atop == ATOP_CMP) begin
          // outbound 2n bytes: the compare value at the target, the swap value in the other
          // half of the container
          narrow(t, o.addr & ~longint'(2 * o.n - 1), 2 * o.n);
          t.axaddr = 40'(o.addr);
          d        = '0;
          if ((o.addr % (2 * o.n)) == 0) d = 512'({o.data[31:0], o.cmp[31:0]});
          else d = 512'({o.cmp[31:0], o.data[31:0]});
          set_wdata_narrow(t, o.addr & ~longint'(2 * o.n - 1), 2 * o.n, d);
        end else begin
          narrow(t, o.addr, o.n);
          set_wdata_narrow(t, o.addr, o.n, o.data);
        end
        cur_tx = t;
        issue_write(t);
      end
      default: gib_dv_log::error(name, $sformatf("unknown operation %0d", o.op));
    endcase
  endfunction

  // ---------------------------------------------------------------- completions ----
  function void rresp_check(gib_ace_l1_op t, logic [3:0] r);
    logic [1:0] exp;
    case (t.tx)
      gib_ace_l1_op::TX_READ_SHARED: exp = 2'b10;
      default:                       exp = 2'b00;
    endcase
    if (r[1:0] == 2'b00 && r[3:2] != exp)
      gib_dv_log::error(
          name, $sformatf(
          "%s: RRESP[3:2] = %b, expected %b (IsShared, PassDirty)", t.sprint(), r[3:2], exp));
  endfunction

  function logic [511:0] line_of_beats(gib_ace_l1_op t);
    logic [511:0] v;
    v = '0;
    for (int unsigned b = 0; b < line_beats; b++)
    for (int unsigned l = 0; l < bus_bytes; l++) v[(b*bus_bytes+l)*8+:8] = t.rdata[b][l*8+:8];
    return v;
  endfunction

  function logic [1:0] worst(gib_ace_l1_op t);
    logic [1:0] m;
    m = '0;
    foreach (t.rresp[i]) if (t.rresp[i][1:0] > m) m = t.rresp[i][1:0];
    return m;
  endfunction

  // A read (or an atomic's read data) has its last R beat
  function void read_complete(gib_ace_l1_op t);
    gib_ace_l1_op       o;
    int unsigned        s;
    int unsigned        w;
    logic         [1:0] r;
    o         = t.parent;
    s         = set_of(t.line);
    w         = t.way;
    r         = worst(t);
    last_read = t;
    case (t.tx)
      gib_ace_l1_op::TX_READ_SHARED, gib_ace_l1_op::TX_READ_UNIQUE: begin
        reserved[s][w] = 1'b0;
        if (r != 0) begin
          if (!rd_err_ok)
            gib_dv_log::error(name, $sformatf("%s answered RRESP %0d", t.sprint(), r));
          o.resp = r;
          finish_op(o);
          return;
        end
        tag[s][w] = t.line;
        dat[s][w] = line_of_beats(t);
        if (t.tx == gib_ace_l1_op::TX_READ_SHARED) begin
          st[s][w] = t.rresp[t.len][3] ? L1_SC : L1_UC;
          do_load(o, s, w);
        end else begin
          st[s][w] = L1_UC;
          if (o.op == gib_ace_l1_op::OP_LOAD || o.op == gib_ace_l1_op::OP_LOAD_LINE)
            do_load(o, s, w);
          else do_store(o, s, w);
        end
      end
      gib_ace_l1_op::TX_MAKE_UNIQUE: begin
        reserved[s][w] = 1'b0;
        if (r != 0) begin
          gib_dv_log::error(name, $sformatf("%s answered RRESP %0d", t.sprint(), r));
          finish_op(o);
          return;
        end
        tag[s][w] = t.line;
        dat[s][w] = '0;
        st[s][w]  = L1_UC;
        do_store(o, s, w);
      end
      gib_ace_l1_op::TX_CLEAN_UNIQUE: begin
        if (r != 0) begin
          gib_dv_log::error(name, $sformatf("%s answered RRESP %0d", t.sprint(), r));
          finish_op(o);
          return;
        end
        // A snoop serialised before the CleanUnique may have invalidated the copy: then the
        // store starts again as a miss (ReadUnique)
        if (st[s][w] != L1_I && tag[s][w] == t.line) begin
          st[s][w] = L1_UC;
          do_store(o, s, w);
        end else cur_tx = null;
      end
      gib_ace_l1_op::TX_READ_ONCE, gib_ace_l1_op::TX_READ_NOSNOOP: begin
        o.data = '0;
        for (int unsigned k = 0; k < o.n; k++)
        o.data[k*8+:8] = t.rdata[0][(int'((o.addr+k)%bus_bytes))*8+:8];
        o.resp = r;
        finish_op(o);
      end
      gib_ace_l1_op::TX_ATOMIC: begin
        o.data = '0;
        for (int unsigned k = 0; k < o.n; k++)
        o.data[k*8+:8] = t.rdata[0][(int'((o.addr+k)%bus_bytes))*8+:8];
        if (r > o.resp) o.resp = r;
        if (t.b_seen) finish_op(o);
      end
      default: gib_dv_log::error(name, {"R of a write ", t.sprint()});
    endcase
  endfunction

  function void write_complete(gib_ace_l1_op t, logic [1:0] bresp);
    gib_ace_l1_op o;
    o = t.parent;
    case (t.tx)
      gib_ace_l1_op::TX_WRITE_BACK, gib_ace_l1_op::TX_EVICT: begin
        if (bresp != 0)
          gib_dv_log::error(name, $sformatf("%s answered BRESP %0d", t.sprint(), bresp));
        wb_op.delete(t.line);
        wb_data.delete(t.line);
        wb_dirty.delete(t.line);
      end
      gib_ace_l1_op::TX_WRITE_UNIQUE, gib_ace_l1_op::TX_WRITE_NOSNOOP: begin
        o.resp = bresp;
        finish_op(o);
      end
      gib_ace_l1_op::TX_ATOMIC: begin
        if (bresp > o.resp) o.resp = bresp;
        if (t.beats_done > t.len) finish_op(o);
      end
      default: gib_dv_log::error(name, {"B of a read ", t.sprint()});
    endcase
  endfunction

  // ---------------------------------------------------------------- snoops ----
  function void take_snoop(longint a, logic [3:0] k);
    snp_rsp_s    r;
    longint      la;
    int unsigned s;
    int unsigned w;
    int unsigned st_before;
    bit          ci;
    la          = a >> 6;
    r.cr        = '0;
    r.data      = 1'b0;
    r.addr      = a;
    r.line_data = '0;
    r.poison    = '0;
    n_ac++;
    if (k == gib_pkg::ACSNOOP_CLEAN_INVALID) begin
      ci = 1'b1;
      n_snoop[1]++;
    end else begin
      if (k != gib_pkg::ACSNOOP_READ_CLEAN)
        gib_dv_log::error(name, $sformatf(
                          "ACSNOOP %b at %010h is neither ReadClean nor CleanInvalid", k, a));
      ci = 1'b0;
      n_snoop[0]++;
    end
    st_before = L1_I;
    if (find(la, s, w)) begin
      st_before                    = st[s][w];
      r.cr[gib_pkg::CR_WAS_UNIQUE] = (st[s][w] == L1_UC || st[s][w] == L1_UD);
      if (st[s][w] == L1_UD) begin
        r.data                       = 1'b1;
        r.line_data                  = dat[s][w];
        r.cr[gib_pkg::CR_PASS_DIRTY] = 1'b1;
      end
      if (ci || ($urandom % 100) < rc_drop_pct) st[s][w] = L1_I;
      else begin
        st[s][w]                    = L1_SC;
        r.cr[gib_pkg::CR_IS_SHARED] = 1'b1;
      end
    end else if (wb_op.exists(la)) begin
      n_snoop_wb++;
      if (wb_dirty[la]) begin
        st_before                    = L1_UD;
        r.data                       = 1'b1;
        r.line_data                  = wb_data[la];
        r.cr[gib_pkg::CR_PASS_DIRTY] = 1'b1;
        r.cr[gib_pkg::CR_WAS_UNIQUE] = 1'b1;
        wb_dirty[la]                 = 1'b0;
      end
    end
    r.cr[gib_pkg::CR_DATA_TRANSFER] = r.data;
    if (inj_cr_error_n != 0) begin
      inj_cr_error_n--;
      r.cr[gib_pkg::CR_ERROR] = 1'b1;
    end
    if (r.data && inj_poison_n != 0) begin
      inj_poison_n--;
      r.poison[inj_poison_word%8] = 1'b1;
    end
    r.held = 1'b0;
    if (inj_hold_n != 0) begin
      inj_hold_n--;
      r.held = 1'b1;
    end
    r.ready = cyc + ((cr_delay_max == 0) ? 0 : ($urandom % (cr_delay_max + 1)));
    if (r.data) n_snoop_data++;
    cr_q.push_back(r);
    foreach (obs[i]) obs[i].snoop(port, la, k, st_before, r.cr, cyc);
  endfunction

  // CD beats of a response with data, in wrap order from the snooped address
  function void push_cd(snp_rsp_s r);
    int unsigned         b0;
    int unsigned         b;
    int unsigned         wpb;
    logic        [255:0] d;
    logic        [  3:0] p;
    wpb = bus_bytes / 8;
    b0  = int'((r.addr % 64) / bus_bytes);
    for (int unsigned k = 0; k < line_beats; k++) begin
      b = (b0 + k) % line_beats;
      d = '0;
      p = '0;
      for (int unsigned l = 0; l < bus_bytes; l++) d[l*8+:8] = r.line_data[(b*bus_bytes+l)*8+:8];
      for (int unsigned q = 0; q < wpb; q++) p[q] = r.poison[b*wpb+q];
      cd_data_q.push_back(d);
      cd_poison_q.push_back(p);
      cd_last_q.push_back(k == line_beats - 1);
    end
  endfunction

  // ---------------------------------------------------------------- per cycle ----
  function void drive_idle();
    vif.arvalid <= 1'b0;
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.rready  <= 1'b0;
    vif.bready  <= 1'b0;
    vif.rack    <= 1'b0;
    vif.wack    <= 1'b0;
    vif.acready <= 1'b0;
    vif.crvalid <= 1'b0;
    vif.cdvalid <= 1'b0;
  endfunction

  task run();
    drive_idle();
    forever begin
      @(posedge vif.clk);
      step();
    end
  endtask

  // Reads use IDs 0 to IDS/2 - 1, writes the others, so that an atomic's R beats (with its
  // AW ID) never share an ID with a read
  function int unsigned free_id(bit wr);
    for (int unsigned i = wr ? IDS / 2 : 0; i < (wr ? IDS : IDS / 2); i++) begin
      if (!wr && rd_id[i] == null) return i;
      if (wr && wr_id[i] == null) return i;
    end
    return IDS;
  endfunction

  function void step();
    cyc++;
    if (!vif.rst_n) begin
      clear();
      drive_idle();
      return;
    end
    sample ();
    exec_core();
    drive();
  endfunction

  function void sample ();
    gib_ace_l1_op t;
    int unsigned  id;
    int unsigned  beat;
    // AR
    if (vif.arvalid && vif.arready && ar_cur != null) begin
      ar_cur.t_addr     = cyc;
      ar_cur.axi.t_addr = cyc;
      rd_id[ar_cur.id]  = ar_cur;
      foreach (obs[i]) obs[i].tx_addr(port, ar_cur, cyc);
      ar_cur = null;
    end
    // AW
    if (vif.awvalid && vif.awready && aw_cur != null) begin
      aw_cur.t_addr     = cyc;
      aw_cur.axi.t_addr = cyc;
      foreach (obs[i]) obs[i].tx_addr(port, aw_cur, cyc);
      if (!aw_cur.has_w) aw_cur.w_done = aw_cur.beats();
      aw_cur = null;
    end
    // W
    if (vif.wvalid && vif.wready && w_cur != null) begin
      w_cur.w_done++;
      w_beat++;
      if (w_beat > w_cur.len) w_cur = null;
    end
    // R
    if (vif.rvalid && vif.rready) begin
      id = int'(vif.rid);
      t  = (id < IDS) ? rd_id[id] : null;
      if (t == null && id < IDS && wr_id[id] != null && wr_id[id].tx == gib_ace_l1_op::TX_ATOMIC)
        t = wr_id[id];
      if (t == null) gib_dv_log::error(name, $sformatf("R beat of ID %0h with no read", id));
      else begin
        beat = t.beats_done;
        if (beat >= t.beats()) begin
          gib_dv_log::error(name, $sformatf("R beat %0d of %s beyond its length", beat, t.sprint()
                            ));
          beat = t.len;
        end
        t.rdata[beat]     = vif.rdata;
        t.rresp[beat]     = vif.rresp;
        t.axi.rdata[beat] = vif.rdata;
        t.axi.rresp[beat] = vif.rresp[1:0];
        if (beat == 0) t.axi.t_first = cyc;
        t.beats_done++;
        if (t.tx != gib_ace_l1_op::TX_ATOMIC) rresp_check(t, vif.rresp);
        foreach (obs[i]) obs[i].tx_beat(port, t, beat, cyc);
        // CleanUnique and MakeUnique are answered with one beat
        if (vif.rlast || t.tx == gib_ace_l1_op::TX_CLEAN_UNIQUE ||
            t.tx == gib_ace_l1_op::TX_MAKE_UNIQUE) begin
          if ((t.tx == gib_ace_l1_op::TX_CLEAN_UNIQUE || t.tx == gib_ace_l1_op::TX_MAKE_UNIQUE)
              ? !vif.rlast : (beat != t.len))
            gib_dv_log::error(name, $sformatf(
                              "RLAST = %0b on beat %0d of %s", vif.rlast, beat, t.sprint()));
          t.beats_done = t.beats();
          t.axi.t_done = cyc;
          // RACK after the last R beat of a read, in R order (AMBA ACE: RACK acknowledges a
          // read transaction; an atomic is a write transaction that returns R data); after an
          // atomic's read data only with rack_atomic
          if (t.tx != gib_ace_l1_op::TX_ATOMIC) rd_id[id] = null;
          if (t.tx != gib_ace_l1_op::TX_ATOMIC || rack_atomic) begin
            rack_due.push_back(next_due(last_rack, rack_delay_max));
            last_rack = rack_due[$];
          end
          foreach (obs[i]) obs[i].tx_done(port, t, cyc);
          read_complete(t);
          if (t.tx == gib_ace_l1_op::TX_ATOMIC && t.b_seen) wr_id[id] = null;
        end
      end
    end
    // B
    if (vif.bvalid && vif.bready) begin
      id = int'(vif.bid);
      t  = (id < IDS) ? wr_id[id] : null;
      if (t == null) gib_dv_log::error(name, $sformatf("B of ID %0h with no write", id));
      else begin
        if (t.w_done != t.beats())
          gib_dv_log::error(name, {"B before the last W beat of ", t.sprint()});
        t.b_seen     = 1'b1;
        t.axi.bresp  = vif.bresp;
        t.axi.t_done = cyc;
        wack_due.push_back(next_due(last_wack, 0));
        last_wack = wack_due[$];
        if (t.tx != gib_ace_l1_op::TX_ATOMIC || t.beats_done > t.len) wr_id[id] = null;
        foreach (obs[i]) obs[i].tx_done(port, t, cyc);
        write_complete(t, vif.bresp);
      end
    end
    // AC
    if (vif.acvalid && vif.acready) take_snoop(longint'(vif.acaddr), vif.acsnoop);
    // CR
    if (vif.crvalid && vif.crready && cr_q.size() != 0) begin
      if (cr_q[0].data) push_cd(cr_q[0]);
      void'(cr_q.pop_front());
    end
    // CD
    if (vif.cdvalid && vif.cdready && cd_data_q.size() != 0) begin
      void'(cd_data_q.pop_front());
      void'(cd_poison_q.pop_front());
      void'(cd_last_q.pop_front());
    end
  endfunction

  // WriteNoSnoop and non-shareable atomics go out with AWDOMAIN non-shareable
  function bit nonshare_write(gib_ace_l1_op t);
    if (t.tx == gib_ace_l1_op::TX_WRITE_NOSNOOP) return 1'b1;
    return t.tx == gib_ace_l1_op::TX_ATOMIC && t.parent.nonshare;
  endfunction

  function longint next_due(longint last, int unsigned dmax);
    longint d;
    d = cyc + ((dmax == 0) ? 0 : ($urandom % (dmax + 1)));
    if (d <= last) d = last + 1;
    return d;
  endfunction

  function void drive();
    int unsigned id;
    // AR
    if (ar_cur == null && ar_q.size() != 0) begin
      id = free_id(1'b0);
      if (id < IDS) begin
        ar_cur             = ar_q.pop_front();
        ar_cur.id          = 8'(id);
        ar_cur.axi.id      = 8'(id);
        ar_cur.axi.t_start = cyc;
        rd_id[id]          = ar_cur;  // reserved; outstanding from the handshake
        ar_wait            = (ar_delay_max == 0) ? 0 : ($urandom % (ar_delay_max + 1));
      end
    end
    if (ar_cur != null && ar_wait == 0) begin
      vif.arvalid  <= 1'b1;
      vif.arid     <= ar_cur.id;
      vif.araddr   <= ar_cur.axaddr;
      vif.arlen    <= 8'(ar_cur.len);
      vif.arsize   <= 3'(ar_cur.size);
      vif.arburst  <= 2'(ar_cur.burst);
      vif.arlock   <= 1'b0;
      vif.arcache  <= 4'b1111;
      vif.arprot   <= 3'b000;
      vif.aruser   <= '0;
      vif.arbar    <= 2'b00;
      vif.ardomain <= (ar_cur.tx == gib_ace_l1_op::TX_READ_NOSNOOP) ? DOM_NONSHARE : DOM_INNER;
      case (ar_cur.tx)
        gib_ace_l1_op::TX_READ_SHARED:  vif.arsnoop <= rs_arsnoop;
        gib_ace_l1_op::TX_READ_UNIQUE:  vif.arsnoop <= gib_pkg::ARSNOOP_READ_UNIQUE;
        gib_ace_l1_op::TX_CLEAN_UNIQUE: vif.arsnoop <= gib_pkg::ARSNOOP_CLEAN_UNIQUE;
        gib_ace_l1_op::TX_MAKE_UNIQUE:  vif.arsnoop <= gib_pkg::ARSNOOP_MAKE_UNIQUE;
        default:                        vif.arsnoop <= gib_pkg::ARSNOOP_READ_ONCE;
      endcase
    end else begin
      vif.arvalid <= 1'b0;
      if (ar_wait > 0) ar_wait--;
    end
    // AW (an atomic's ID must be free for reads too: its R beats carry the AW ID)
    if (aw_cur == null && aw_q.size() != 0) begin
      id = free_id(1'b1);
      if (id < IDS) begin
        aw_cur             = aw_q.pop_front();
        aw_cur.id          = 8'(id);
        aw_cur.axi.id      = 8'(id);
        aw_cur.axi.t_start = cyc;
        wr_id[id]          = aw_cur;
        if (aw_cur.has_w) w_q.push_back(aw_cur);
      end
    end
    if (aw_cur != null) begin
      vif.awvalid  <= 1'b1;
      vif.awid     <= aw_cur.id;
      vif.awaddr   <= aw_cur.axaddr;
      vif.awlen    <= 8'(aw_cur.len);
      vif.awsize   <= 3'(aw_cur.size);
      vif.awburst  <= 2'(aw_cur.burst);
      vif.awlock   <= 1'b0;
      vif.awcache  <= 4'b1111;
      vif.awprot   <= 3'b000;
      vif.awuser   <= '0;
      vif.awatop   <= (aw_cur.tx == gib_ace_l1_op::TX_ATOMIC) ? aw_cur.parent.atop : 6'b0;
      vif.awbar    <= 2'b00;
      vif.awdomain <= nonshare_write(aw_cur) ? DOM_NONSHARE : DOM_INNER;
      case (aw_cur.tx)
        gib_ace_l1_op::TX_WRITE_BACK: vif.awsnoop <= gib_pkg::AWSNOOP_WRITE_BACK;
        gib_ace_l1_op::TX_EVICT:      vif.awsnoop <= gib_pkg::AWSNOOP_EVICT;
        default:                      vif.awsnoop <= gib_pkg::AWSNOOP_WRITE_UNIQUE;
      endcase
    end else vif.awvalid <= 1'b0;
    // W (in AW order; W may not lead its AW here)
    if (w_cur == null && w_q.size() != 0 && w_q[0].t_addr >= 0) begin
      w_cur  = w_q.pop_front();
      w_beat = 0;
    end
    if (w_cur != null) begin
      vif.wvalid <= 1'b1;
      vif.wdata  <= w_cur.wdata[w_beat];
      vif.wstrb  <= w_cur.wstrb[w_beat];
      vif.wuser  <= '0;
      vif.wlast  <= (w_beat == w_cur.len);
    end else vif.wvalid <= 1'b0;
    vif.rready <= (($urandom % 100) < rready_pct);
    vif.bready <= (($urandom % 100) < bready_pct);
    // RACK, WACK: one pulse per completed read or write
    if (rack_due.size() != 0 && rack_due[0] <= cyc) begin
      vif.rack <= 1'b1;
      void'(rack_due.pop_front());
    end else vif.rack <= 1'b0;
    if (wack_due.size() != 0 && wack_due[0] <= cyc) begin
      vif.wack <= 1'b1;
      void'(wack_due.pop_front());
    end else vif.wack <= 1'b0;
    // AC, CR, CD
    vif.acready <= (($urandom % 100) < acready_pct);
    if (cr_q.size() != 0 && !cr_q[0].held && cr_q[0].ready <= cyc) begin
      vif.crvalid <= 1'b1;
      vif.crresp  <= cr_q[0].cr;
    end else vif.crvalid <= 1'b0;
    if (cd_data_q.size() != 0) begin
      vif.cdvalid  <= 1'b1;
      vif.cddata   <= cd_data_q[0];
      vif.cdpoison <= cd_poison_q[0];
      vif.cdlast   <= cd_last_q[0];
    end else vif.cdvalid <= 1'b0;
  endfunction

  function string state();
    string s;
    s = $sformatf(
        "%s: op %s, %0d ops queued, %0d outstanding, %0d in the write-back buffer",
        name,
        (cur == null) ? "none" : cur.op.name(),
        ops.size(),
        outstanding(),
        wb_op.size()
    );
    s = {
      s, $sformatf(", %0d snoop responses and %0d CD beats pending", cr_q.size(), cd_data_q.size())
    };
    for (int unsigned i = 0; i < IDS; i++) begin
      if (rd_id[i] != null) s = {s, "\n    read ", rd_id[i].sprint()};
      if (wr_id[i] != null) s = {s, "\n    write ", wr_id[i].sprint()};
    end
    return s;
  endfunction
endclass
