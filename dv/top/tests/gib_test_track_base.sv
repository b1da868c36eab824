// gib_test_track_base: base class of the tracking read tests (Snoop filter and coherent ports
//   chapter: Directory, Decisions at T3; Errors chapter, Error table; Way lockdown and
//   cache-as-RAM chapter).
//
// Function: adds to the L1 model test base an L1 operation waited for with a cycle limit, a
//   dirty line put into the victim buffer with its writeback's write response held back by the
//   memory model (by an eviction: line reads of other lines of its bank and set; or by a
//   maintenance clean-invalidate of the line by address range), DMA writes of a few bytes with
//   the burst returned (response and cycle of the B), and the bytes of a line.
// Latency, handshakes: APB accesses one at a time; every helper waits for its operations.
//   The write response is held by the memory model's write latency (hold_cycles from the last
//   W beat of the writeback, HOLD_CYCLES unless +hold_cycles=N for diagnosis), restored as soon
//   as that writeback's W beats are in. Diagnosis only: +wait_b=1 waits for that B before the
//   tracking read, so that the read takes the plain miss path.
class gib_test_track_base extends gib_test_snoop_l1base;
  localparam logic [11:0] R_MAINT_FIRST_LO = 12'h088;
  localparam logic [11:0] R_MAINT_FIRST_HI = 12'h08C;
  localparam logic [11:0] R_MAINT_LAST_LO = 12'h090;
  localparam logic [11:0] R_MAINT_LAST_HI = 12'h094;
  localparam int unsigned MAINT_OP_CLEAN_INVAL = 2;
  localparam int unsigned MAINT_KIND_RANGE = 0;
  localparam int unsigned HOLD_CYCLES = 3000;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  // Memory latencies outside the hold (the memory model's defaults)
  localparam int unsigned RD_LAT_MIN = 20;
  localparam int unsigned RD_LAT_MAX = 60;
  localparam int unsigned WR_LAT_MIN = 10;
  localparam int unsigned WR_LAT_MAX = 40;

  int unsigned hold_cycles;
  bit          wait_b;  // diagnosis (+wait_b=1): the tracking read waits for the held B itself

  function new(gib_tb_env env_i, string name_i);
    super.new(env_i, name_i);
    if (!$value$plusargs("hold_cycles=%d", hold_cycles)) hold_cycles = HOLD_CYCLES;
    if (!$value$plusargs("wait_b=%d", wait_b)) wait_b = 1'b0;
  endfunction

  function logic [63:0] rnd64();
    return {$urandom, $urandom};
  endfunction

  // Bytes [off, off + 8) of a line
  function logic [63:0] bytes8(logic [511:0] v, int unsigned off);
    return v[8*off+:64];
  endfunction

  // Queues an operation on L1 p and waits at most n cycles for it; ok is 0 if it is not done
  task l1_op(int unsigned p, gib_ace_l1_op::op_e k, longint a, int unsigned nb, logic [63:0] d,
             int unsigned n, output gib_ace_l1_op o, output bit ok);
    o = env.l1[p].queue_op(k, a, nb, 512'(d));
    for (int unsigned i = 0; i < n && !o.done; i++) env.cycles(1);
    ok = o.done;
  endtask

  // The memory model's writeback of line a whose B is still pending (W beats in), or null
  function gib_dv_agents_pkg::gib_axi_txn pending_wb(longint a);
    foreach (env.mem.b_pend[i]) begin
      if ((longint'(env.mem.b_pend[i].addr) >> 6) == (a >> 6)) return env.mem.b_pend[i];
    end
    return null;
  endfunction

  // Waits (at most n cycles) for the writeback of line a to have all its W beats in memory;
  // then restores the memory's write latency. wb: the writeback (null if none came)
  task wait_held_wb(longint a, int unsigned n, output gib_dv_agents_pkg::gib_axi_txn wb);
    wb = null;
    for (int unsigned i = 0; i < n && wb == null; i++) begin
      wb = pending_wb(a);
      if (wb == null) env.cycles(1);
    end
    env.mem.set_latency(RD_LAT_MIN, RD_LAT_MAX, WR_LAT_MIN, WR_LAT_MAX);
    if (wait_b && wb != null) begin
      while (wb.t_done < 0) env.cycles(1);
      env.cycles(20);
      gib_dv_log::info(name, $sformatf("diagnosis: B of %010h given before the tracking read", a));
    end
  endtask

  // Line a (dirty in the cache, in bank b and set s) is evicted by line reads of other lines of
  // its set from the DMA port, one at a time, until memory sees its writeback, whose B the
  // memory then holds back for hold_cycles
  task evict_held(longint a, int unsigned b, int unsigned s, longint tag0, string what,
                  output gib_dv_agents_pkg::gib_axi_txn wb);
    logic        [511:0] d;
    logic        [  1:0] r  [8];
    int unsigned         k;
    int unsigned         w0;
    w0 = mem_writes(a);
    env.mem.set_latency(RD_LAT_MIN, RD_LAT_MAX, hold_cycles, hold_cycles);
    k = 0;
    while (mem_writes(
        a
    ) == w0 && k < 2 * env.cfg.num_ways + 4) begin
      dma_read(la(b, s, tag0 + k), d, r, {what, ": conflict read"});
      k++;
    end
    check(mem_writes(a) > w0, $sformatf(
          "%s: %0d reads of other lines of its set wrote line %010h back %0d times",
          what,
          k,
          a,
          mem_writes(
              a
          ) - w0
          ));
    wait_held_wb(a, 2000, wb);
    check(wb != null, $sformatf("%s: no writeback of %010h waiting for its B", what, a));
    gib_dv_log::info(name, $sformatf(
                     "%s: line %010h evicted after %0d conflict reads; B held for %0d cycles",
                     what,
                     a,
                     k,
                     HOLD_CYCLES
                     ));
  endtask

  // The maintenance address range set to the one line a (MAINT_FIRST and MAINT_LAST), and the
  // status bits cleared
  task maint_range_line(longint a, string what);
    wr_ok(R_MAINT_FIRST_LO, a[31:0] & 32'hFFFF_FFC0, what);
    wr_ok(R_MAINT_FIRST_HI, 32'(a[39:32]), what);
    wr_ok(R_MAINT_LAST_LO, a[31:0] & 32'hFFFF_FFC0, what);
    wr_ok(R_MAINT_LAST_HI, 32'(a[39:32]), what);
    wr_ok(R_MAINT_STATUS, 32'hE, {what, ": status W1C"});
  endtask

  // Maintenance clean-invalidate of line a by address range, polled until DONE; the memory
  // holds back the B of its writeback for hold_cycles
  task clean_inval_held(longint a, string what, output gib_dv_agents_pkg::gib_axi_txn wb);
    logic [31:0] rd;
    bit          err;
    env.mem.set_latency(RD_LAT_MIN, RD_LAT_MAX, hold_cycles, hold_cycles);
    maint_range_line(a, what);
    xfer(1'b1, R_MAINT_CMD, 32'h8000_0000 | 32'(MAINT_KIND_RANGE << 4) | 32'(MAINT_OP_CLEAN_INVAL),
         4'hf, rd, err);
    check(!err, $sformatf("%s: MAINT_CMD answered PSLVERR", what));
    // The clean reports DONE only after its writebacks' write responses (maintenance chapter),
    // so the line is in the victim buffer, its B held, while the command still runs
    wait_held_wb(a, 2000, wb);
    check(wb != null, $sformatf("%s: no writeback of %010h waiting for its B", what, a));
    xfer(1'b0, R_MAINT_STATUS, '0, 4'h0, rd, err);
    check(!rd[1], $sformatf("%s: clean-invalidate DONE (status %08h) with its B held", what, rd));
    gib_dv_log::info(name, $sformatf(
                     "%s: clean-invalidate of %010h running (status %08h); B held for %0d cycles",
                     what,
                     a,
                     rd,
                     HOLD_CYCLES
                     ));
  endtask

  // The running maintenance command reports DONE within n status reads
  task maint_done_wait(int unsigned n_max, string what);
    logic        [31:0] rd;
    bit                 err;
    int unsigned        n;
    n = 0;
    do begin
      xfer(1'b0, R_MAINT_STATUS, '0, 4'h0, rd, err);
      n++;
    end while (!rd[1] && n < n_max);
    check(rd[1], $sformatf("%s: maintenance not DONE after %0d status reads", what, n));
  endtask

  // A single-line write of the DMA port of bytes [a, a + 8) (a 8-byte aligned) with value v;
  // the burst (BRESP, B cycle) is returned
  task dma_write8(longint a, logic [63:0] v, string what, output gib_dv_agents_pkg::gib_axi_txn t);
    logic        [511:0] d;
    logic        [ 63:0] be;
    int unsigned         off;
    int unsigned         bw;
    off = int'(a % 64);
    d   = 512'(v) << (8 * off);
    be  = 64'hFF << off;
    bw  = env.cfg.port_data_w / 8;
    t   = env.seq.line(1'b1, a & ~longint'(63), 8'h5C);
    for (int unsigned i = 0; i < t.beats(); i++) begin
      t.wdata[i] = '0;
      t.wstrb[i] = '0;
      for (int unsigned j = 0; j < bw; j++) begin
        t.wdata[i][8*j+:8] = d[8*(i*bw+j)+:8];
        t.wstrb[i][j]      = be[i*bw+j];
      end
    end
    one(dma_port(), t, what);
  endtask
endclass
