// gib_test_memerr: memory read and write errors propagated through the cache.
//
// Function: memory answers every read of one 4 KiB range with SLVERR and of another with
//   DECERR (persistent ranges: such lines are never installed, so every read of them must
//   carry the error on its beats, and a partial write to them must get SLVERR), one read burst
//   in 13 elsewhere with SLVERR on one beat (the error must reach the reads of that line that
//   were waiting on the fill, and only those), SLVERR on reads and writebacks of a third range,
//   and SLVERR or DECERR on writebacks only of the lines crowding two sets of every bank (data
//   still stored: the cache must survive it; no requester sees a write error). Random reads
//   over all ranges, random writes outside the persistent ranges, directed partial writes into
//   them; then a read-back of every touched line.
// Latency, handshakes: none beyond the agents'.
class gib_test_memerr extends gib_test_base;
  function new(gib_tb_env env_i);
    super.new(env_i, "memerr");
  endfunction

  virtual task run();
    longint      e1;
    longint      e2;
    int unsigned n;
    longint      lo;
    if (!$value$plusargs("bursts=%d", n)) n = 800;
    e1 = 40'h00_0020_0000;
    e2 = 40'h00_0030_0000;
    set_random_timing();
    env.mem.add_error_range(e1, e1 + 4095, 2, 1'b0);
    env.mem.add_error_range(e2, e2 + 4095, 3, 1'b0);
    env.mem.add_error_range(priv_base, priv_base + 40'h1_ffff, 2, 1'b1);
    env.model.add_persistent_error(e1, e1 + 4095, 2);
    env.model.add_persistent_error(e2, e2 + 4095, 3);
    env.mem.err_every_n    = 13;
    env.mem.err_every_resp = 2;
    build_conflict_lines(2);
    // writebacks of the crowded sets' lines fail (SLVERR in even banks, DECERR in odd ones);
    // reads of them are not affected
    foreach (conflict_lines[i])
      env.mem.add_write_error_range(conflict_lines[i], conflict_lines[i] + 63, (env.bank_of_addr(
                                    conflict_lines[i]) % 2) ? 3 : 2);
    // directed: a full-line read and a partial write into each persistent range
    one(0, env.seq.line(1'b0, e1 + 128, 8'h01), "read of a SLVERR line");
    one(0, env.seq.line(1'b0, e2 + 256, 8'h02), "read of a DECERR line");
    one(0, env.seq.make(1'b1, e1 + 64 + 4, 0, 2, gib_dv_agents_pkg::gib_axi_txn::INCR, 8'h03),
        "partial write to a SLVERR line");
    one(0, env.seq.line(1'b0, e1 + 64, 8'h04), "read after the failed write");
    for (int unsigned i = 0; i < n; i++) begin
      foreach (env.masters[p]) begin
        case ($urandom % 4)
          0:       lo = e1;
          1:       lo = e2;
          default: lo = 0;
        endcase
        if (lo != 0) env.masters[p].issue(env.seq.rand_burst(1'b0, lo, 4096));
        else env.masters[p].issue(rand_txn(p, 1'b1));
      end
    end
    env.wait_idle(400000 + 400 * n, "memerr traffic");
    check(env.model.err_beats > 0, "no error response reached any port");
    gib_dv_log::info(name, $sformatf(
                     "%0d beats carried a checked error response, %0d B errors",
                     env.model.err_beats,
                     env.sb.wr_err_resps
                     ));
    env.readback("memerr");
  endtask
endclass
