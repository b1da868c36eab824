// gib_test_maint_whole: whole-cache clean, clean-invalidate and invalidate under traffic, and
//   the whole-cache sweep's throughput (Maintenance engine chapter, Commands and their
//   operations, Throughput).
//
// Function: directed lines in way D (reserved as in gib_test_maint_ops) of every bank, first,
//   middle and last sets. (a) Under read and write traffic: the lines made dirty, a whole-cache
//   clean (ERROR 0, WROTE 1) writes each once with its last data and a later read hits; dirty
//   again, a clean-invalidate writes each once more and a later read misses. (b) Under read
//   traffic: the lines made dirty, a whole-cache invalidate (WROTE 0) discards every dirty
//   line, so the model lets every line also hold memory's value during it and adopts memory's
//   image after it; the lines are not written and a later read misses with memory's older
//   data. (c) No traffic, full speed: a whole-cache clean of a clean cache, and of DL dirty
//   lines spread evenly over every set (4 a set main, 3 smallest). The probes measure the
//   cycles from the command taken to done, per bank from the operation taken to done (sets a
//   cycle per bank) and the bytes written to memory per cycle up to the last W beat against
//   the W peak. Checked against the chapter: clean cache, each bank within sets_per_bank + 8
//   cycles; dirty cache, the last W beat within max(sets_per_bank, DL x cfg_mem_beats) + 20
//   cycles of the command (W bound plus the first writeback's latency), each line written once.
// Latency, handshakes: random timing in (a), (b); full speed, write responses 10 cycles after
//   the last W beat (within the chapter's condition for the master bound), prefetch off, in (c).
class gib_test_maint_whole extends gib_test_maint_ops;
  localparam longint DIRTY_BASE = 40'h00_6000_0000;
  localparam int unsigned WB_ALLOWANCE = 20;

  longint w_first;
  longint w_last;
  longint w_bytes0;
  bit     w_mon;

  function new(gib_tb_env env_i);
    super.new(env_i, "maint_whole");
  endfunction

  // Records the cycles (probe time base) of the first and last memory W beat after start
  task w_monitor();
    longint n;
    w_first = -1;
    w_last  = -1;
    n       = env.mem.wr_bytes;
    w_mon   = 1'b1;
    fork
      begin
        while (w_mon) begin
          @(posedge env.ctrl.clk);
          if (env.mem.wr_bytes != n) begin
            if (w_first < 0) w_first = gib_tb_maint_obs::cyc;
            w_last = gib_tb_maint_obs::cyc;
            n      = env.mem.wr_bytes;
          end
        end
      end
    join_none
  endtask

  task lines_dirty(longint q[$], string what);
    foreach (q[i]) dwrite(q[i], what);
  endtask

  virtual task run();
    int unsigned         nb;
    int unsigned         sets;
    int unsigned         dw;
    int unsigned         per_set;
    int unsigned         dl;
    int unsigned         beats;
    longint              dq      [$];
    longint              bulk    [$];
    int unsigned         w0      [$];
    logic        [511:0] old     [$];
    logic        [511:0] d;
    logic        [ 31:0] st;
    bit                  missed;
    longint              c_cmd;
    longint              c_eng;
    longint              c_bank;
    longint              c_worst;
    longint              c_w;
    longint              bytes;
    longint              bound;
    real                 rate;
    real                 peak;
    nb    = env.cfg.num_banks;
    sets  = env.cfg.sets_per_bank;
    dw    = env.cfg.num_ways - 1;
    beats = 64 / env.mem_bytes;
    set_random_timing();
    env.mem.set_latency(20, 120, 10, 60);
    build_conflict_lines(2);
    set_part_mask(TPART, all_ways() & ~(16'h1 << dw));
    set_part_mask(DPART, 16'h1 << dw);
    foreach (env.masters[p]) if (p == dport) env.masters[p].bready_pct = 100;
    for (int unsigned b = 0; b < nb; b++) begin
      dq.push_back(dline(b, 0, b));
      dq.push_back(dline(b, sets / 2 + b, nb + b));
      dq.push_back(dline(b, sets - 1, 2 * nb + b));
    end
    // ---- (a) clean and clean-invalidate under read and write traffic
    start_traffic(1'b1);
    env.cycles(500);
    lines_dirty(dq, "directed write");
    foreach (dq[i]) check_install(dq[i], dw, "directed write");
    wr_counts(dq, w0);
    maint_cmd(OP_CLEAN, KIND_ALL, "whole-cache clean under traffic", st);
    check_status(st, 1'b1, "whole-cache clean under traffic");
    foreach (dq[i]) begin
      wait_writes(dq[i], w0[i] + 1, "whole-cache clean");
      check_mem_line(dq[i], "whole-cache clean");
      dread_expect(dq[i], 1'b0, "read after the whole-cache clean");
    end
    lines_dirty(dq, "directed second write");
    maint_cmd(OP_CLEAN_INVAL, KIND_ALL, "whole-cache clean-invalidate under traffic", st);
    check_status(st, 1'b1, "whole-cache clean-invalidate under traffic");
    foreach (dq[i]) begin
      wait_writes(dq[i], w0[i] + 2, "whole-cache clean-invalidate");
      check_mem_line(dq[i], "whole-cache clean-invalidate");
      dread_expect(dq[i], 1'b1, "read after the whole-cache clean-invalidate");
    end
    stop_traffic("read and write traffic");
    // ---- (b) invalidate under read traffic
    lines_dirty(dq, "directed third write");
    env.wait_idle(100000, "directed writes");
    mem_settle("before the whole-cache invalidate");
    wr_counts(dq, w0);
    old.delete();
    foreach (dq[i]) old.push_back(mem_line(dq[i]));
    env.model.allow_memory(env.mem, 0, 64'h3_FFFF_FFFF);
    start_traffic(1'b0);
    env.cycles(300);
    maint_cmd(OP_INVAL, KIND_ALL, "whole-cache invalidate under read traffic", st);
    check_status(st, 1'b0, "whole-cache invalidate");
    env.cycles(300);
    stop_traffic("read traffic");
    mem_settle("whole-cache invalidate");
    env.model.adopt_memory(env.mem, 0, 64'h3_FFFF_FFFF);
    foreach (dq[i]) begin
      check(mem_writes(dq[i]) == w0[i], $sformatf(
            "whole-cache invalidate: line %010h written to memory", dq[i]));
      dread(dq[i], "read after the whole-cache invalidate", d, missed);
      check(missed, $sformatf("whole-cache invalidate: read of line %010h hit", dq[i]));
      check(d == old[i], $sformatf(
            "whole-cache invalidate: line %010h: dirty data not discarded", dq[i]));
    end
    // ---- (c) throughput, no traffic
    env.set_full_speed();
    env.mem.set_latency(20, 20, 10, 10);
    reg_wr_chk(R_PF_CTRL, 0, 0);
    set_part_mask(TPART, all_ways());
    maint_cmd(OP_CLEAN, KIND_ALL, "whole-cache clean before the measurement", st);
    mem_settle("clean before the measurement");
    c_cmd = gib_tb_maint_obs::cmds;
    maint_cmd(OP_CLEAN, KIND_ALL, "whole-cache clean of a clean cache", st);
    check_status(st, 1'b0, "whole-cache clean of a clean cache");
    check(gib_tb_maint_obs::cmds == c_cmd + 1, "engine probe: command not seen");
    c_eng   = gib_tb_maint_obs::done_cyc - gib_tb_maint_obs::cmd_cyc;
    c_worst = 0;
    for (int unsigned b = 0; b < nb; b++) begin
      c_bank = gib_tb_maint_obs::op_done_cyc[b] - gib_tb_maint_obs::op_cyc[b];
      if (c_bank > c_worst) c_worst = c_bank;
      gib_dv_log::info(name, $sformatf(
                       "clean cache: bank %0d sweep %0d cycles for %0d sets: %0.3f sets/cycle",
                       b,
                       c_bank,
                       sets,
                       real'(sets) / real'(c_bank)
                       ));
    end
    gib_dv_log::info(name, $sformatf(
                     "FIGURE whole-cache clean of a clean cache: %0d cycles command to done, %s",
                     c_eng,
                     $sformatf(
                         "slowest bank %0d cycles for %0d sets (%0.3f sets/cycle/bank; limit %0d)",
                         c_worst,
                         sets,
                         real'(sets) / real'(c_worst),
                         sets + 8
                     )
                     ));
    check(c_worst <= sets + 8, $sformatf(
          "clean cache: a bank took %0d cycles to sweep %0d sets, more than %0d",
          c_worst,
          sets,
          sets + 8
          ));
    // dirty cache: per_set dirty lines in every set of every bank
    per_set = (env.cfg.num_ways >= 8) ? 4 : 3;
    dl      = per_set * sets * nb;
    for (int unsigned i = 0; i < dl; i++) bulk.push_back(DIRTY_BASE + 64 * longint'(i));
    for (int unsigned i = 0; i < dl; i++)
      env.masters[i%env.np].issue(env.seq.line(1'b1, bulk[i], 8'(i % 16)));
    env.wait_idle(400000, "dirty-cache writes");
    mem_settle("dirty-cache writes");
    wr_counts(bulk, w0);
    foreach (bulk[i])
      check(w0[i] == 0, $sformatf("line %010h written back before the clean", bulk[i]));
    bytes = env.mem.wr_bytes;
    w_monitor();
    maint_cmd(OP_CLEAN, KIND_ALL, "whole-cache clean of a dirty cache", st);
    check_status(st, 1'b1, "whole-cache clean of a dirty cache");
    mem_settle("whole-cache clean of a dirty cache");
    w_mon = 1'b0;
    bytes = env.mem.wr_bytes - bytes;
    c_eng = gib_tb_maint_obs::done_cyc - gib_tb_maint_obs::cmd_cyc;
    c_w   = w_last - gib_tb_maint_obs::cmd_cyc + 1;
    bound = ((sets > dl * beats) ? sets : dl * beats) + WB_ALLOWANCE;
    rate  = real'(bytes) / real'(c_w);
    peak  = real'(env.mem_bytes);
    gib_dv_log::info(name, $sformatf(
                     "FIGURE whole-cache clean of %0d dirty lines: %0d cycles command to done, %s",
                     dl,
                     c_eng,
                     $sformatf(
                         "%0d to the last W beat (limit %0d), %0d bytes: %0.2f bytes/cycle, %s",
                         c_w,
                         bound,
                         bytes,
                         rate,
                         $sformatf(
                             "W peak %0.0f (%0.3f of peak), W beats from cycle %0d to %0d",
                             peak,
                             rate / peak,
                             w_first - gib_tb_maint_obs::cmd_cyc,
                             w_last - gib_tb_maint_obs::cmd_cyc
                         )
                     )
                     ));
    check(bytes == 64 * dl, $sformatf(
          "dirty-cache clean wrote %0d bytes, expected %0d (%0d lines)", bytes, 64 * dl, dl));
    check(c_w <= bound, $sformatf(
          "dirty-cache clean: last W beat %0d cycles after the command, more than %0d", c_w, bound
          ));
    foreach (bulk[i]) begin
      if (mem_writes(bulk[i]) != 1) begin
        check(1'b0, $sformatf(
              "dirty-cache clean: line %010h written %0d times", bulk[i], mem_writes(bulk[i])));
        break;
      end
    end
    for (int unsigned i = 0; i < dl; i += 37) check_mem_line(bulk[i], "dirty-cache clean");
    env.readback(name);
  endtask
endclass
