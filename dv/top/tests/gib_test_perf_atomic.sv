// gib_test_perf_atomic: throughput of back-to-back atomics to different lines of one bank
//   (Atomics and exclusives unit, Pipeline and timing, Throughput: one per four cycles).
//
// Function: prefetcher off, no delays or backpressure. Lines of bank 0, each in a set of its
//   own, are written whole (resident); every port owns 2 * ids_tracked of them and issues a
//   stream of atomics over them, alternately AtomicStore ADD and AtomicLoad (random operation,
//   size and byte order, random aligned target); the atomics of one line share one AXI ID, so
//   gib_ref_atomic gives each one's exact result in advance. A probe of the bank
//   (gib_tb_atomic_rate_probe) records each performed atomic (D2 with ex_exec) and counts
//   backlog cycles: cycles in which an atomic flit waits to start in the bank (input queue,
//   replay queue, or T1 to T3 up to the T3 that takes its lock). Window: performed atomic N/10
//   to the last one performed before any port's stream ends. Checked against the floor of 1/4:
//   performed atomics per backlog cycle (back-to-back, whatever the ports supply: in the
//   smallest configuration two ports of 4 AXI IDs and 4 write slots leave the input queue empty
//   a third of the time). Printed, not checked: the end-to-end figures over the same window,
//   performed atomics per cycle and port completions (last of B and RLAST) per cycle. Checks:
//   every atomic performed exactly once at the bank; every BRESP, RRESP and returned target
//   byte against the model; every line read back exactly (the model's image).
// Latency, handshakes: all ports at once; waits for every atomic.
class gib_test_perf_atomic extends gib_test_atomic_base;
  localparam int unsigned BANK = 0;
  localparam real RATE_FLOOR = 0.25;

  function new(gib_tb_env env_i);
    super.new(env_i, "perf_atomic");
  endfunction

  // Rate of the sorted event cycles c over the window of ranks [k0, k1]: events per cycle
  function real window_rate(longint c[$], int unsigned k0, int unsigned k1, output longint span);
    span = 0;
    if (k1 <= k0 || k1 >= c.size()) return 0.0;
    span = c[k1] - c[k0];
    if (span <= 0) return 0.0;
    return real'(k1 - k0) / real'(span);
  endfunction

  virtual task run();
    int unsigned                           n_lines;
    int unsigned                           n_per_port;
    int unsigned                           n_total;
    longint                                lines      []   [$];
    gib_dv_agents_pkg::gib_axi_txn         q          [$ ];
    gib_ref_atomic::res_t                  res        [$ ];
    int unsigned                           tf         [$ ];
    longint                                la;
    logic                          [  5:0] atop;
    logic                          [511:0] pd;
    logic                          [511:0] v;
    logic                          [ 63:0] got;
    int unsigned                           s;
    int unsigned                           f;
    int unsigned                           o;
    int unsigned                           ib;
    int unsigned                           j;
    longint                                done_cyc   [$ ];
    longint                                span_bank;
    longint                                span_bl;
    real                                   rate_bl;
    longint                                span_port;
    longint                                t3_0;
    longint                                lk_0;
    longint                                nq_0;
    longint                                cy_0;
    real                                   rate_bank;
    real                                   rate_port;
    int unsigned                           k0;
    int unsigned                           k1;
    int unsigned                           left       [];
    setup();
    env.set_full_speed();
    prefetch_off();
    env.mem.set_latency(30, 30, 10, 10);
    gib_tb_atomic_rate::watch_bank = BANK;
    n_lines                        = 2 * env.cfg.ids_tracked;
    n_per_port                     = (env.np > 2) ? 240 : 500;
    if (env.np * n_lines + 1 > (1 << gib_pkg::cfg_set_w(env.cfg)))
      n_lines = ((1 << gib_pkg::cfg_set_w(env.cfg)) - 1) / env.np;
    // 1. resident lines, one set each
    lines = new[env.np];
    foreach (env.masters[p]) begin
      for (int unsigned i = 0; i < n_lines; i++) begin
        la = env.line_addr(BANK, 1 + p * n_lines + i, 'h7100 + p * n_lines + i);
        lines[p].push_back(la);
        write_line(p, la, rnd_line(), 8'(i % env.cfg.ids_tracked));
      end
      env.masters[p].max_wr_out = 4096;
    end
    // 2. the streams, with every result computed in issue order per line
    for (int unsigned i = 0; i < n_per_port; i++) begin
      foreach (env.masters[p]) begin
        j  = i % n_lines;
        la = lines[p][j];
        s  = $urandom % 4;
        o  = 1 << s;
        if (i % 2 == 0) atop = {gib_pkg::ATOP_TYPE_STORE, 1'($urandom % 2), gib_pkg::ATOP_OP_ADD};
        else atop = {gib_pkg::ATOP_TYPE_LOAD, 1'($urandom % 2), 3'($urandom % 8)};
        f  = o * ($urandom % (64 / o));
        ib = gib_ref_atomic::in_bytes(atop, 3'(s));
        pd = rnd_line();
        res.push_back(gib_ref_atomic::compute(atop, 3'(s), 6'(f), 6'(f + ib - 1), img_line(la), pd
                      ));
        if (res[$].writes) set_line(la, res[$].new_line);
        tf.push_back(f);
        q.push_back(mk_atomic(la, atop, s, f, pd, 8'(j % env.cfg.ids_tracked)));
      end
    end
    n_total = q.size();
    gib_tb_atomic_rate::exec_cyc.delete();
    gib_tb_atomic_rate::exec_bl.delete();
    gib_tb_atomic_rate::record = 1'b1;
    t3_0                       = gib_tb_atomic_rate::t3_passes;
    lk_0                       = gib_tb_atomic_rate::locks;
    nq_0                       = gib_tb_atomic_rate::nq_busy;
    cy_0                       = gib_tb_atomic_rate::cycles;
    foreach (q[i]) env.masters[i%env.np].issue(q[i]);
    foreach (q[i]) wait_done(q[i], "stream atomic");
    gib_tb_atomic_rate::record = 1'b0;
    // 3. results against the model
    foreach (q[i]) begin
      n_atomic++;
      check(q[i].bresp == 2'(res[i].bresp), $sformatf(
            "atomic %0d (%s): BRESP %0d, expected %0d",
            i,
            gib_ref_atomic::op_name(
                q[i].atop
            ),
            q[i].bresp,
            res[i].bresp
            ));
      if (res[i].has_rdata) begin
        check(rresp_all(q[i], 2'(res[i].rresp)), $sformatf(
              "atomic %0d: RRESP not all %0d", i, res[i].rresp));
        v  = returned(q[i], got);
        ib = gib_ref_atomic::in_bytes(q[i].atop, 3'(q[i].size));
        for (int unsigned k = tf[i]; k < tf[i] + ib; k++)
        check(got[k] && v[k*8+:8] == res[i].rdata[k*8+:8], $sformatf(
              "atomic %0d (%s): returned byte %0d = %02h, expected %02h",
              i,
              gib_ref_atomic::op_name(
                  q[i].atop
              ),
              k,
              v[k*8+:8],
              res[i].rdata[k*8+:8]
              ));
      end
      done_cyc.push_back(q[i].t_done);
      if (obs.proxy_of.exists(q[i]) && obs.proxy_of[q[i]].t_done > q[i].t_done)
        done_cyc[$] = obs.proxy_of[q[i]].t_done;
    end
    done_cyc.sort();
    // 4. rates
    check(gib_tb_atomic_rate::exec_cyc.size() == n_total, $sformatf(
          "bank %0d performed %0d atomics, %0d were sent",
          BANK,
          gib_tb_atomic_rate::exec_cyc.size(),
          n_total
          ));
    // window: from rank n/10 to the last atomic performed while every port had more to come
    left = new[env.np];
    foreach (left[p]) left[p] = n_per_port;
    k0 = n_total / 10;
    k1 = 0;
    foreach (gib_tb_atomic_rate::exec_port[i]) begin
      if (gib_tb_atomic_rate::exec_port[i] < env.np) left[gib_tb_atomic_rate::exec_port[i]]--;
      if (left[gib_tb_atomic_rate::exec_port[i]%env.np] == 0) break;
      k1 = i;
    end
    check(k1 >= k0 + n_total / 2, $sformatf(
          "window of every port streaming too short: performed atomics %0d to %0d of %0d",
          k0,
          k1,
          n_total
          ));
    rate_bank = window_rate(gib_tb_atomic_rate::exec_cyc, k0, k1, span_bank);
    rate_bl   = window_rate(gib_tb_atomic_rate::exec_bl, k0, k1, span_bl);
    rate_port = window_rate(done_cyc, k0, k1, span_port);
    gib_dv_log::info(name, $sformatf(
                     "%0d atomics, %0d ports, %0d lines of bank %0d: T3 passes %0d, locks %0d",
                     n_total,
                     env.np,
                     env.np * n_lines,
                     BANK,
                     gib_tb_atomic_rate::t3_passes - t3_0,
                     gib_tb_atomic_rate::locks - lk_0
                     ));
    gib_dv_log::info(name, $sformatf(
                     "bank input queue occupied in %0d of %0d cycles of the stream",
                     gib_tb_atomic_rate::nq_busy - nq_0,
                     gib_tb_atomic_rate::cycles - cy_0
                     ));
    gib_dv_log::info(name, $sformatf(
                     "bank %0d back-to-back rate (atomics %0d to %0d, %0d backlog cycles): %.4f",
                     BANK,
                     k0,
                     k1,
                     span_bl,
                     rate_bl
                     ));
    gib_dv_log::info(name, $sformatf(
                     "end to end: bank %0d performed %.4f per cycle (%0d cycles, %0d backlogged)",
                     BANK,
                     rate_bank,
                     span_bank,
                     span_bl
                     ));
    gib_dv_log::info(name, $sformatf(
                     "end to end: port completion rate (B and RLAST, same ranks, %0d cycles): %.4f",
                     span_port,
                     rate_port
                     ));
    check(rate_bl >= RATE_FLOOR, $sformatf(
          "bank %0d back-to-back atomic rate %.4f per cycle, below the floor %.4f",
          BANK,
          rate_bl,
          RATE_FLOOR
          ));
    foreach (env.masters[p]) env.masters[p].max_wr_out = 16;
    // 5. the memory image
    readback_special("atomic stream");
    plain_traffic(4);
    env.readback(name);
  endtask
endclass
