// gib_axi_master: AXI4 master agent driving one slave port of the design under test.
//
// Function: issues queued bursts on AR, AW and W with random valid delays (W may lead AW, as
//   the AMBA AXI specification allows), drives RREADY and BREADY with random backpressure,
//   matches R and B to the oldest outstanding burst of their ID (per-ID in-order check), checks
//   RLAST on the burst's last beat and, optionally, that one burst's R beats are not interleaved
//   with another ID. Calls the observers on every event and keeps completed bursts in done_q.
// Timing: step() runs once per rising clk edge: it samples the handshakes of the cycle that
//   ended, then drives the next cycle's outputs with non-blocking assignments (valid held until
//   the handshake). Back-to-back bursts keep valid high with zero delay settings.
class gib_axi_master;
  virtual gib_axi_if vif;
  string name;
  int unsigned port;
  gib_axi_observer obs[$];
  gib_axi_cov cov;
  // Knobs
  int unsigned ar_delay_max;  // random cycles before ARVALID, 0..max
  int unsigned aw_delay_max;
  int unsigned w_delay_max;  // also between W beats
  int unsigned rready_pct;  // chance (percent) of RREADY high in a cycle
  int unsigned bready_pct;
  int unsigned max_rd_out;  // outstanding bursts per channel
  int unsigned max_wr_out;
  bit check_r_no_interleave;
  int unsigned data_bytes;  // port data bus width in bytes
  // Queues
  gib_axi_txn rd_q[$];
  gib_axi_txn wr_q[$];
  gib_axi_txn done_q[$];
  gib_axi_txn ar_cur;
  gib_axi_txn aw_cur;
  gib_axi_txn w_cur;
  gib_axi_txn w_q[$];
  gib_axi_txn rd_out[256][$];  // by ID, in AR handshake order
  gib_axi_txn wr_out[256][$];  // by ID, in AW handshake order
  int unsigned ar_wait;
  int unsigned aw_wait;
  int unsigned w_wait;
  int unsigned w_beat;
  int unsigned rd_outstanding;
  int unsigned wr_outstanding;
  int r_burst_id;  // ID of the R burst in progress, -1 if none
  longint cyc;
  int unsigned serial;
  // Statistics
  longint r_beats;
  longint rd_done;
  longint wr_done;

  function new(string name_i, int unsigned port_i, virtual gib_axi_if vif_i,
               int unsigned data_bytes_i);
    name                  = name_i;
    port                  = port_i;
    vif                   = vif_i;
    data_bytes            = data_bytes_i;
    ar_delay_max          = 3;
    aw_delay_max          = 3;
    w_delay_max           = 2;
    rready_pct            = 80;
    bready_pct            = 80;
    max_rd_out            = 16;
    max_wr_out            = 16;
    check_r_no_interleave = 1'b1;
    cyc                   = 0;
    serial                = 0;
    r_beats               = 0;
    rd_done               = 0;
    wr_done               = 0;
    clear();
  endfunction

  // Drop every queued and outstanding burst (reset)
  function void clear();
    rd_q.delete();
    wr_q.delete();
    w_q.delete();
    for (int i = 0; i < 256; i++) begin
      rd_out[i].delete();
      wr_out[i].delete();
    end
    ar_cur         = null;
    aw_cur         = null;
    w_cur          = null;
    ar_wait        = 0;
    aw_wait        = 0;
    w_wait         = 0;
    w_beat         = 0;
    rd_outstanding = 0;
    wr_outstanding = 0;
    r_burst_id     = -1;
  endfunction

  function void issue(gib_axi_txn t);
    string e;
    t.port      = port;
    t.bus_bytes = data_bytes;
    t.serial    = serial++;
    e           = t.rule_error();
    if (e != "") gib_dv_log::error(name, {"sequence built an illegal burst: ", e, " ", t.sprint()});
    if (t.is_write) wr_q.push_back(t);
    else rd_q.push_back(t);
  endfunction

  function bit idle();
    return rd_q.size() == 0 && wr_q.size() == 0 && rd_outstanding == 0 && wr_outstanding == 0;
  endfunction

  function int unsigned rand_delay(int unsigned max);
    if (max == 0) return 0;
    return $urandom % (max + 1);
  endfunction

  function void drive_idle();
    vif.arvalid <= 1'b0;
    vif.awvalid <= 1'b0;
    vif.wvalid  <= 1'b0;
    vif.rready  <= 1'b0;
    vif.bready  <= 1'b0;
  endfunction

  task run();
    drive_idle();
    forever begin
      @(posedge vif.clk);
      step();
    end
  endtask

  function void step();
    cyc++;
    if (!vif.rst_n) begin
      clear();
      drive_idle();
      return;
    end
    sample_ar();
    sample_aw();
    sample_w();
    sample_r();
    sample_b();
    drive_ar();
    drive_aw();
    drive_w();
    vif.rready <= (($urandom % 100) < rready_pct);
    vif.bready <= (($urandom % 100) < bready_pct);
  endfunction

  function void sample_ar();
    if (!(vif.arvalid && vif.arready) || ar_cur == null) return;
    ar_cur.t_addr = cyc;
    ar_cur.rdata  = new[ar_cur.beats()];
    ar_cur.rresp  = new[ar_cur.beats()];
    rd_out[ar_cur.id].push_back(ar_cur);
    foreach (obs[i]) obs[i].read_addr(ar_cur, cyc);
    ar_cur = null;
  endfunction

  function void sample_aw();
    if (!(vif.awvalid && vif.awready) || aw_cur == null) return;
    aw_cur.t_addr = cyc;
    wr_out[aw_cur.id].push_back(aw_cur);
    aw_cur = null;
  endfunction

  function void sample_w();
    if (!(vif.wvalid && vif.wready) || w_cur == null) return;
    if (w_cur.beats_done == 0) w_cur.t_first = cyc;
    w_cur.beats_done++;
    w_beat++;
    w_wait = rand_delay(w_delay_max);
    if (w_beat > w_cur.len) w_cur = null;
  endfunction

  function void sample_r();
    gib_axi_txn  t;
    int unsigned id;
    int unsigned beat;
    if (!(vif.rvalid && vif.rready)) return;
    id = int'(vif.rid);
    r_beats++;
    if (check_r_no_interleave && r_burst_id >= 0 && id != r_burst_id)
      gib_dv_log::error(name, $sformatf(
                        "R beat of ID %0h inside the burst of ID %0h", id, r_burst_id));
    if (rd_out[id].size() == 0) begin
      gib_dv_log::error(name, $sformatf("R beat with ID %0h and no outstanding read", id));
      return;
    end
    t    = rd_out[id][0];
    beat = t.beats_done;
    if (beat == 0) t.t_first = cyc;
    t.rdata[beat] = vif.rdata;
    t.rresp[beat] = vif.rresp;
    t.beats_done++;
    if (vif.rlast != (beat == t.len))
      gib_dv_log::error(name, $sformatf("RLAST=%0b on beat %0d of %s", vif.rlast, beat, t.sprint()
                        ));
    foreach (obs[i]) obs[i].read_beat(t, beat, cyc);
    r_burst_id = id;
    if (beat == t.len) begin
      int unsigned worst;
      r_burst_id = -1;
      void'(rd_out[id].pop_front());
      t.t_done = cyc;
      rd_outstanding--;
      rd_done++;
      worst = 0;
      foreach (t.rresp[i]) if (int'(t.rresp[i]) > worst) worst = t.rresp[i];
      if (cov != null) cov.sample_burst(t, worst);
      foreach (obs[i]) obs[i].read_done(t, cyc);
      done_q.push_back(t);
    end
  endfunction

  function void sample_b();
    gib_axi_txn  t;
    int unsigned id;
    if (!(vif.bvalid && vif.bready)) return;
    id = int'(vif.bid);
    if (wr_out[id].size() == 0) begin
      gib_dv_log::error(name, $sformatf("B with ID %0h and no outstanding write", id));
      return;
    end
    t = wr_out[id].pop_front();
    if (t.beats_done != t.beats())
      gib_dv_log::error(name, $sformatf("B before the last W beat of %s", t.sprint()));
    t.bresp  = vif.bresp;
    t.t_done = cyc;
    wr_outstanding--;
    wr_done++;
    if (cov != null) cov.sample_burst(t, t.bresp);
    foreach (obs[i]) obs[i].write_done(t, cyc);
    done_q.push_back(t);
  endfunction

  function void drive_ar();
    if (ar_cur == null && rd_q.size() != 0 && rd_outstanding < max_rd_out) begin
      ar_cur         = rd_q.pop_front();
      ar_wait        = rand_delay(ar_delay_max);
      ar_cur.t_start = cyc;
      rd_outstanding++;
    end
    if (ar_cur != null && ar_wait == 0) begin
      vif.arvalid <= 1'b1;
      vif.arid    <= ar_cur.id;
      vif.araddr  <= ar_cur.addr;
      vif.arlen   <= 8'(ar_cur.len);
      vif.arsize  <= 3'(ar_cur.size);
      vif.arburst <= 2'(ar_cur.burst);
      vif.arlock  <= ar_cur.lock;
      vif.arcache <= ar_cur.cache;
      vif.arprot  <= ar_cur.prot;
      vif.aruser  <= ar_cur.user;
    end else begin
      vif.arvalid <= 1'b0;
      if (ar_wait > 0) ar_wait--;
    end
  endfunction

  function void drive_aw();
    if (aw_cur == null && wr_q.size() != 0 && wr_outstanding < max_wr_out) begin
      aw_cur         = wr_q.pop_front();
      aw_wait        = rand_delay(aw_delay_max);
      aw_cur.t_start = cyc;
      wr_outstanding++;
      w_q.push_back(aw_cur);
      foreach (obs[i]) obs[i].write_start(aw_cur, cyc);
    end
    if (aw_cur != null && aw_wait == 0) begin
      vif.awvalid <= 1'b1;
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
    end else begin
      vif.awvalid <= 1'b0;
      if (aw_wait > 0) aw_wait--;
    end
  endfunction

  function void drive_w();
    if (w_cur == null && w_q.size() != 0) begin
      w_cur  = w_q.pop_front();
      w_beat = 0;
      w_wait = rand_delay(w_delay_max);
    end
    if (w_cur != null && w_wait == 0) begin
      vif.wvalid <= 1'b1;
      vif.wdata  <= w_cur.wdata[w_beat];
      vif.wstrb  <= w_cur.wstrb[w_beat];
      vif.wuser  <= w_cur.wuser[w_beat];
      vif.wlast  <= (w_beat == w_cur.len);
    end else begin
      vif.wvalid <= 1'b0;
      if (w_wait > 0) w_wait--;
    end
  endfunction

  // Channel state, for a hang report
  function string state();
    string       s;
    int unsigned n_b;
    n_b = 0;
    foreach (wr_out[i]) n_b += wr_out[i].size();
    s = $sformatf(
        "AR %s, AW %s, W %s (beat %0d, %0d writes queued for W), %0d writes wait B",
        (ar_cur == null) ? "idle" : ar_cur.sprint(),
        (aw_cur == null) ? "idle" : aw_cur.sprint(),
        (w_cur == null) ? "idle" : w_cur.sprint(),
        w_beat,
        w_q.size(),
        n_b
    );
    s = {
      s,
      $sformatf(
          "; pins: awvalid %0b awready %0b wvalid %0b wready %0b bvalid %0b",
          vif.awvalid,
          vif.awready,
          vif.wvalid,
          vif.wready,
          vif.bvalid
      )
    };
    s = {s, $sformatf(" arvalid %0b arready %0b rvalid %0b", vif.arvalid, vif.arready, vif.rvalid)};
    foreach (wr_out[i])
    foreach (wr_out[i][k])
    s = {
      s,
      $sformatf(
          "\n    waits B: %s started %0d AW %0d",
          wr_out[i][k].sprint(),
          wr_out[i][k].t_start,
          wr_out[i][k].t_addr
      )
    };
    foreach (rd_out[i])
    foreach (rd_out[i][k])
    s = {
      s,
      $sformatf(
          "\n    waits R: %s AR %0d, %0d beats",
          rd_out[i][k].sprint(),
          rd_out[i][k].t_addr,
          rd_out[i][k].beats_done
      )
    };
    return s;
  endfunction

  // Blocks until every queued burst has completed or max_cycles edges have passed
  task wait_idle(longint max_cycles, output bit ok);
    longint n;
    n = 0;
    while (!idle() && n < max_cycles) begin
      @(posedge vif.clk);
      n++;
    end
    ok = idle();
  endtask
endclass
