// gib_test_apb_config: configuration registers that change behaviour, checked through traffic
//   (Register block chapter, Configuration update point: live fields).
//
// Function: three parts, each written over APB while the cache runs.
//   Partition way masks (PART_WAY_MASKn): prefetcher off, two partitions get disjoint masks
//   (main partitions 1 and 2: ways 4-7 and 8-11; smallest partitions 0 and 1: ways 1-2 and
//   3); demand reads of each partition, several times the ways of a set, over shared sets of
//   every bank; the prefetch monitor's install probe checks that every demand install goes to
//   a way of its partition's mask. The mask of the first partition is then moved (main ways
//   12-15, smallest way 0) and new lines are read: installs follow the new mask.
//   Port weights (PORT_WEIGHT): ports 0 and 1 hammer bank 0 with single-beat reads that hit
//   (writes cannot keep a heavy port requesting where its write slots equal the bank's write
//   data buffer entries, smallest 4 and 4). The crossbar probe (gib_tb_xbar_probe) checks
//   the premise: both ports request in at least 95% of bank 0's grants until the first port
//   has completed N reads. Then port 0's share of completed reads and of bank 0's grants
//   must each be max(1, w0) / (max(1, w0) + max(1, w1)) (Request crossbar chapter,
//   Arbitration per bank) within 0.1 (completions lag grants by at most a port's read slots,
//   main 32, under 0.07 of at least 500 reads; an unfinished round adds at most 4 grants).
//   Weights 3:1, 1:4 and 0:0 (acts as 1:1); the agents' limit of reads in flight is lifted.
//   Prefetch enable (PF_CTRL): strided streams over fresh pages with the prefetcher off
//   (no prefetch request taken by the crossbar, PF_ISSUED unchanged), on (requests taken,
//   PF_ISSUED counts exactly the monitor's requests), and off again (none).
//   Every touched line is read back at the end (reference model).
// Latency, handshakes: memory read latency 60 cycles.
class gib_test_apb_config extends gib_test_apb_base;
  localparam longint PF_BASE = 40'h00_4400_0000;
  localparam int unsigned N_RD = 400;

  function new(gib_tb_env env_i);
    super.new(env_i, "apb_config");
  endfunction

  function gib_dv_agents_pkg::gib_axi_txn rd_part(longint a, int unsigned part, logic [7:0] id);
    return rd_line(a, 12'h100 + part, part, 1'b1, id);
  endfunction

  // ---- partition way masks
  task part_masks();
    bit          main;
    int unsigned pa;
    int unsigned pb;
    longint      l;
    longint      c0;
    longint      i0;
    main = env.cfg.num_partitions > 2;
    pa   = main ? 1 : 0;
    pb   = main ? 2 : 1;
    set_part_mask(pa, main ? 16'h00f0 : 16'h0006);
    set_part_mask(pb, main ? 16'h0f00 : 16'h0008);
    mon.check_ways = 1'b1;
    c0             = mon.way_checks;
    for (int unsigned b = 0; b < env.cfg.num_banks; b++)
      for (int unsigned t = 0; t < 3 * env.cfg.num_ways; t++) begin
        l = env.line_addr(b, 7, 1100 + t);
        env.masters[t%2%env.np].issue(rd_part(l, (t % 2) ? pb : pa, 8'(t % 8)));
      end
    env.wait_idle(200000, "partition reads");
    check(mon.way_checks - c0 >= 3 * env.cfg.num_ways * env.cfg.num_banks, $sformatf(
          "%0d installs checked, expected one per read line (%0d)",
          mon.way_checks - c0,
          3 * env.cfg.num_ways * env.cfg.num_banks
          ));
    // move partition pa's ways while nothing runs; later reads follow the new mask
    set_part_mask(pa, main ? 16'hf000 : 16'h0001);
    i0 = mon.way_checks;
    for (int unsigned b = 0; b < env.cfg.num_banks; b++)
      for (int unsigned t = 0; t < 2 * env.cfg.num_ways; t++) begin
        l = env.line_addr(b, 8, 1200 + t);
        env.masters[0].issue(rd_part(l, pa, 8'(t % 8)));
      end
    env.wait_idle(200000, "partition reads after the mask change");
    check(mon.way_checks - i0 >= 2 * env.cfg.num_ways * env.cfg.num_banks,
          "installs after the mask change were not all checked");
    gib_dv_log::info(name, $sformatf("partition masks: %0d installs checked", mon.way_checks - c0));
    // back to every way
    set_part_mask(pa, 16'(gib_pkg::MAX_WAYS'((64'd1 << env.cfg.num_ways) - 1)));
    set_part_mask(pb, 16'(gib_pkg::MAX_WAYS'((64'd1 << env.cfg.num_ways) - 1)));
    mon.check_ways = 1'b0;
  endtask

  // ---- port weights
  task weights(int unsigned w0, int unsigned w1, longint lines0[$], longint lines1[$]);
    logic                          [31:0] pw;
    longint                               d0;
    longint                               d1;
    longint                               b0;
    longint                               b1;
    real                                  share;
    real                                  grant_share;
    real                                  both_frac;
    longint                               g0;
    longint                               g1;
    longint                               sends0;
    longint                               both0;
    real                                  expect_share;
    int unsigned                          e0;
    int unsigned                          e1;
    gib_dv_agents_pkg::gib_axi_txn        t;
    pw = 0;
    for (int unsigned p = 0; p < env.np; p++) pw[4*p+:4] = 4'h1;
    pw[3:0] = 4'(w0);
    pw[7:4] = 4'(w1);
    reg_wr_chk(R_PORT_WEIGHT, pw, pw);
    // the agents' own limit must not bound a port's reads in flight
    env.masters[0].max_rd_out     = 1024;
    env.masters[1].max_rd_out     = 1024;
    gib_tb_xbar_stats::watch_bank = 0;
    b0                            = env.masters[0].rd_done;
    b1                            = env.masters[1].rd_done;
    g0                            = gib_tb_xbar_stats::grants[0];
    g1                            = gib_tb_xbar_stats::grants[1];
    sends0                        = gib_tb_xbar_stats::sends;
    both0                         = gib_tb_xbar_stats::both_req;
    for (int unsigned i = 0; i < N_RD; i++) begin
      t = env.seq.make(
          1'b0,
          lines0[i%lines0.size()] + env.seq.bus_bytes * ($urandom % 2),
          0,
          env.seq.max_size(),
          gib_dv_agents_pkg::gib_axi_txn::INCR,
          8'(i % 2)
      );
      env.masters[0].issue(t);
      t = env.seq.make(
          1'b0,
          lines1[i%lines1.size()] + env.seq.bus_bytes * ($urandom % 2),
          0,
          env.seq.max_size(),
          gib_dv_agents_pkg::gib_axi_txn::INCR,
          8'(i % 2)
      );
      env.masters[1].issue(t);
    end
    while (env.masters[0].rd_done - b0 < N_RD && env.masters[1].rd_done - b1 < N_RD) env.cycles(1);
    d0 = env.masters[0].rd_done - b0;
    d1 = env.masters[1].rd_done - b1;
    g0 = gib_tb_xbar_stats::grants[0] - g0;
    g1 = gib_tb_xbar_stats::grants[1] - g1;
    both_frac = real'(gib_tb_xbar_stats::both_req - both0) /
        real'((gib_tb_xbar_stats::sends - sends0 > 0) ? gib_tb_xbar_stats::sends - sends0 : 1);
    env.wait_idle(400000, "weighted reads");
    env.masters[0].max_rd_out = 16;
    env.masters[1].max_rd_out = 16;
    e0                        = (w0 == 0) ? 1 : w0;
    e1                        = (w1 == 0) ? 1 : w1;
    expect_share              = real'(e0) / real'(e0 + e1);
    share                     = real'(d0) / real'(d0 + d1);
    grant_share               = real'(g0) / real'((g0 + g1 > 0) ? g0 + g1 : 1);
    gib_dv_log::info(name, $sformatf(
                     "weights %0d:%0d: port 0 completed %0d, port 1 %0d, share %.3f, expected %.3f",
                     w0,
                     w1,
                     d0,
                     d1,
                     share,
                     expect_share
                     ));
    gib_dv_log::info(name, $sformatf(
                     "weights %0d:%0d: bank 0 grants port 0 %0d, port 1 %0d, share %.3f; %s %.3f",
                     w0,
                     w1,
                     g0,
                     g1,
                     grant_share,
                     "both ports requesting in a fraction of the grants of",
                     both_frac
                     ));
    check(
        both_frac >= 0.95, $sformatf(
        "weights %0d:%0d: both ports requested bank 0 in only %.3f of its grants", w0, w1, both_frac
        ));
    check(grant_share >= expect_share - 0.1 && grant_share <= expect_share + 0.1, $sformatf(
          "weights %0d:%0d: port 0 share of bank 0 grants %.3f, expected %.3f +- 0.1",
          w0,
          w1,
          grant_share,
          expect_share
          ));
    check(share >= expect_share - 0.1 && share <= expect_share + 0.1, $sformatf(
          "weights %0d:%0d: port 0 share of bank 0 %.3f, expected %.3f +- 0.1",
          w0,
          w1,
          share,
          expect_share
          ));
  endtask

  task port_weights();
    longint l0[$];
    longint l1[$];
    for (int unsigned i = 0; i < 8; i++) begin
      l0.push_back(env.line_addr(0, 20 + i, 1300 + i));
      l1.push_back(env.line_addr(0, 30 + i, 1400 + i));
    end
    // make them present (the reads hit)
    foreach (l0[i]) one(0, env.seq.line(1'b0, l0[i], 8'h1), "fill for port 0");
    foreach (l1[i]) one(1, env.seq.line(1'b0, l1[i], 8'h1), "fill for port 1");
    weights(3, 1, l0, l1);
    weights(1, 4, l0, l1);
    weights(0, 0, l0, l1);
    reg_wr_chk(R_PORT_WEIGHT, (env.np > 2) ? 32'h0011_1111 : 32'h11,
               (env.np > 2) ? 32'h0011_1111 : 32'h11);
  endtask

  // ---- prefetch enable
  task pf_phase(bit en, longint base, string what);
    stream_t sq [$];
    longint  t0;
    longint  c0;
    reg_wr_chk(R_PF_CTRL, 32'(en), 32'(en));
    snapshot();
    c0 = perf[C_PF_ISSUED];
    t0 = mon.pf_taken;
    sq.push_back(mk(0, 12'h2c1, 0, 1'b0, base, 1, 64));
    sq.push_back(mk(1, 12'h2d2, 0, 1'b0, base + 40'h10_0000, 2, 32));
    streams(sq, 16, 2);
    wait_quiet(what);
    snapshot();
    gib_dv_log::info(name, $sformatf(
                     "%s: %0d prefetch requests taken, PF_ISSUED +%0d",
                     what,
                     mon.pf_taken - t0,
                     perf[C_PF_ISSUED] - c0
                     ));
    check(perf[C_PF_ISSUED] - c0 == mon.pf_taken - t0, $sformatf(
          "%s: PF_ISSUED grew by %0d, the crossbar took %0d prefetch requests",
          what,
          perf[C_PF_ISSUED] - c0,
          mon.pf_taken - t0
          ));
    if (en) check(mon.pf_taken - t0 > 0, {what, ": no prefetch issued while enabled"});
    else check(mon.pf_taken == t0, {what, ": prefetch issued while disabled"});
  endtask

  virtual task run();
    env.set_full_speed();
    env.mem.set_latency(60, 60, 10, 10);
    reg_wr_chk(R_PF_CTRL, 0, 0);
    part_masks();
    port_weights();
    pf_setup(1'b0, PF_THRESH_RESET, 16'(PF_EPOCH_RESET));
    pf_phase(1'b0, PF_BASE, "prefetch off");
    pf_phase(1'b1, PF_BASE + 40'h100_0000, "prefetch on");
    pf_phase(1'b0, PF_BASE + 40'h200_0000, "prefetch off again");
    env.readback(name);
  endtask
endclass
