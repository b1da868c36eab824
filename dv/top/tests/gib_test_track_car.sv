// gib_test_track_car: a tracking read of a cache-as-RAM window line (Snoop filter and coherent
//   ports chapter: Directory, "the filter is inclusive", Decisions at T3; Way lockdown and
//   cache-as-RAM chapter: Function, cache-as-RAM zero-fill with no memory read).
//
// Function: LOCK_WAYS = 1 (way 0 locked, valid in every configuration), window 0 active
//   (CAR_BASE 0x50000000, CAR_SIZE 12, CAR_CTRL.EN 1), SNP_CTRL.EN set for every coherent port,
//   prefetcher off, the window's line watched by the memory model (a memory read of it fails
//   the test). The L1 of port 0 loads 8 bytes at 0x50000000 (ReadShared of a window line that
//   misses: zero-filled): the bytes must be zero and the L1 SharedClean. The DMA port (the
//   first port without an L1) then writes 8 bytes at 0x50000000: the L1 must receive one
//   CleanInvalid before the write's B (the L1's copy invalidated before the write is
//   performed) and be Invalid; its next loads return the written bytes and zero beside them.
//   The coherence checker checks every L1 load against the golden image and, each cycle, that
//   the line the L1 holds is marked for its port in the directory. At the end the window is
//   released keeping its lines, the L1 flushed, the cache cleaned and memory compared with the
//   golden image. Printed: the loaded bytes, the snoop and B cycles.
// Latency, handshakes: one operation at a time.
class gib_test_track_car extends gib_test_track_base;
  localparam logic [11:0] R_LOCK_WAYS = 12'h300;
  localparam logic [11:0] R_CAR_BASE_LO0 = 12'h320;
  localparam logic [11:0] R_CAR_BASE_HI0 = 12'h324;
  localparam logic [11:0] R_CAR_SIZE0 = 12'h328;
  localparam logic [11:0] R_CAR_CTRL0 = 12'h32C;
  localparam logic [11:0] R_LOCK_STATUS = 12'h340;
  localparam longint CAR_BASE = 40'h00_5000_0000;
  localparam int unsigned CAR_LOG2 = 12;
  localparam logic [15:0] LOCK_MASK = 16'h0001;
  localparam int unsigned OP_LIMIT = 20000;

  longint snoop_cyc;  // memory model cycle of the first CleanInvalid to L1 0 since the mark
  bit     watching;

  function new(gib_tb_env env_i);
    super.new(env_i, "track_car");
    snoop_cyc = -1;
    watching  = 1'b0;
  endfunction

  // Way lockdown and window 0, each write checked and mirrored in the lockdown model
  task car_setup();
    logic [31:0] rd;
    bit          refused;
    refused = env.model.lock.write_ways(LOCK_MASK, 1'b0);
    check(!refused, "the lockdown model refuses LOCK_WAYS = 1");
    reg_wr_chk(R_LOCK_WAYS, 32'(LOCK_MASK), 32'(LOCK_MASK));
    reg_wr_chk(R_CAR_BASE_LO0, 32'(CAR_BASE) & 32'hFFFF_F000, 32'(CAR_BASE) & 32'hFFFF_F000);
    reg_wr_chk(R_CAR_BASE_HI0, 32'((CAR_BASE >> 32) & 8'hFF), 32'((CAR_BASE >> 32) & 8'hFF));
    reg_wr_chk(R_CAR_SIZE0, 32'(CAR_LOG2), 32'(CAR_LOG2));
    wr_ok(R_CAR_CTRL0, 32'h1, "CAR_CTRL(0) enable");
    env.model.lock.window_on(0, CAR_BASE, CAR_LOG2);
    rd_exp(R_CAR_CTRL0, 32'h1, '1, "CAR_CTRL(0) after enabling");
    reg_rd(R_LOCK_STATUS, rd);
    check(rd[8], $sformatf("LOCK_STATUS %08h: CAR_ACTIVE 0 with window 0 on", rd));
  endtask

  // Records the memory model cycle of the first CleanInvalid L1 0 takes after ci0
  task watch_snoop(longint ci0);
    snoop_cyc = -1;
    watching  = 1'b1;
    while (watching) begin
      if (snoop_cyc < 0 && env.l1[0].n_snoop[1] != ci0) snoop_cyc = env.mem.cyc;
      env.cycles(1);
    end
  endtask

  virtual task run();
    string                                what;
    gib_ace_l1_op                         o;
    gib_dv_agents_pkg::gib_axi_txn        t;
    bit                                   ok;
    logic                          [63:0] w;
    longint                               b_cyc;
    int unsigned                          ci    [int unsigned];
    int unsigned                          rc    [int unsigned];
    what = "ReadShared of a cache-as-RAM window line";
    prefetch_off();
    setup();
    car_setup();
    env.mem.watch(CAR_BASE >> 6);
    env.mem.watch_fail = 1'b1;
    case_start();
    l1_op(0, gib_ace_l1_op::OP_LOAD, CAR_BASE, 8, '0, OP_LIMIT, o, ok);
    check(ok, $sformatf("%s: the L1's load not done within %0d cycles", what, OP_LIMIT));
    if (!ok) return;
    gib_dv_log::info(name, $sformatf("%s: L1 load returns %016h", what, o.data[63:0]));
    check(o.data[63:0] == 64'h0, $sformatf(
          "%s: L1 load returns %016h, a zero-filled window line reads 0", what, o.data[63:0]));
    expect_state(0, CAR_BASE, gib_ace_l1::L1_SC, {what, ": after the load"});
    // The DMA write must invalidate the L1's copy before it is performed (before its B)
    case_end("zero-filled ReadShared");
    case_start();
    w = rnd64();
    mark();
    fork
      watch_snoop(env.l1[0].n_snoop[1]);
    join_none
    dma_write8(CAR_BASE, w, {what, ": DMA write of 8 bytes"}, t);
    watching = 1'b0;
    env.cycles(2);
    b_cyc = t.t_done + (env.mem.cyc - env.masters[dma_port()].cyc);
    gib_dv_log::info(name, $sformatf(
                     "%s: DMA write BRESP %0d, B in cycle %0d; L1 0: %0d CleanInvalid %s %0d",
                     what,
                     t.bresp,
                     b_cyc,
                     snoops_since(
                         0, 1
                     ),
                     "(first in cycle)",
                     snoop_cyc
                     ));
    check(t.bresp == RESP_OKAY, $sformatf("%s: DMA write BRESP %0d", what, t.bresp));
    ci[0] = 1;
    expect_snoops(rc, ci, {what, ": DMA write of a window line the L1 holds SharedClean"});
    check(snoop_cyc >= 0 && snoop_cyc < b_cyc, $sformatf(
          "%s: no CleanInvalid reached L1 0 before the DMA write's B (cycle %0d; snoop cycle %0d)",
          what,
          b_cyc,
          snoop_cyc
          ));
    expect_state(0, CAR_BASE, gib_ace_l1::L1_I, {what, ": after the DMA write"});
    l1_op(0, gib_ace_l1_op::OP_LOAD, CAR_BASE, 8, '0, OP_LIMIT, o, ok);
    gib_dv_log::info(
        name, $sformatf(
        "%s: L1 load after the DMA write returns %016h (wrote %016h)", what, o.data[63:0], w));
    check(ok && o.data[63:0] == w, $sformatf(
          "%s: L1 load after the DMA write returns %016h (done %0d), the DMA wrote %016h",
          what,
          o.data[63:0],
          ok,
          w
          ));
    l1_op(0, gib_ace_l1_op::OP_LOAD, CAR_BASE + 8, 8, '0, OP_LIMIT, o, ok);
    check(ok && o.data[63:0] == 64'h0, $sformatf(
          "%s: L1 load of bytes 8 to 15 returns %016h (done %0d), expected zero",
          what,
          o.data[63:0],
          ok
          ));
    wait_all(OP_LIMIT, what);
    case_end("DMA write and reloads");
    case_start();
    env.mem.watch_fail = 1'b0;
    env.mem.unwatch_all();
    // Release keeping the lines: they become ordinary dirty lines, cleaned at the end
    wr_ok(R_CAR_CTRL0, 32'h0, "CAR_CTRL(0) release keeping the lines");
    env.model.car_release_keep(0);
    rd_exp(R_CAR_CTRL0, 32'h0, '1, "CAR_CTRL(0) after the release");
    finish(name);
    case_end("end of test (release, flush, clean, memory against the golden image)");
  endtask
endclass
