// gib_test_wbpwr_hit_wrap: read hit latency of every burst shape on an idle cache (target at
// most 10 cycles from the AR handshake to the first R beat: requirements, read hit latency).
//
// Function: clock gating at its reset settings (CG_CTRL not written), prefetcher off. For every
//   port and every bank a line L of that bank is filled by a read miss; then, one at a time and
//   each after 200 idle cycles (every port idle, no memory transfer), reads of L from that port
//   of every shape that stays in the line: WRAP of a whole line (ARSIZE the bus width, ARLEN
//   beats per line - 1) starting at every beat of the line, upper half (L x 64 + 32 and up)
//   included, and INCR from every beat to the end of the line. Each read must make no memory
//   read (a hit), its first R beat must come at most 10 cycles after its AR handshake (cycle 0),
//   and every byte of every beat must equal the reference model's value (the scoreboard checks
//   them too). Prints every figure and the worst of upper-half WRAP starts and of the others.
// Latency, handshakes: ports and memory at full speed, RREADY high.
class gib_test_wbpwr_hit_wrap extends gib_test_base;
  localparam int unsigned TARGET = 10;
  localparam int unsigned IDLE = 200;

  longint worst_upper;  // WRAP reads starting in the upper half of the line
  longint worst_other;  // every other shape
  int unsigned n_upper;
  int unsigned n_other;
  int unsigned over;

  function new(gib_tb_env env_i);
    super.new(env_i, "wbpwr_hit_wrap");
    worst_upper = -1;
    worst_other = -1;
    n_upper     = 0;
    n_other     = 0;
    over        = 0;
  endfunction

  // Idle time before a measured read: every port idle and the memory without a transfer
  task wait_idle_cache(string what);
    env.wait_idle(20000, what);
    while (env.mem.outstanding()) @(posedge env.ctrl.clk);
    env.cycles(IDLE);
  endtask

  // Every byte of every beat of a completed read against the model; false on a mismatch
  function bit data_ok(gib_dv_agents_pkg::gib_axi_txn t, output string why);
    int     e;
    longint a;
    why = "";
    for (int unsigned n = 0; n < t.beats(); n++) begin
      if (t.rresp[n] != 2'b00) begin
        why = $sformatf("beat %0d answered %0d", n, t.rresp[n]);
        return 1'b0;
      end
      for (int unsigned l = t.lane_lo(n); l <= t.lane_hi(n); l++) begin
        a = t.byte_addr(n, l);
        e = env.model.expected_byte(a);
        if (e >= 0 && t.rdata[n][l*8+:8] != 8'(e)) begin
          why = $sformatf("beat %0d byte %010h reads %02h, the model %02h", n, a,
                          t.rdata[n][l*8+:8], e);
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // One measured read of line a from port p: burst kind, start offset k beats into the line
  task measure(int unsigned p, longint a, int unsigned burst, int unsigned k);
    gib_dv_agents_pkg::gib_axi_txn t;
    int unsigned                   bb;
    int unsigned                   nbeats;
    int unsigned                   len;
    int unsigned                   r;
    longint                        lat;
    bit                            upper;
    string                         shape;
    string                         why;
    bb = env.port_bytes;
    nbeats = 64 / bb;
    len = (burst == gib_dv_agents_pkg::gib_axi_txn::WRAP) ? nbeats - 1 : nbeats - 1 - k;
    upper = (burst == gib_dv_agents_pkg::gib_axi_txn::WRAP) && (k * bb >= 32);
    shape = $sformatf(
        "%s ARADDR L*64+%0d ARLEN %0d ARSIZE %0d",
        (burst == gib_dv_agents_pkg::gib_axi_txn::WRAP) ? "WRAP" : "INCR",
        k * bb,
        len,
        env.seq.max_size()
    );
    wait_idle_cache(shape);
    r = mem_reads(a);
    t = env.seq.make(1'b0, a + longint'(k * bb), len, env.seq.max_size(), burst, 8'h02);
    one(p, t, shape);
    if (t.t_first < 0 || t.t_addr < 0) begin
      check(1'b0, $sformatf("port %0d line %010h %s: no R beat", p, a, shape));
      return;
    end
    lat = t.t_first - t.t_addr;
    gib_dv_log::info(name, $sformatf(
                     "port %0d bank %0d line %010h %s: first R beat %0d cycles after the AR",
                     p,
                     env.bank_of_addr(
                         a
                     ),
                     a,
                     shape,
                     lat
                     ));
    check(mem_reads(a) == r, $sformatf(
          "port %0d line %010h %s: the read went to memory (not a hit)", p, a, shape));
    check(data_ok(t, why), $sformatf("port %0d line %010h %s: %s", p, a, shape, why));
    if (lat > TARGET) over++;
    check(lat <= TARGET, $sformatf(
          "port %0d bank %0d %s: first R beat %0d cycles after the AR handshake, target %0d",
          p,
          env.bank_of_addr(
              a
          ),
          shape,
          lat,
          TARGET
          ));
    if (upper) begin
      n_upper++;
      if (lat > worst_upper) worst_upper = lat;
    end else begin
      n_other++;
      if (lat > worst_other) worst_other = lat;
    end
  endtask

  virtual task run();
    longint      a;
    int unsigned p;
    int unsigned b;
    int unsigned nbeats;
    prefetch_off();
    env.set_full_speed();
    env.mem.set_latency(60, 60, 20, 20);
    nbeats = 64 / env.port_bytes;
    for (int unsigned i = 0; i < env.np * env.cfg.num_banks; i++) begin
      p = i / env.cfg.num_banks;
      b = i % env.cfg.num_banks;
      a = env.line_addr(b, 20 + i, 9);
      one(p, env.seq.line(1'b0, a, 8'h01), "fill");
      for (int unsigned k = 0; k < nbeats; k++) begin
        measure(p, a, gib_dv_agents_pkg::gib_axi_txn::WRAP, k);
        measure(p, a, gib_dv_agents_pkg::gib_axi_txn::INCR, k);
      end
    end
    gib_dv_log::info(name, $sformatf(
                     "FIGURE worst read hit latency: %s %0d cycles (%0d reads), %s %0d (%0d)",
                     "WRAP from the upper half",
                     worst_upper,
                     n_upper,
                     "every other shape",
                     worst_other,
                     n_other
                     ));
    gib_dv_log::info(name, $sformatf("%0d reads over the target of %0d cycles", over, TARGET));
    check(
        n_upper == env.np * env.cfg.num_banks * nbeats / 2 &&
          n_other == env.np * env.cfg.num_banks * nbeats * 3 / 2,
        $sformatf("%0d upper-half WRAP reads and %0d others measured", n_upper, n_other));
    env.readback(name);
  endtask
endclass
