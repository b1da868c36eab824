// gib_test_base: base class of the top-level tests (selected by +test=NAME).
//
// Function: holds the environment; functions shared by tests: check(), one burst on one port
//   waited to completion, random legal bursts over the test's address windows (a shared hot
//   page, a private window per port, and lines crowding two sets of every bank so that
//   evictions happen), and the conflict-line list. A test overrides run(); the testbench top
//   prints the verdict from the log after run() returns.
// Latency, handshakes: none.
class gib_test_base;
  gib_tb_env   env;
  string       name;
  longint      conflict_lines[$];  // byte addresses
  longint      hot_base;
  longint      priv_base;
  int unsigned wr_pct;
  bit          ok_flag;

  function new(gib_tb_env env_i, string name_i);
    env       = env_i;
    name      = name_i;
    hot_base  = 40'h00_0010_0000;
    priv_base = 40'h00_0100_0000;
    wr_pct    = 40;
  endfunction

  virtual task run();
    gib_dv_log::error(name, "test has no body");
  endtask

  function void check(bit cond, string msg);
    if (!cond) gib_dv_log::error(name, msg);
  endfunction

  // Prefetcher off (register map: PF_CTRL.PF_ENABLE, reset 1, live), for a test whose checks
  // count every memory read as a demand read
  task prefetch_off();
    logic [31:0] rdata;
    bit          slverr;
    env.apb.write(12'h048, 32'h0, slverr);
    check(!slverr, "APB write of PF_CTRL answered PSLVERR");
    env.apb.read(12'h048, rdata, slverr);
    check(!slverr && rdata[0] == 1'b0, $sformatf("PF_CTRL reads %08h after clearing", rdata));
  endtask

  // One burst on port p, waited to completion
  task one(int unsigned p, gib_dv_agents_pkg::gib_axi_txn t, string what);
    env.masters[p].issue(t);
    env.masters[p].wait_idle(50000, ok_flag);
    if (!ok_flag) gib_dv_log::error(name, {what, ": no response within 50000 cycles"});
  endtask

  function int unsigned mem_reads(longint a);
    return env.mem.rd_count(a >> 6);
  endfunction

  function int unsigned mem_writes(longint a);
    return env.mem.wr_count(a >> 6);
  endfunction

  // Lines crowding two sets of every bank: ways + extra lines per set
  function void build_conflict_lines(int unsigned extra);
    conflict_lines.delete();
    for (int unsigned b = 0; b < env.cfg.num_banks; b++)
    for (int unsigned s = 3; s < 5; s++)
    for (int unsigned t = 1; t <= env.cfg.num_ways + extra; t++)
    conflict_lines.push_back(env.line_addr(b, s, 64 + t));
  endfunction

  // A random legal burst for port p over the windows above (a private window of priv_bytes)
  function gib_dv_agents_pkg::gib_axi_txn rand_txn(int unsigned p, bit allow_write,
                                                   longint priv_bytes = 32768);
    bit          wr;
    int unsigned k;
    longint      lo;
    longint      span;
    wr = allow_write && (($urandom % 100) < wr_pct);
    k  = $urandom % 100;
    if (k < 35) begin
      lo   = hot_base;
      span = 4096;
    end else if (k < 65 || conflict_lines.size() == 0) begin
      lo   = priv_base + longint'(p) * 40'h10_0000;
      span = priv_bytes;
    end else begin
      lo   = conflict_lines[$urandom%conflict_lines.size()];
      span = 64;
    end
    return env.seq.rand_burst(wr, lo, span);
  endfunction

  // Random delays and backpressure on every port and on memory
  function void set_random_timing();
    foreach (env.masters[p]) begin
      env.masters[p].ar_delay_max = 4;
      env.masters[p].aw_delay_max = 4;
      env.masters[p].w_delay_max  = 2;
      env.masters[p].rready_pct   = 75;
      env.masters[p].bready_pct   = 75;
    end
    env.mem.arready_pct = 80;
    env.mem.awready_pct = 80;
    env.mem.wready_pct  = 85;
    env.mem.interleave  = 1'b1;
    env.mem.set_latency(20, 200, 10, 80);
  endfunction

  // n random bursts per port issued at once; waits for them all
  task random_traffic(int unsigned n, bit allow_write, string what);
    for (int unsigned i = 0; i < n; i++)
      foreach (env.masters[p]) env.masters[p].issue(rand_txn(p, allow_write));
    env.wait_idle(400000 + 400 * n, what);
  endtask
endclass
