// gib_test_maint_race_pfway: the race of a prefetch fill landing in a way being shut down
//   (Maintenance engine chapter, Bank side, Way shutdown: it waits for prefetch fills too).
//
// Function: the directed partition may allocate only into way W, the others never into it.
//   Each round a strided read stream of the directed partition trains the prefetcher, whose
//   prefetches (with the trigger's partition) reserve W, against a long memory read latency;
//   the shutdown of W is started over APB while the stream runs, after a swept number of
//   prefetch requests (even rounds), or a swept delay after the stream's reads are complete,
//   while the prefetches beyond its end are in flight (odd rounds). The cover point of
//   gib_tb_maint_cov counts prefetch fills installed in W between a bank taking the shutdown
//   and its done; rounds (W powered up again after each) run until it is non-zero and such a
//   line could be checked, and both must happen. Checks: the shutdown completes (ERROR 0,
//   WAY_OFF[W] = 1); no allocation into W after the shutdown was taken, no install after its
//   done (probe); a line such a prefetch fill installed, not installed again since the done,
//   is no longer cached (a read misses); after a power-up the partition's lines install in W
//   again; data by the scoreboard and a final read-back. No prefetch event is checked for the
//   invalidated lines (the Maintenance engine chapter sends none; the test plan names one).
// Latency, handshakes: read latency 250 to 300 cycles; a stream read every 16 cycles, at most
//   two outstanding.
class gib_test_maint_race_pfway extends gib_test_maint_ops;
  localparam longint BASE = 40'h00_5800_0000;
  localparam int unsigned ROUNDS = 8;

  bit stream_done;

  function new(gib_tb_env env_i);
    super.new(env_i, "maint_race_pfway");
  endfunction

  virtual task run();
    int unsigned         pw;
    int unsigned         n;
    longint              pf0;
    longint              k;
    longint              c_done;
    longint              hits;
    longint              first;
    longint              l;
    logic        [ 31:0] st;
    logic        [511:0] d;
    bit                  missed;
    int unsigned         checked;
    pw = 2;
    n  = (env.cfg.num_ways > 4) ? 96 : 40;  // the stream ends inside a 4 KiB page
    env.set_full_speed();
    pf_setup(1'b1, PF_THRESH_RESET, 16'(PF_EPOCH_RESET));
    set_part_mask(TPART, all_ways() & ~(16'h1 << pw));
    set_part_mask(DPART, 16'h1 << pw);
    hits    = 0;
    checked = 0;
    for (int unsigned r = 0; r < ROUNDS && (hits == 0 || checked == 0); r++) begin
      env.mem.set_latency(250, 300, 10, 20);
      first       = BASE + 40'h10_0000 * longint'(r);
      pf0         = mon.pf_taken;
      // even rounds: the shutdown starts while the stream runs, once 2 + r prefetch requests
      // have been taken; odd rounds: 40 x r cycles after the stream's reads are complete,
      // while the prefetches its last fills triggered (beyond its end) are in flight
      stream_done = 1'b0;
      fork
        begin
          stream(0, 12'h3c1, DPART, 1'b0, first >> 6, 1, n, 16, 2);
          env.masters[0].wait_idle(20000, ok_flag);
          check(ok_flag, $sformatf("round %0d: stream not complete", r));
          stream_done = 1'b1;
        end
      join_none
      if (r % 2 == 0) begin
        k = 0;
        while (mon.pf_taken < pf0 + 2 + r && !stream_done) begin
          env.cycles(1);
          k++;
        end
      end else begin
        wait (stream_done);
        env.cycles(40 * r);
      end
      check(mon.pf_taken > pf0, $sformatf("round %0d: no prefetch request taken", r));
      k = env.mem.rd_pend.size();
      way_cmd(KIND_WAY_SHUT, pw, $sformatf("round %0d: shutdown of way W", r), st);
      check_status(st, 1'b0, $sformatf("round %0d: shutdown of way W (clean lines)", r));
      c_done = gib_tb_maint_obs::done_cyc;
      check_way_power(all_ways(), 16'h1 << pw, $sformatf("round %0d: after the shutdown", r));
      wait (stream_done);
      wait_quiet("prefetches");
      env.mem.set_latency(20, 20, 10, 20);
      hits = gib_tb_maint_obs::cov_pf_fill_shutting;
      gib_dv_log::info(name, $sformatf(
                       "round %0d: %0d prefetches taken, %0d reads pending at the start, %s %0d",
                       r,
                       mon.pf_taken - pf0,
                       k,
                       "prefetch fills into the way being shut down so far",
                       hits
                       ));
      // lines such a fill installed, not installed again since the done: no longer cached
      foreach (gib_tb_maint_obs::pf_fill_shut_lines[i]) begin
        l = gib_tb_maint_obs::pf_fill_shut_lines[i];
        if (gib_tb_maint_obs::inst_cyc[l] > c_done) continue;
        dread(l << 6, "read of a line prefetched into the shut way", d, missed);
        check(missed, $sformatf("line %09h prefetched into way W is still cached", l));
        checked++;
      end
      gib_tb_maint_obs::pf_fill_shut_lines.delete();
      way_cmd(KIND_WAY_UP, pw, $sformatf("round %0d: power-up of way W", r), st);
      check_status(st, 1'b0, $sformatf("round %0d: power-up of way W", r));
    end
    check(hits > 0, "race not reached: no prefetch fill landed in a way being shut down");
    gib_dv_log::info(name, $sformatf("%0d prefetched lines checked gone after the shutdown", checked
                     ));
    // the partition's lines install in W again
    l = BASE + 40'h10_0000 * ROUNDS;
    dwrite(l, "write after the power-up");
    check_install(l, pw, "write of the directed partition after the power-up");
    check_no_violation(name);
    env.readback(name);
    report_counters();
  endtask
endclass
