// gib_port_tb_master: AXI4 master driver and R/B checker for the port under test.
//
// Function: issues queued transactions on AR, AW and W with random valid delays (W may lead AW,
//   as the AMBA AXI specification allows), drives RREADY and BREADY with random backpressure,
//   and checks every R beat and B against the model: the beat belongs to the oldest outstanding
//   transaction of its ID (per-ID order), no burst's beats interleave with another's, RLAST on
//   the last beat, data on the active lanes equal to the returned line's bytes, RRESP the
//   response of the beat's 128-bit granule (zero data and SLVERR for a local completion), no
//   beat before its line returned, B only after every W beat and every line's write done, with
//   the worst response. Also checks the atomic ID rule at each address handshake.
// Timing: sample() at the falling edge, drive() after the rising edge (non-blocking).
class gib_port_tb_master;
  virtual gib_port_tb_axi_if vif;
  gib_port_tb_cfg cfg;
  gib_port_tb_model model;
  gib_port_tb_sb sb;
  gib_port_tb_cov cov;

  // Knobs
  int unsigned ar_delay_max;
  int unsigned aw_delay_max;
  int unsigned w_delay_max;
  int unsigned rready_pct;
  int unsigned bready_pct;
  int unsigned max_rd_out;
  int unsigned max_wr_out;

  // Queues and state
  gib_port_tb_txn rd_q[$];
  gib_port_tb_txn wr_q[$];
  gib_port_tb_txn w_q[$];
  gib_port_tb_txn all[$];
  gib_port_tb_txn ar_cur;
  gib_port_tb_txn aw_cur;
  gib_port_tb_txn w_cur;
  int unsigned w_beat;
  int unsigned ar_wait;
  int unsigned aw_wait;
  int unsigned w_wait;
  gib_port_tb_txn rd_out[256][$];
  gib_port_tb_txn wr_out[256][$];
  int unsigned atomic_out[256];
  // IDs whose last R beat or B was taken in the current cycle: still in use in that cycle for
  // the atomic ID rule (an address handshake in the same cycle overlaps them)
  bit freed_now[256];
  bit atomic_freed_now[256];
  int unsigned freed_ids[$];
  gib_port_tb_txn r_cur;
  int unsigned rd_issued;
  int unsigned wr_issued;
  int unsigned n_out;  // accepted, not complete
  int unsigned rd_done_n;  // reads completed
  int unsigned wr_done_n;  // writes and atomics completed
  int unsigned n_acc_now;  // accepted in the current cycle
  int unsigned serial;
  longint r_beats;
  longint b_count;
  bit ar_drv;
  bit aw_drv;
  bit w_drv;
  bit rready_drv;
  bit bready_drv;
  longint r_cycles[$];  // cycles with an R beat
  int last_ar_id;  // ID of the previous AR and AW handshakes (coverage), -1: none
  int last_aw_id;

  function new(gib_port_tb_cfg c, gib_port_tb_model m, gib_port_tb_sb s,
               virtual gib_port_tb_axi_if v);
    cfg          = c;
    model        = m;
    sb           = s;
    vif          = v;
    ar_delay_max = 3;
    aw_delay_max = 3;
    w_delay_max  = 2;
    rready_pct   = 75;
    bready_pct   = 75;
    max_rd_out   = 12;
    max_wr_out   = 12;
    serial       = 0;
    r_beats      = 0;
    b_count      = 0;
    n_out        = 0;
    rd_done_n    = 0;
    wr_done_n    = 0;
    rd_issued    = 0;
    wr_issued    = 0;
    r_cur        = null;
    last_ar_id   = -1;
    last_aw_id   = -1;
    ar_cur       = null;
    aw_cur       = null;
    w_cur        = null;
    foreach (atomic_out[i]) atomic_out[i] = 0;
  endfunction

  function void issue(gib_port_tb_txn t);
    t.serial = serial++;
    if (t.is_write && t.wdata.size() != t.len + 1) begin
      cfg.error("master", {"test built a write without len+1 data beats: ", t.sprint()});
    end
    if (t.wlast_beat < 0) t.wlast_beat = t.len;
    model.predict(t);
    all.push_back(t);
    if (t.is_write) wr_q.push_back(t);
    else rd_q.push_back(t);
  endfunction

  // Reset under traffic: forget every transaction (the port forgets them too) and start afresh.
  // Returns the number of accepted transactions that had not completed.
  function int unsigned flush();
    int unsigned n;
    n = 0;
    foreach (all[i]) if (all[i].addr_done && !all[i].done()) n++;
    rd_q.delete();
    wr_q.delete();
    w_q.delete();
    all.delete();
    foreach (rd_out[i]) rd_out[i].delete();
    foreach (wr_out[i]) wr_out[i].delete();
    foreach (atomic_out[i]) atomic_out[i] = 0;
    foreach (freed_now[i]) freed_now[i] = 1'b0;
    foreach (atomic_freed_now[i]) atomic_freed_now[i] = 1'b0;
    freed_ids.delete();
    ar_cur    = null;
    aw_cur    = null;
    w_cur     = null;
    r_cur     = null;
    w_beat    = 0;
    ar_wait   = 0;
    aw_wait   = 0;
    w_wait    = 0;
    rd_issued = 0;
    wr_issued = 0;
    n_out     = 0;
    rd_done_n = 0;
    wr_done_n = 0;
    return n;
  endfunction

  // Every issued transaction complete: none queued or waiting at its address channel, none
  // accepted and outstanding
  function bit idle();
    return rd_q.size() == 0 && wr_q.size() == 0 && ar_cur == null && aw_cur == null && n_out == 0;
  endfunction

  function int unsigned rand_delay(int unsigned max);
    if (max == 0) return 0;
    return gib_port_tb_cfg::rnd() % (max + 1);
  endfunction

  function void drive_idle();
    vif.arvalid <= 1'b0;
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.rready  <= 1'b0;
    vif.bready  <= 1'b0;
    vif.arid    <= '0;
    vif.araddr  <= '0;
    vif.arlen   <= '0;
    vif.arsize  <= '0;
    vif.arburst <= '0;
    vif.arlock  <= '0;
    vif.arcache <= '0;
    vif.arprot  <= '0;
    vif.aruser  <= '0;
    vif.awid    <= '0;
    vif.awaddr  <= '0;
    vif.awlen   <= '0;
    vif.awsize  <= '0;
    vif.awburst <= '0;
    vif.awlock  <= '0;
    vif.awcache <= '0;
    vif.awprot  <= '0;
    vif.awuser  <= '0;
    vif.awatop  <= '0;
    vif.wdata   <= '0;
    vif.wstrb   <= '0;
    vif.wlast   <= '0;
    ar_drv     = 1'b0;
    aw_drv     = 1'b0;
    w_drv      = 1'b0;
    rready_drv = 1'b0;
    bready_drv = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Sampling (falling edge): R and B first, then the address and data handshakes
  // ---------------------------------------------------------------------------------------
  function void sample_rb();
    n_acc_now = 0;
    foreach (freed_ids[i]) begin
      freed_now[freed_ids[i]]        = 1'b0;
      atomic_freed_now[freed_ids[i]] = 1'b0;
    end
    freed_ids.delete();
    if (vif.rvalid && rready_drv) sample_r();
    if (vif.bvalid && bready_drv) sample_b();
  endfunction

  function void finish(gib_port_tb_txn t);
    if (t.done() && t.t_done < 0) begin
      t.t_done = cfg.cyc;
      n_out--;
      if (t.is_write) wr_done_n++;
      else rd_done_n++;
      if (t.is_atomic() && atomic_out[t.id] > 0) begin
        atomic_out[t.id]--;
        atomic_freed_now[t.id] = 1'b1;
        freed_ids.push_back(int'(t.id));
      end
    end
  endfunction

  function void sample_r();
    gib_port_tb_txn        t;
    gib_port_tb_line       l;
    int unsigned           id;
    int unsigned           beat;
    int unsigned           off;
    logic            [1:0] er;
    logic            [7:0] eb;
    logic            [7:0] gb;
    id = int'(vif.rid);
    r_beats++;
    if (cfg.trace)
      cfg.info("master", $sformatf(
               "R id=%02h resp=%0d last=%0b data=%032h", vif.rid, vif.rresp, vif.rlast, vif.rdata));
    r_cycles.push_back(cfg.cyc);
    if (cov != null) cov.sample_resp(1'b0, vif.rresp);
    if (rd_out[id].size() == 0) begin
      cfg.error("master", $sformatf("R beat with ID %02h and no outstanding read", id));
      return;
    end
    t = rd_out[id][0];
    if (r_cur != null && r_cur != t) begin
      cfg.error("master", $sformatf(
                {
                  "R beat of %s inside the burst of %s (Ordering: R beats of one burst are never ",
                  "interleaved)"
                },
                t.sprint(),
                r_cur.sprint()
                ));
    end
    beat = t.r_got;
    if (beat == 0) t.t_first_r = cfg.cyc;
    cfg.checks++;
    if (vif.rlast !== (beat == t.n_rbeats - 1))
      cfg.error("master", $sformatf(
                "RLAST=%0b on beat %0d of %0d of %s", vif.rlast, beat, t.n_rbeats, t.sprint()));
    if (t.beat_line[beat] < 0) begin
      // Local completion: zero data, SLVERR
      cfg.checks++;
      if (vif.rresp !== t.local_resp)
        cfg.error("master", $sformatf(
                  "RRESP beat %0d of %s expected %0d got %0d (Errors: local completion)",
                  beat,
                  t.sprint(),
                  t.local_resp,
                  vif.rresp
                  ));
      for (int unsigned ln = 0; ln < cfg.bus_bytes; ln++) begin
        cfg.checks++;
        if (vif.rdata[ln*8+:8] !== 8'h00) begin
          cfg.error("master", $sformatf(
                    "RDATA beat %0d of %s expected zero got %032h", beat, t.sprint(), vif.rdata));
          break;
        end
      end
    end else begin
      l   = t.lines[t.beat_line[beat]];
      off = t.beat_off[beat] + t.beat_lo[beat];
      if (!l.accepted || !l.half_got[off/32]) begin
        cfg.error("master", $sformatf(
                  "R beat %0d of %s before half %0d of its line %0d returned",
                  beat,
                  t.sprint(),
                  off / 32,
                  l.index
                  ));
      end else begin
        er = l.ret_resp[off/16];
        cfg.checks++;
        if (vif.rresp !== er)
          cfg.error("master", $sformatf(
                    "RRESP beat %0d of %s expected %0d got %0d (Interfaces: response per 128 bits)",
                    beat,
                    t.sprint(),
                    er,
                    vif.rresp
                    ));
        for (int unsigned ln = t.beat_lo[beat]; ln <= t.beat_hi[beat]; ln++) begin
          eb = l.ret_data[(t.beat_off[beat]+ln)*8+:8];
          gb = vif.rdata[ln*8+:8];
          cfg.checks++;
          if (gb !== eb) begin
            cfg.error("master", $sformatf(
                      "RDATA beat %0d lane %0d of %s expected %02h got %02h (line %0d byte %0d)",
                      beat,
                      ln,
                      t.sprint(),
                      eb,
                      gb,
                      l.index,
                      t.beat_off[beat] + ln
                      ));
            break;
          end
        end
      end
      if (l.rbeats_left > 0) l.rbeats_left--;
      if (l.rbeats_left == 0) sb.release_r(l);
    end
    t.r_got++;
    r_cur = t;
    if (t.r_got == t.n_rbeats) begin
      r_cur = null;
      void'(rd_out[id].pop_front());
      freed_now[id] = 1'b1;
      freed_ids.push_back(id);
      finish(t);
    end
  endfunction

  function void sample_b();
    gib_port_tb_txn       t;
    int unsigned          id;
    logic           [1:0] er;
    id = int'(vif.bid);
    b_count++;
    if (cfg.trace) cfg.info("master", $sformatf("B id=%02h resp=%0d", vif.bid, vif.bresp));
    if (cov != null) cov.sample_resp(1'b1, vif.bresp);
    if (wr_out[id].size() == 0) begin
      cfg.error("master", $sformatf("B with ID %02h and no outstanding write", id));
      return;
    end
    t             = wr_out[id].pop_front();
    freed_now[id] = 1'b1;
    freed_ids.push_back(id);
    if (t.w_sent != t.len + 1)
      cfg.error("master", $sformatf("B before the last W beat of %s", t.sprint()));
    er = t.local_resp;
    foreach (t.lines[i]) begin
      if (!t.lines[i].wr_sent)
        cfg.error("master", $sformatf(
                  {
                    "B of %s before the write done of its line %0d (Ordering: B when every line ",
                    "is done)"
                  },
                  t.sprint(),
                  i
                  ));
      else if (t.lines[i].wr_resp > er) er = t.lines[i].wr_resp;
    end
    cfg.checks++;
    if (vif.bresp !== er)
      cfg.error(
          "master", $sformatf(
          "BRESP of %s expected %0d got %0d (worst response over lines)", t.sprint(), er, vif.bresp
          ));
    t.b_got = 1'b1;
    finish(t);
  endfunction

  function void accept(gib_port_tb_txn t);
    if (cfg.trace) cfg.info("master", {"accepted ", t.sprint()});
    t.t_addr    = cfg.cyc;
    t.addr_done = 1'b1;
    n_out++;
    n_acc_now++;
    sb.expect_txn(t);
    finish(t);  // a write completed entirely locally still waits for its B
  endfunction

  // Coverage at an address handshake: same ID as the previous one on the channel, and the
  // channel's IDs outstanding (this one included) filling the ordering table
  function void cover_addr(gib_port_tb_txn t, bit is_aw);
    int unsigned n_ids;
    bit          same;
    if (cov == null) return;
    n_ids = 0;
    for (int i = 0; i < 256; i++) begin
      if ((is_aw ? wr_out[i].size() : rd_out[i].size()) != 0 || i == int'(t.id)) n_ids++;
    end
    same = is_aw ? (last_aw_id == int'(t.id)) : (last_ar_id == int'(t.id));
    cov.sample_txn(t, same, n_ids >= cfg.ids_tracked);
    if (is_aw) last_aw_id = int'(t.id);
    else last_ar_id = int'(t.id);
  endfunction

  function void sample_addr();
    gib_port_tb_txn t;
    if (w_drv && !w_cur.addr_done && !(aw_drv && vif.awready && aw_cur == w_cur))
      w_cur.w_early = 1'b1;
    if (ar_drv && vif.arready) begin
      t = ar_cur;
      cover_addr(t, 1'b0);
      if (atomic_out[t.id] != 0 || atomic_freed_now[t.id])
        cfg.error("master", $sformatf(
                  {
                    "AR of %s accepted while an atomic with that ID is outstanding (Ordering: ",
                    "atomics use their ID on both channels)"
                  },
                  t.sprint()
                  ));
      rd_out[t.id].push_back(t);
      accept(t);
      ar_cur = null;
    end
    if (aw_drv && vif.awready) begin
      t = aw_cur;
      cover_addr(t, 1'b1);
      if (atomic_out[t.id] != 0 || atomic_freed_now[t.id])
        cfg.error("master", $sformatf(
                  {
                    "AW of %s accepted while an atomic with that ID is outstanding (Ordering: ",
                    "atomics use their ID on both channels)"
                  },
                  t.sprint()
                  ));
      if (t.is_atomic() &&
          (rd_out[t.id].size() != 0 || wr_out[t.id].size() != 0 || freed_now[t.id]))
        cfg.error("master", $sformatf(
                  {
                    "atomic %s accepted while a read or write with its ID is outstanding ",
                    "(Ordering: atomics use their ID on both channels)"
                  },
                  t.sprint()
                  ));
      if (t.is_atomic()) atomic_out[t.id]++;
      wr_out[t.id].push_back(t);
      if (t.n_rbeats > 0) rd_out[t.id].push_back(t);
      accept(t);
      aw_cur = null;
    end
    if (w_drv && vif.wready) begin
      w_cur.w_sent++;
      w_beat++;
      w_wait = rand_delay(w_delay_max);
      if (w_beat > w_cur.len) w_cur = null;
    end
  endfunction

  // ---------------------------------------------------------------------------------------
  // Driving (after the rising edge)
  // ---------------------------------------------------------------------------------------
  function void drive();
    if (ar_cur == null && rd_q.size() != 0 && rd_issued - rd_done_count() < max_rd_out) begin
      ar_cur  = rd_q.pop_front();
      ar_wait = rand_delay(ar_delay_max);
      rd_issued++;
    end
    ar_drv = (ar_cur != null && ar_wait == 0);
    if (ar_drv) begin
      vif.arid    <= ar_cur.id;
      vif.araddr  <= ar_cur.addr;
      vif.arlen   <= 8'(ar_cur.len);
      vif.arsize  <= 3'(ar_cur.size);
      vif.arburst <= 2'(ar_cur.burst);
      vif.arlock  <= ar_cur.lock;
      vif.arcache <= ar_cur.cache;
      vif.arprot  <= ar_cur.prot;
      vif.aruser  <= ar_cur.user;
    end else if (ar_wait > 0) ar_wait--;
    vif.arvalid <= ar_drv;

    if (aw_cur == null && wr_q.size() != 0 && wr_issued - wr_done_count() < max_wr_out) begin
      aw_cur  = wr_q.pop_front();
      aw_wait = rand_delay(aw_delay_max);
      wr_issued++;
      w_q.push_back(aw_cur);
    end
    aw_drv = (aw_cur != null && aw_wait == 0);
    if (aw_drv) begin
      vif.awid    <= aw_cur.id;
      vif.awaddr  <= aw_cur.addr;
      vif.awlen   <= 8'(aw_cur.len);
      vif.awsize  <= 3'(aw_cur.size);
      vif.awburst <= 2'(aw_cur.burst);
      vif.awlock  <= aw_cur.lock;
      vif.awcache <= aw_cur.cache;
      vif.awprot  <= aw_cur.prot;
      vif.awuser  <= aw_cur.user;
      vif.awatop  <= aw_cur.atop;
    end else if (aw_wait > 0) aw_wait--;
    vif.awvalid <= aw_drv;

    if (w_cur == null && w_q.size() != 0) begin
      w_cur  = w_q.pop_front();
      w_beat = 0;
    end
    w_drv = (w_cur != null && w_wait == 0);
    if (w_drv) begin
      vif.wdata <= w_cur.wdata[w_beat];
      vif.wstrb <= w_cur.wstrb[w_beat];
      vif.wlast <= (int'(w_beat) == w_cur.wlast_beat);
    end else if (w_wait > 0) w_wait--;
    vif.wvalid <= w_drv;

    rready_drv = ((gib_port_tb_cfg::rnd() % 100) < rready_pct);
    bready_drv = ((gib_port_tb_cfg::rnd() % 100) < bready_pct);
    vif.rready <= rready_drv;
    vif.bready <= bready_drv;
  endfunction

  function int unsigned rd_done_count();
    return rd_done_n;
  endfunction

  function int unsigned wr_done_count();
    return wr_done_n;
  endfunction
endclass
