// gib_test_dirty_base: base class of the top-level tests of the banks' dirty-line count
//   (Bank microarchitecture, Events, status and power; Way lockdown and cache-as-RAM chapter,
//   Maintenance and Q-channel; power controller specification, Quiesce sequence).
//
// Function: two locked ways; a filler region (one line of every set of every bank, ordinary
//   ways) and a window region of window 0 (one line of every set, locked ways);
//   MAINT_STATUS.BUSY, so that a test knows that a register write between a whole-cache
//   command's start and its wait (maintenance base: maint_start, maint_wait) landed while the
//   banks swept; waiting for a number of memory writes; the
//   lines still dirty, known from the memory writes counted since a point (a line that has not
//   been written back since its last store is dirty in the cache), whose banks the tests
//   expect to read PWR_STATUS.CLEAN 0 and every other bank 1 (lockdown base: no tag parity
//   error is injected, so the count is exact); a clean-first quiesce that must be accepted with
//   every line's data in memory at QACCEPTn low.
// Latency, handshakes: APB accesses one at a time; memory write responses slowed (WLAT cycles)
//   so that a whole-cache clean of a dirty cache lasts longer than a few APB accesses.
class gib_test_dirty_base extends gib_test_lock_base;
  localparam int unsigned WLAT_MIN = 300;
  localparam int unsigned WLAT_MAX = 400;

  logic   [15:0] lmask;
  longint        fbase;  // filler region: ordinary dirty lines
  longint        wbase;  // window 0 region: lines in the locked ways
  longint        lf                                                  [$];
  longint        lw                                                  [$];
  longint        lall                                                [$];

  function new(gib_tb_env env_i, string name_i);
    super.new(env_i, name_i);
    fbase = 40'h00_6000_0000;
    wbase = 40'h00_6800_0000;
  endfunction

  // Two locked ways, the line lists, slow write responses
  task setup();
    bit refused;
    env.set_full_speed();
    env.mem.set_latency(20, 40, WLAT_MIN, WLAT_MAX);
    prefetch_off();
    lmask = top_ways(2);
    lock_ways(lmask, "lock two ways", refused);
    check(!refused, "LOCK_WAYS write of two ways refused");
    region_lines(fbase, way_bytes, lf);
    region_lines(wbase, way_bytes, lw);
    lall = lf;
    foreach (lw[i]) lall.push_back(lw[i]);
  endtask

  // MAINT_STATUS.BUSY now
  task maint_busy(output bit busy);
    logic [31:0] rd;
    reg_rd(R_MAINT_STATUS, rd);
    busy = rd[ST_BUSY];
  endtask

  // Waits until n memory writes have been made since the count w0 (false on a time-out)
  task wait_progress(longint w0, longint n, int unsigned limit, string what, output bit ok);
    int unsigned k;
    k = 0;
    while (env.sb.mem_wr_bursts - w0 < n && k < limit) begin
      @(posedge env.ctrl.clk);
      k++;
    end
    ok = (env.sb.mem_wr_bursts - w0 >= n);
    check(
        ok, $sformatf(
        "%s: %0d memory writes after %0d cycles, %0d awaited", what, env.sb.mem_wr_bursts - w0, k, n
        ));
  endtask

  // Lines of q not written to memory since the counts c0 (taken after their last store)
  function void still_dirty(longint q[$], int unsigned c0[$], ref longint d[$]);
    d.delete();
    foreach (q[i]) if (mem_writes(q[i]) == c0[i]) d.push_back(q[i]);
  endfunction

  // Every line of q holds in memory the data the reference model expects; returns the count
  // of lines that do not (the first one reported)
  function int unsigned mem_mismatches(longint q[$], string what);
    int unsigned bad;
    bad = 0;
    foreach (q[i]) begin
      if (bad == 0) begin
        if (!check_mem_allowed(q[i], what)) bad++;
      end else if (mem_line(q[i]) != expected_line(q[i])) begin
        bad++;
      end
    end
    return bad;
  endfunction

  // The model's line (one allowed value a byte: the tests write every line whole, one at a time)
  function logic [511:0] expected_line(longint a);
    logic [511:0] v;
    if (!model_line(a, v)) v = '0;
    return v;
  endfunction

  // Clean-first quiesce with no window active: accepted, and at QACCEPTn low the memory holds
  // every line of q as the model expects (power controller specification, Quiesce sequence:
  // the dirty lines have been written to memory, their write responses received); then the
  // exit and the retention policy again
  task quiesce_clean_first(longint q[$], string what);
    bit          accepted;
    int unsigned bad;
    set_policy(1'b1);
    env.qch.request_quiesce(800000, accepted);
    check(accepted, $sformatf("%s: clean-first quiesce with no window active not accepted", what));
    if (accepted) begin
      bad = mem_mismatches(q, {what, ": memory at QACCEPTn low"});
      check(bad == 0, $sformatf(
            "%s: clean-first quiesce accepted with %0d of %0d lines not in memory",
            what,
            bad,
            q.size()
            ));
    end
    env.qch.exit_quiesce(5000);
    set_policy(1'b0);
  endtask
endclass
