// gib_port_tb_model: reference model of the port's burst splitting, written from the AMBA AXI
//   Protocol Specification (transfer address, byte lanes, exclusive and atomic transactions)
//   and the project's specification (Interfaces: line request, atomic and exclusive flits;
//   Errors: requests the IP does not support).
//
// Function: predict() classifies a transaction, builds its expected line requests (operation,
//   line address, byte range, size, atop, PC, partition, hints, strobes and data at byte lanes)
//   and maps every R beat to a line and its active lanes, or to a local zero-data response.
//   A FIXED burst is one flit per beat, except a legal FIXED exclusive (AMBA AXI Protocol
//   Specification, section A7.2.4; gib_port: exclusives, FIXED bursts), which is one flit: a read
//   whose every beat returns the one line read, a write of all beats merged in beat order; an
//   INCR burst continues across a 4 KiB page (modulo 2^40); write strobes are masked to each
//   beat's active lanes (Interfaces, gib_port: write strobes outside the transfer).
// Latency, handshakes: none (functions only).
class gib_port_tb_model;
  localparam longint MASK40 = 64'h0000_00FF_FFFF_FFFF;
  gib_port_tb_cfg cfg;
  function new(gib_port_tb_cfg c);
    cfg = c;
  endfunction

  static function bit is_pow2(longint v);
    return (v > 0) && ((v & (v - 1)) == 0);
  endfunction

  static function int unsigned log2i(longint v);
    int unsigned r;
    r = 0;
    while ((64'd1 << r) < v) r++;
    return r;
  endfunction

  // Address_N of beat n (AXI transfer address rules), modulo 2^40
  function longint beat_addr(gib_port_tb_txn t, int unsigned n);
    longint nb;
    longint a;
    longint span;
    longint lower;
    nb = longint'(1) << t.size;
    a  = longint'(t.addr);
    case (t.burst)
      0: return a;
      2: begin
        span  = nb * (t.len + 1);
        lower = a - (a % span);
        return lower + ((a - lower + longint'(n) * nb) % span);
      end
      default: begin
        if (n == 0) return a;
        return ((a & ~(nb - 1)) + longint'(n) * nb) & MASK40;
      end
    endcase
  endfunction

  // Active byte lanes of a beat at address ba (narrow and unaligned transfers)
  function int unsigned lane_lo(longint ba);
    return int'(ba % cfg.bus_bytes);
  endfunction

  function int unsigned lane_hi(longint ba, int unsigned size);
    longint nb;
    nb = longint'(1) << size;
    return int'((ba & ~(nb - 1)) % cfg.bus_bytes) + int'(nb) - 1;
  endfunction

  // Line offset of bus lane 0 for a beat at address ba
  function int unsigned bus_off(longint ba);
    return int'((ba & ~longint'(cfg.bus_bytes - 1)) & 63);
  endfunction

  // Unsupported requests (Errors: requests the IP does not support)
  function bit unsupported(gib_port_tb_txn t);
    if (t.burst == 3) return 1'b1;
    if ((longint'(1) << t.size) > cfg.bus_bytes) return 1'b1;
    if (t.burst == 2) begin
      if (!(t.len == 1 || t.len == 3 || t.len == 7 || t.len == 15)) return 1'b1;
      if ((longint'(t.addr) % (longint'(1) << t.size)) != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Exclusive access rules (AMBA AXI Protocol Specification, section A7.2.4; Interfaces:
  // exclusive accesses): total size (beats x size) a power of two of at most 128 bytes, address
  // aligned to it, at most 16 beats, any burst type; the port makes exclusive only those whose
  // monitored block (the aligned block of the total) lies in one line: total at most 64 bytes.
  function bit excl_ok(gib_port_tb_txn t);
    longint total;
    total = (longint'(1) << t.size) * (t.len + 1);
    if (t.len > 15) return 1'b0;
    if (!is_pow2(total) || total > 128) return 1'b0;
    if ((longint'(t.addr) % total) != 0) return 1'b0;
    if (total > 64) return 1'b0;
    return 1'b1;
  endfunction

  function int unsigned atop_type(gib_port_tb_txn t);
    return int'(t.atop[5:4]);
  endfunction

  function bit is_compare(gib_port_tb_txn t);
    return t.atop == 6'b110001;
  endfunction

  // An atomic that returns read data: AWATOP[5] set (Load, Swap, Compare, and the reserved
  // encodings of type 11, answered SLVERR on R: Port, Decision (atomics that return data))
  function bit atomic_reads(gib_port_tb_txn t);
    return t.atop[5];
  endfunction

  // Legal atomics (Interfaces: decision, legal atomics)
  function bit atomic_legal(gib_port_tb_txn t);
    longint nb;
    longint outb;
    nb   = longint'(1) << t.size;
    outb = nb * (t.len + 1);
    if (t.lock) return 1'b0;
    if (atop_type(t) == 3 && t.atop != 6'b110000 && t.atop != 6'b110001) return 1'b0;
    if (nb > cfg.bus_bytes) return 1'b0;
    if (!is_compare(t)) begin
      if (t.len != 0 || t.burst != 1) return 1'b0;
      if (nb > 8) return 1'b0;
      if ((longint'(t.addr) % nb) != 0) return 1'b0;
      return 1'b1;
    end
    if (!is_pow2(outb) || outb < 2 || outb > 32) return 1'b0;
    if ((longint'(t.addr) % (outb / 2)) != 0) return 1'b0;
    if (outb <= cfg.bus_bytes) begin
      return (t.len == 0) && (t.burst == 1);
    end
    if (nb != cfg.bus_bytes) return 1'b0;
    if ((longint'(t.addr) % outb) == 0) return t.burst == 1;
    return t.burst == 2;
  endfunction

  // Fields common to every flit of a transaction
  function void fill_common(gib_port_tb_txn t, gib_port_tb_line l, gib_pkg::op_e op);
    l.txn = t;
    l.exp = '0;
    l.exp_wd = '0;
    l.exp.op = op;
    l.exp.port = gib_pkg::PORT_IDX_W'(cfg.port_index);
    l.exp.axi_id = t.id;
    l.exp.size = 3'(t.size);
    l.exp.atop = (op == gib_pkg::OP_ATOMIC) ? t.atop : 6'd0;
    l.exp.pc = cfg.pc_port ? t.user[11:0] : {1'b0, 3'(cfg.port_index), t.id};
    l.exp.partition = 3'(t.user[14:12] & 3'(cfg.num_parts - 1));
    l.exp.no_prefetch = t.user[15];
    l.exp.read_alloc = (op == gib_pkg::OP_READ || op == gib_pkg::OP_EXCL_READ) ? t.cache[2] : 1'b1;
    l.exp.insert = gib_pkg::INSERT_MRU;
    l.needs_rd = (op == gib_pkg::OP_READ || op == gib_pkg::OP_EXCL_READ);
    l.needs_wr           = (op == gib_pkg::OP_WRITE || op == gib_pkg::OP_EXCL_WRITE ||
                            op == gib_pkg::OP_ATOMIC);
  endfunction

  // Write bytes of beat n (strobes masked to the active lanes) into a flit
  function void add_wbeat(gib_port_tb_txn t, gib_port_tb_line l, int unsigned n, longint ba);
    int unsigned lo;
    int unsigned hi;
    int unsigned off;
    lo  = lane_lo(ba);
    hi  = lane_hi(ba, t.size);
    off = bus_off(ba);
    for (int unsigned ln = lo; ln <= hi; ln++) begin
      if (t.wstrb[n][ln]) begin
        l.exp_wd.strb[off+ln]        = 1'b1;
        l.exp_wd.data[(off+ln)*8+:8] = t.wdata[n][ln*8+:8];
        l.data_mask[off+ln]          = 1'b1;
      end
    end
  endfunction

  // Read, write and exclusive bursts: one flit per line (INCR, WRAP over more than one line),
  // one flit for a WRAP container within one line, one flit per beat for FIXED. A FIXED
  // exclusive that is legal (op OP_EXCL_READ or OP_EXCL_WRITE: total of at most a line, aligned
  // to it) is one flit: every beat addresses the same bytes, so the flit's byte range is the
  // beat's; every R beat maps to that flit's one read at the beat's lanes; the W beats merge
  // into it in beat order, a later beat's strobed byte replacing an earlier one's.
  function void split_burst(gib_port_tb_txn t, gib_pkg::op_e op);
    gib_port_tb_line l;
    longint          nb;
    longint          span;
    longint          ba;
    longint          cur_line;
    int unsigned     first;
    int unsigned     last;
    bit              per_beat;
    nb       = longint'(1) << t.size;
    span     = nb * (t.len + 1);
    cur_line = -1;
    l        = null;
    per_beat = (t.burst == 0) && !(op == gib_pkg::OP_EXCL_READ || op == gib_pkg::OP_EXCL_WRITE);
    for (int unsigned n = 0; n <= t.len; n++) begin
      ba    = beat_addr(t, n);
      first = int'(ba & 63);
      last  = int'((ba & ~(nb - 1)) & 63) + int'(nb) - 1;
      if (l == null || per_beat ||
          (t.burst == 2 && span > 64 && (ba >> 6) != cur_line) ||
          (t.burst == 1 && (ba >> 6) != cur_line)) begin
        l = new();
        fill_common(t, l, op);
        l.index          = t.lines.size();
        l.exp.line_addr  = 34'(ba >> 6);
        l.exp.byte_first = 6'(first);
        l.exp.byte_last  = 6'(last);
        cur_line         = ba >> 6;
        t.lines.push_back(l);
      end
      if (first < int'(l.exp.byte_first)) l.exp.byte_first = 6'(first);
      if (last > int'(l.exp.byte_last)) l.exp.byte_last = 6'(last);
      if (t.is_write) add_wbeat(t, l, n, ba);
      else begin
        t.beat_line[n] = int'(l.index);
        t.beat_off[n]  = bus_off(ba);
        t.beat_lo[n]   = lane_lo(ba);
        t.beat_hi[n]   = lane_hi(ba, t.size);
        l.rbeats++;
      end
    end
    // A WRAP burst within one line covers its whole wrap container
    if (t.burst == 2 && span <= 64) begin
      t.lines[0].exp.byte_first = 6'((longint'(t.addr) - (longint'(t.addr) % span)) & 63);
      t.lines[0].exp.byte_last  = 6'(int'(t.lines[0].exp.byte_first) + int'(span) - 1);
    end
    foreach (t.lines[i]) begin
      if (t.is_write) t.lines[i].exp.full_line = &t.lines[i].exp_wd.strb;
    end
  endfunction

  // Atomic flit (Interfaces: atomic transactions in a line request) and its R beats
  function void atomic_line(gib_port_tb_txn t);
    gib_port_tb_line l;
    longint          nb;
    longint          outb;
    longint          inb;
    int unsigned     cbase;
    int unsigned     off;
    longint          ba;
    nb   = longint'(1) << t.size;
    outb = nb * (t.len + 1);
    inb  = is_compare(t) ? outb / 2 : outb;
    l    = new();
    fill_common(t, l, gib_pkg::OP_ATOMIC);
    l.index          = 0;
    l.needs_rd       = atomic_reads(t);
    l.exp.line_addr  = 34'(longint'(t.addr) >> 6);
    l.exp.size       = 3'(log2i(outb));
    l.exp.byte_first = 6'(t.addr[5:0]);
    l.exp.byte_last  = 6'(int'(t.addr[5:0]) + int'(inb) - 1);
    cbase            = int'(t.addr[5:0]) & ~(int'(outb) - 1);
    for (int unsigned b = 0; b < outb; b++) l.exp_wd.strb[cbase+b] = 1'b1;
    if (outb <= cfg.bus_bytes) begin
      for (int unsigned b = 0; b < outb; b++) begin
        off                     = cbase + b;
        l.exp_wd.data[off*8+:8] = t.wdata[0][(off%cfg.bus_bytes)*8+:8];
      end
    end else begin
      for (int unsigned n = 0; n <= t.len; n++) begin
        ba = beat_addr(t, n);
        for (int unsigned ln = 0; ln < cfg.bus_bytes; ln++) begin
          off                     = bus_off(ba) + ln;
          l.exp_wd.data[off*8+:8] = t.wdata[n][ln*8+:8];
        end
      end
    end
    l.data_mask = l.exp_wd.strb;
    t.lines.push_back(l);
    if (l.needs_rd) atomic_rbeats(t, 0);
  endfunction

  // R beats of an atomic with read data: the inbound bytes at AWADDR, in
  // max(1, inbound / bus bytes) beats; line index -1 maps them to a local zero response
  function void atomic_rbeats(gib_port_tb_txn t, int line_idx);
    longint      nb;
    longint      outb;
    longint      inb;
    int unsigned nbeats;
    int unsigned a;
    nb   = longint'(1) << t.size;
    outb = nb * (t.len + 1);
    inb  = is_compare(t) ? outb / 2 : outb;
    if (inb < 1) inb = 1;
    nbeats = (inb > cfg.bus_bytes) ? int'(inb / cfg.bus_bytes) : 1;
    // An illegal atomic: AWLEN + 1 beats, half of them for an AtomicCompare of several beats
    // (the same count as above for every legal atomic)
    if (line_idx < 0) nbeats = (is_compare(t) && t.len != 0) ? (t.len + 1) / 2 : t.len + 1;
    t.n_rbeats  = nbeats;
    t.beat_line = new[nbeats];
    t.beat_off  = new[nbeats];
    t.beat_lo   = new[nbeats];
    t.beat_hi   = new[nbeats];
    a           = int'(t.addr[5:0]);
    for (int unsigned j = 0; j < nbeats; j++) begin
      t.beat_line[j] = line_idx;
      if (line_idx < 0) begin
        t.beat_off[j] = 0;
        t.beat_lo[j]  = 0;
        t.beat_hi[j]  = cfg.bus_bytes - 1;
      end else if (inb <= cfg.bus_bytes) begin
        t.beat_off[j] = a & ~(cfg.bus_bytes - 1);
        t.beat_lo[j]  = a % cfg.bus_bytes;
        t.beat_hi[j]  = (a % cfg.bus_bytes) + int'(inb) - 1;
      end else begin
        t.beat_off[j] = a + j * cfg.bus_bytes;
        t.beat_lo[j]  = 0;
        t.beat_hi[j]  = cfg.bus_bytes - 1;
      end
    end
    if (line_idx >= 0) t.lines[line_idx].rbeats = nbeats;
  endfunction

  function void local_rbeats(gib_port_tb_txn t);
    t.n_rbeats  = t.len + 1;
    t.beat_line = new[t.n_rbeats];
    t.beat_off  = new[t.n_rbeats];
    t.beat_lo   = new[t.n_rbeats];
    t.beat_hi   = new[t.n_rbeats];
    foreach (t.beat_line[i]) begin
      t.beat_line[i] = -1;
      t.beat_off[i]  = 0;
      t.beat_lo[i]   = 0;
      t.beat_hi[i]   = cfg.bus_bytes - 1;
    end
  endfunction

  function void predict(gib_port_tb_txn t);
    t.lines.delete();
    t.n_rbeats   = 0;
    t.has_b      = t.is_write;
    t.local_resp = gib_pkg::RESP_OKAY;
    if (!t.is_write) begin
      if (unsupported(t)) begin
        t.kind       = gib_port_tb_txn::K_LOCAL_ERR;
        t.local_resp = gib_pkg::RESP_SLVERR;
        local_rbeats(t);
        return;
      end
      t.kind      = (t.lock && excl_ok(t)) ? gib_port_tb_txn::K_EXCL_READ : gib_port_tb_txn::K_READ;
      t.n_rbeats  = t.len + 1;
      t.beat_line = new[t.n_rbeats];
      t.beat_off  = new[t.n_rbeats];
      t.beat_lo   = new[t.n_rbeats];
      t.beat_hi   = new[t.n_rbeats];
      split_burst(
          t, (t.kind == gib_port_tb_txn::K_EXCL_READ) ? gib_pkg::OP_EXCL_READ : gib_pkg::OP_READ);
      return;
    end
    if (t.atop != 0) begin
      if (atomic_legal(t)) begin
        t.kind = gib_port_tb_txn::K_ATOMIC;
        atomic_line(t);
      end else begin
        t.kind       = gib_port_tb_txn::K_ATOMIC_ILLEGAL;
        t.local_resp = gib_pkg::RESP_SLVERR;
        if (atomic_reads(t)) atomic_rbeats(t, -1);
      end
      return;
    end
    if (unsupported(t)) begin
      t.kind       = gib_port_tb_txn::K_LOCAL_ERR;
      t.local_resp = gib_pkg::RESP_SLVERR;
      return;
    end
    if (t.lock) begin
      if (excl_ok(t)) begin
        t.kind = gib_port_tb_txn::K_EXCL_WRITE;
        split_burst(t, gib_pkg::OP_EXCL_WRITE);
      end else begin
        t.kind       = gib_port_tb_txn::K_EXCL_FAIL;
        t.local_resp = gib_pkg::RESP_OKAY;
      end
      return;
    end
    t.kind = gib_port_tb_txn::K_WRITE;
    split_burst(t, gib_pkg::OP_WRITE);
  endfunction
endclass
