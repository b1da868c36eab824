// gib_test_random: random mixed traffic on every port with backpressure.
//
// Function: random legal bursts (INCR, WRAP, FIXED; narrow, unaligned, partial strobes;
//   some no-allocate reads) from every port at once over a hot page shared by all ports,
//   private windows and lines crowding two sets of every bank (evictions and re-misses), with
//   random valid delays, random R/B backpressure, random memory latency 20-200 cycles and
//   out-of-order, interleaved memory returns. Every read is checked by the reference model;
//   the test ends with a read-back of every touched line. +bursts=N sets bursts per port.
// Latency, handshakes: none beyond the agents'.
class gib_test_random extends gib_test_base;
  function new(gib_tb_env env_i);
    super.new(env_i, "random");
  endfunction

  virtual task run();
    int unsigned n;
    if (!$value$plusargs("bursts=%d", n)) n = 2000;
    set_random_timing();
    env.seq.noalloc_pct = 10;
    build_conflict_lines(env.cfg.num_ways / 2);
    random_traffic(n, 1'b1, "random traffic");
    gib_dv_log::info(name, $sformatf(
                     "%0d bursts per port done, %0d memory reads, %0d writes",
                     n,
                     env.sb.mem_rd_bursts,
                     env.sb.mem_wr_bursts
                     ));
    env.readback("random");
  endtask
endclass
