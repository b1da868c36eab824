// gib_ref_model: transaction-level reference model of memory as seen through the cache.
//
// Function: keeps, per byte, the values AXI ordering allows (gib_ref_byte): a write may take
//   effect from the cycle it starts until its B; after its B it hides every write that had
//   completed before it started. A read may return any value that was a candidate at its AR
//   handshake or was written by a write started before its beat. Every R beat with OKAY is
//   checked byte by byte. Memory errors: a beat of a line inside a persistent error range
//   must carry that range's response; another error response is accepted only if memory
//   answered the line with that error while the read was outstanding. Writes: B must be
//   SLVERR when it partially writes a line of a persistent range, OKAY otherwise unless
//   memory answered one of its lines with an error meanwhile. Writebacks to memory may only
//   carry values some write has left. After a reset the model adopts the memory image; around
//   a maintenance invalidate, which may discard dirty lines, it lets the invalidated lines also
//   hold memory's value and then adopts memory's image of them (allow_memory, adopt_memory).
//   Cache-as-RAM (gib_ref_lock): window bytes start as zero (memory's, for lines installed
//   from memory before their window was enabled: keep_memory_lines), a window access with no
//   free locked way answers SLVERR and writes nothing, no memory access to an active window.
// Timing: events are queued as the agents sample them and applied by process() once per
//   cycle, in the order write starts, AR snapshots, R beats, B completions (simultaneous
//   events are treated as concurrent).
class gib_ref_model;
  gib_ref_byte bytes[longint];
  gib_ref_read reads[$];
  bit touched[longint];  // line addresses
  int unsigned next_wid;
  // Persistent memory error ranges (byte addresses, inclusive) and their response
  longint perr_lo[$];
  longint perr_hi[$];
  int unsigned perr_resp[$];
  // Memory read errors seen, by line: cycle and response
  longint merr_cyc[longint][$];
  int unsigned merr_rsp[longint][$];
  // Pending events of the current cycle
  gib_dv_agents_pkg::gib_axi_txn ev_wstart[$];
  gib_dv_agents_pkg::gib_axi_txn ev_ar[$];
  gib_dv_agents_pkg::gib_axi_txn ev_beat[$];
  int unsigned ev_beat_n[$];
  gib_dv_agents_pkg::gib_axi_txn ev_rdone[$];
  gib_dv_agents_pkg::gib_axi_txn ev_wdone[$];
  int unsigned wid_of[gib_dv_agents_pkg::gib_axi_txn];
  // Cache-as-RAM: the lockdown model (null: feature unused), writes with a window line that
  // found no free locked way, and lines on which a test allows SLVERR (an injected ECC error)
  gib_ref_lock lock;
  bit noway_wr[gib_dv_agents_pkg::gib_axi_txn];
  bit slverr_allowed[longint];
  longint noway_beats;
  longint cyc;
  // Statistics
  longint bytes_checked;
  longint bytes_ambiguous;  // checked bytes that had more than one allowed value
  longint beats_checked;
  longint err_beats;
  string name;

  function new();
    name            = "model";
    next_wid        = 1;
    cyc             = 0;
    bytes_checked   = 0;
    bytes_ambiguous = 0;
    beats_checked   = 0;
    err_beats       = 0;
    noway_beats     = 0;
    lock            = null;
  endfunction

  // Value of a byte no write has touched: memory's, or zero in an active window (zero-fill)
  function byte unsigned init_value(longint a);
    if (lock != null && lock.in_window(a)) return 8'h00;
    return gib_dv_agents_pkg::gib_axi_mem_slave::init_byte(a);
  endfunction

  function bit in_window_line(longint l);
    return lock != null && lock.in_window(l << 6);
  endfunction

  function void add_persistent_error(longint lo, longint hi, int unsigned resp);
    perr_lo.push_back(lo);
    perr_hi.push_back(hi);
    perr_resp.push_back(resp);
  endfunction

  function int unsigned persistent_error(longint line_addr);
    longint a;
    a = line_addr << 6;
    foreach (perr_lo[i]) if (a <= perr_hi[i] && a + 63 >= perr_lo[i]) return perr_resp[i];
    return 0;
  endfunction

  // ---- event entry points (called by the scoreboard as the agents sample them) ----
  function void write_start(gib_dv_agents_pkg::gib_axi_txn t);
    ev_wstart.push_back(t);
  endfunction
  function void read_addr(gib_dv_agents_pkg::gib_axi_txn t);
    ev_ar.push_back(t);
  endfunction
  function void read_beat(gib_dv_agents_pkg::gib_axi_txn t, int unsigned n);
    ev_beat.push_back(t);
    ev_beat_n.push_back(n);
  endfunction
  function void read_done(gib_dv_agents_pkg::gib_axi_txn t);
    ev_rdone.push_back(t);
  endfunction
  function void write_done(gib_dv_agents_pkg::gib_axi_txn t);
    ev_wdone.push_back(t);
  endfunction

  // Memory answered a read burst; record the error per line
  function void mem_read(gib_dv_agents_pkg::gib_axi_txn t, longint c);
    int unsigned worst;
    longint      l;
    for (l = t.lo_addr() >> 6; l <= (t.hi_addr() >> 6); l++)
    if (in_window_line(l))
      gib_dv_log::error(name, $sformatf(
                        "memory read of line %010h of an active cache-as-RAM window", l << 6));
    worst = 0;
    foreach (t.rresp[i]) if (int'(t.rresp[i]) > worst) worst = t.rresp[i];
    if (worst < 2) return;
    for (l = t.lo_addr() >> 6; l <= (t.hi_addr() >> 6); l++) begin
      merr_cyc[l].push_back(c);
      merr_rsp[l].push_back(worst);
    end
  endfunction

  // Memory took a write: every byte must hold a value some write (or the image) allowed
  function void mem_write(gib_dv_agents_pkg::gib_axi_txn t);
    longint       a;
    byte unsigned d;
    for (longint l = t.lo_addr() >> 6; l <= (t.hi_addr() >> 6); l++)
    if (in_window_line(l))
      gib_dv_log::error(name, $sformatf(
                        "writeback of line %010h of an active cache-as-RAM window", l << 6));
    for (int unsigned n = 0; n < t.beats(); n++) begin
      for (int unsigned l = t.lane_lo(n); l <= t.lane_hi(n); l++) begin
        if (!t.wstrb[n][l]) continue;
        a = t.byte_addr(n, l);
        d = t.wdata[n][l*8+:8];
        if (bytes.exists(a)) begin
          if (!bytes[a].hist[d])
            gib_dv_log::error(name, $sformatf(
                              "writeback of %010h carries %02h, never written there", a, d));
        end else if (d != init_value(a)) begin
          gib_dv_log::error(
              name, $sformatf(
              "writeback of %010h carries %02h, memory held %02h and no write", a, d, init_value(a)
              ));
        end
      end
    end
  endfunction

  // ---- per-cycle processing ----
  function void process(longint c);
    cyc = c;
    foreach (ev_wstart[i]) do_write_start(ev_wstart[i]);
    foreach (ev_ar[i]) do_read_addr(ev_ar[i]);
    foreach (ev_beat[i]) do_read_beat(ev_beat[i], ev_beat_n[i]);
    foreach (ev_rdone[i]) do_read_done(ev_rdone[i]);
    foreach (ev_wdone[i]) do_write_done(ev_wdone[i]);
    ev_wstart.delete();
    ev_ar.delete();
    ev_beat.delete();
    ev_beat_n.delete();
    ev_rdone.delete();
    ev_wdone.delete();
  endfunction

  function void do_write_start(gib_dv_agents_pkg::gib_axi_txn t);
    int unsigned  w;
    longint       a;
    byte unsigned d;
    bit           refused[longint];
    w         = next_wid++;
    wid_of[t] = w;
    // window lines of the burst: each zero-fills or finds no free locked way (nothing written)
    for (longint la = t.lo_addr() >> 6; la <= (t.hi_addr() >> 6); la++) begin
      if (in_window_line(la) && !lock.car_access(la)) begin
        noway_wr[t] = 1'b1;
        refused[la] = 1'b1;
      end
    end
    for (int unsigned n = 0; n < t.beats(); n++) begin
      for (int unsigned l = t.lane_lo(n); l <= t.lane_hi(n); l++) begin
        if (!t.wstrb[n][l]) continue;
        a = t.byte_addr(n, l);
        if (refused.exists(a >> 6)) continue;
        d = t.wdata[n][l*8+:8];
        if (!bytes.exists(a)) bytes[a] = new(init_value(a));
        bytes[a].add(d, t.t_start, w);
        touched[a>>6] = 1'b1;
        foreach (reads[r]) begin
          if (a < reads[r].lo || a > reads[r].hi) continue;
          if (reads[r].allowed.exists(a)) reads[r].allowed[a][d] = 1'b1;
        end
      end
    end
  endfunction

  function void do_read_addr(gib_dv_agents_pkg::gib_axi_txn t);
    gib_ref_read         r;
    longint              a;
    logic        [255:0] m;
    r = new(t);
    for (longint la = t.lo_addr() >> 6; la <= (t.hi_addr() >> 6); la++)
    if (in_window_line(la) && !lock.car_access(la)) r.noway[la] = 1'b1;
    for (int unsigned n = 0; n < t.beats(); n++) begin
      for (int unsigned l = t.lane_lo(n); l <= t.lane_hi(n); l++) begin
        a = t.byte_addr(n, l);
        if (r.allowed.exists(a)) continue;
        if (bytes.exists(a)) m = bytes[a].values();
        else begin
          m                = '0;
          m[init_value(a)] = 1'b1;
        end
        r.allowed[a]  = m;
        touched[a>>6] = 1'b1;
      end
    end
    reads.push_back(r);
  endfunction

  function gib_ref_read find_read(gib_dv_agents_pkg::gib_axi_txn t);
    foreach (reads[i]) if (reads[i].t == t) return reads[i];
    return null;
  endfunction

  // Error response allowed for a beat of line l of read t in cycle c
  function bit mem_error_explains(longint l, longint t_from, int unsigned resp);
    if (!merr_cyc.exists(l)) return 1'b0;
    foreach (merr_cyc[l][i]) begin
      if (merr_cyc[l][i] >= t_from && merr_cyc[l][i] <= cyc && merr_rsp[l][i] == resp) return 1'b1;
    end
    return 1'b0;
  endfunction

  function void do_read_beat(gib_dv_agents_pkg::gib_axi_txn t, int unsigned n);
    gib_ref_read  r;
    longint       a;
    longint       l;
    byte unsigned d;
    int unsigned  resp;
    int unsigned  pe;
    r = find_read(t);
    if (r == null) begin
      gib_dv_log::error(name, {"R beat of a read without AR: ", t.sprint()});
      return;
    end
    resp = t.rresp[n];
    l    = t.beat_addr(n) >> 6;
    pe   = persistent_error(l);
    beats_checked++;
    if (r.noway.exists(l)) begin
      // no free locked way: SLVERR with data zero on every beat of the line
      noway_beats++;
      if (resp != 2'b10)
        gib_dv_log::error(name, $sformatf(
                          "beat %0d of %s: RRESP %0d, window line %010h has no free locked way %s",
                          n,
                          t.sprint(),
                          resp,
                          l << 6,
                          "(SLVERR expected)"
                          ));
      for (int unsigned ln = t.lane_lo(n); ln <= t.lane_hi(n); ln++)
      if (t.rdata[n][ln*8+:8] != 0)
        gib_dv_log::error(name, $sformatf(
                          "beat %0d of %s: SLVERR of a window line carries data %02h, not 0",
                          n,
                          t.sprint(),
                          t.rdata[n][ln*8+:8]
                          ));
      return;
    end
    if (resp == 2'b10 && slverr_allowed.exists(l)) begin
      err_beats++;
      return;
    end
    if (pe != 0) begin
      if (resp != pe)
        gib_dv_log::error(name, $sformatf(
                          "beat %0d of %s: RRESP %0d, line %010h is in a memory error range (%0d)",
                          n,
                          t.sprint(),
                          resp,
                          l << 6,
                          pe
                          ));
      else err_beats++;
      return;
    end
    if (resp != 0) begin
      if (!mem_error_explains(l, t.t_addr, resp))
        gib_dv_log::error(name, $sformatf(
                          "beat %0d of %s: RRESP %0d without a memory error on line %010h",
                          n,
                          t.sprint(),
                          resp,
                          l << 6
                          ));
      else err_beats++;
      return;
    end
    for (int unsigned ln = t.lane_lo(n); ln <= t.lane_hi(n); ln++) begin
      a = t.byte_addr(n, ln);
      d = t.rdata[n][ln*8+:8];
      bytes_checked++;
      if (!r.allowed.exists(a)) begin
        gib_dv_log::error(name, $sformatf("model has no entry for byte %010h", a));
        continue;
      end
      if (!$onehot(r.allowed[a])) bytes_ambiguous++;
      if (!r.allowed[a][d])
        gib_dv_log::error(name, $sformatf(
                          "beat %0d of %s: byte %010h read %02h, expected one of %s",
                          n,
                          t.sprint(),
                          a,
                          d,
                          mask_str(
                              r.allowed[a]
                          )
                          ));
    end
  endfunction

  function string mask_str(logic [255:0] m);
    string s;
    s = "";
    for (int i = 0; i < 256; i++) if (m[i]) s = {s, $sformatf("%02h ", i)};
    return s;
  endfunction

  function void do_read_done(gib_dv_agents_pkg::gib_axi_txn t);
    foreach (reads[i]) begin
      if (reads[i].t == t) begin
        reads.delete(i);
        return;
      end
    end
  endfunction

  // Expected B: SLVERR when a line of a persistent range is written partially
  function void do_write_done(gib_dv_agents_pkg::gib_axi_txn t);
    int unsigned w;
    bit          ok;
    longint      a;
    bit          part_err;
    bit          explained;
    int unsigned lcnt      [longint];
    w = wid_of.exists(t) ? wid_of[t] : 0;
    if (w == 0) begin
      gib_dv_log::error(name, {"B of a write that never started: ", t.sprint()});
      return;
    end
    wid_of.delete(t);
    // bytes strobed per line, for every line the burst addresses: the port sends a line
    // request for each line of the burst whatever its strobes, so a line whose bytes are all
    // unstrobed is a partial write too (it misses, fetches and may meet a memory error)
    for (int unsigned n = 0; n < t.beats(); n++) begin
      for (int unsigned l = t.lane_lo(n); l <= t.lane_hi(n); l++) begin
        a = t.byte_addr(n, l);
        if (!lcnt.exists(a >> 6)) lcnt[a>>6] = 0;
        if (t.wstrb[n][l]) lcnt[a>>6]++;
      end
    end
    part_err  = 1'b0;
    explained = 1'b0;
    foreach (lcnt[ln]) begin
      if (persistent_error(ln) != 0 && lcnt[ln] < 64) part_err = 1'b1;
      if (merr_cyc.exists(ln))
        foreach (merr_cyc[ln][i]) if (merr_cyc[ln][i] >= t.t_start) explained = 1'b1;
    end
    ok = (t.bresp == 2'b00);
    foreach (lcnt[ln]) if (slverr_allowed.exists(ln) && t.bresp == 2'b10) explained = 1'b1;
    if (noway_wr.exists(t)) begin
      noway_wr.delete(t);
      explained = 1'b1;
      if (t.bresp != 2'b10)
        gib_dv_log::error(
            name, $sformatf(
            "BRESP %0d for %s: a window line found no free locked way (SLVERR)", t.bresp, t.sprint()
            ));
    end
    if (part_err && t.bresp != 2'b10)
      gib_dv_log::error(name, $sformatf(
                        "BRESP %0d for %s: a partial write of a memory error line needs SLVERR",
                        t.bresp,
                        t.sprint()
                        ));
    if (!ok && !part_err && !explained)
      gib_dv_log::error(name, $sformatf(
                        "BRESP %0d for %s without a memory error", t.bresp, t.sprint()));
    for (int unsigned n = 0; n < t.beats(); n++) begin
      for (int unsigned l = t.lane_lo(n); l <= t.lane_hi(n); l++) begin
        if (!t.wstrb[n][l]) continue;
        a = t.byte_addr(n, l);
        if (bytes.exists(a)) bytes[a].complete(w, cyc, ok);
      end
    end
  endfunction

  // ---- reset: adopt the memory image ----
  // Every byte memory holds must be a value the byte was allowed to hold; afterwards the
  // model holds exactly the memory image (dirty lines in the cache are lost by the reset).
  function void reset_to_memory(gib_dv_agents_pkg::gib_axi_mem_slave mem);
    byte unsigned m;
    foreach (mem.mem[a]) begin
      m = mem.mem[a];
      if (bytes.exists(a)) begin
        if (!bytes[a].hist[m])
          gib_dv_log::error(name, $sformatf(
                            "after reset memory %010h holds %02h, never written", a, m));
      end else if (m != init_value(a)) begin
        gib_dv_log::error(name, $sformatf(
                          "after reset memory %010h holds %02h, expected %02h", a, m, init_value(a)
                          ));
      end
    end
    foreach (bytes[a]) bytes[a].set_exact(mem.peek(a));
    reads.delete();
    wid_of.delete();
    ev_wstart.delete();
    ev_ar.delete();
    ev_beat.delete();
    ev_beat_n.delete();
    ev_rdone.delete();
    ev_wdone.delete();
  endfunction

  // ---- maintenance invalidate (Maintenance engine chapter: a dirty line is discarded) ----
  // Before an invalidate of lines lo..hi (line addresses) may discard dirty lines: each byte
  // of them may from now on also hold memory's present value, in reads already in flight too.
  function void allow_memory(gib_dv_agents_pkg::gib_axi_mem_slave mem, longint lo, longint hi);
    byte unsigned m;
    foreach (bytes[a]) begin
      if ((a >> 6) < lo || (a >> 6) > hi) continue;
      m = mem.peek(a);
      // a candidate from this cycle on: only a write started later supersedes it
      bytes[a].add(m, cyc, 0);
      bytes[a].done[bytes[a].done.size()-1] = cyc;
      foreach (reads[r]) if (reads[r].allowed.exists(a)) reads[r].allowed[a][m] = 1'b1;
    end
  endfunction

  // After that invalidate has completed, with no write of those lines in flight: each byte
  // of lines lo..hi holds exactly memory's value, which must be one it was allowed to hold.
  // Reads in flight keep their own candidates.
  function void adopt_memory(gib_dv_agents_pkg::gib_axi_mem_slave mem, longint lo, longint hi);
    byte unsigned         m;
    logic         [255:0] ok;
    foreach (bytes[a]) begin
      if ((a >> 6) < lo || (a >> 6) > hi) continue;
      m  = mem.peek(a);
      ok = bytes[a].values();
      if (!ok[m])
        gib_dv_log::error(
            name, $sformatf(
            "after an invalidate memory %010h holds %02h, allowed %s", a, m, mask_str(ok)));
      bytes[a].set_exact(m);
    end
  endfunction

  // ---- cache-as-RAM release (Way lockdown and cache-as-RAM chapter, Release) ----
  // Keep: the window lines become ordinary dirty lines; their bytes no write touched hold the
  // zero of the fill from now on (the window no longer gives them that value)
  function void car_release_keep(int unsigned n);
    longint q [$];
    longint a;
    lock.release_keep(n, q);
    foreach (q[i]) begin
      touched[q[i]] = 1'b1;
      for (int unsigned k = 0; k < 64; k++) begin
        a = (q[i] << 6) + k;
        if (!bytes.exists(a)) bytes[a] = new(8'h00);
      end
    end
  endfunction

  // Discard: every line of the window leaves the cache without a writeback; each byte of the
  // window's range holds memory's value again (reads in flight keep their candidates)
  function void car_release_discard(int unsigned n, gib_dv_agents_pkg::gib_axi_mem_slave mem);
    longint q  [$];
    longint lo;
    longint hi;
    lo = lock.win_lo(n);
    hi = lock.win_hi(n);
    lock.release_discard(n, q);
    foreach (bytes[a]) if (a >= lo && a <= hi) bytes[a].set_exact(mem.peek(a));
  endfunction

  // Lines lo..hi (line addresses) installed clean from memory while no window covered them
  // (fetch and lock, lockdown fill) and not written since: each byte keeps memory's present
  // value, also once a window enabled later covers it (a hit there returns the installed line,
  // not the zero of a zero-fill). Called before the window is enabled.
  function void keep_memory_lines(gib_dv_agents_pkg::gib_axi_mem_slave mem, longint lo, longint hi);
    longint a;
    for (longint la = lo; la <= hi; la++) begin
      touched[la] = 1'b1;
      for (int unsigned k = 0; k < 64; k++) begin
        a = (la << 6) + k;
        if (!bytes.exists(a)) bytes[a] = new(mem.peek(a));
      end
    end
  endfunction

  // Invalidate with INCL_LOCKED of window lines lo..hi (line addresses): their data is
  // discarded; the next access zero-fills them again
  function void car_invalidate(longint lo, longint hi);
    for (longint la = lo; la <= hi; la++) begin
      if (!in_window_line(la)) continue;
      lock.remove_line(la);
      for (int unsigned k = 0; k < 64; k++)
      if (bytes.exists((la << 6) + k)) bytes[(la<<6)+k].set_exact(8'h00);
    end
  endfunction

  // Lines read or written so far (for the final read-back)
  function void touched_lines(ref longint q[$]);
    foreach (touched[l]) q.push_back(l);
  endfunction

  // Exact expected byte when a byte has one candidate (for directed tests); -1 otherwise
  function int expected_byte(longint a);
    logic [255:0] m;
    int           v;
    int           n;
    if (!bytes.exists(a)) return init_value(a);
    m = bytes[a].values();
    n = 0;
    v = -1;
    for (int i = 0; i < 256; i++) begin
      if (m[i]) begin
        n++;
        v = i;
      end
    end
    return (n == 1) ? v : -1;
  endfunction
endclass
