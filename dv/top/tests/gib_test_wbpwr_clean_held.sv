// gib_test_wbpwr_clean_held: a maintenance clean reaches a victim held by write-back batching
// (write-back batching chapter, Reset: software that needs its dirty data in memory cleans
// first; maintenance chapter, Coverage). +case=whole (whole-cache clean, default), whole_ci
// (whole-cache clean-invalidate), range or range_ci (the same by range over the held line).
//
// Function: prefetcher off; WB_CTRL = SR_EN | BATCH_EN, WB_HOLD = 0, WB_PARAM.LEVEL = V;
//   partition 0 allocates into way 0 only. A full-line write of line V (dirty in way 0, no
//   memory access); the memory model enters self-refresh; a full-line write of W in V's set
//   evicts V (held: WB_STATUS HOLD, HELD = 1, no memory write); W invalidated by range (WROTE
//   0; the model allows, then adopts memory's value of W), V still held. Then the case's
//   clean: DONE, and V's writeback complete (its B) when DONE is seen, the memory holding V's
//   bytes as the reference model has them, written once, one self-refresh exit, one drain,
//   WB_STATUS.HELD 0 (the writeback's cycles printed, waited for up to exit latency + 200
//   cycles). Ends with BATCH_EN cleared, a read-back (scoreboard), a whole-cache clean and
//   the memory image against the model.
// Latency, handshakes: memory read 40, write 20 cycles, full speed; self-refresh idle time 32
//   cycles, exit latency 100; a clean is polled for at most 600 MAINT_STATUS reads.
class gib_test_wbpwr_clean_held extends gib_test_wbatch_base;
  localparam int unsigned SR_IDLE = 32;
  localparam int unsigned SR_EXIT = 100;
  localparam int unsigned DRAIN_TIME = SR_EXIT + 200;
  localparam int unsigned SET_V = 11;
  localparam int unsigned TAG_V = 300;

  string mode;

  function new(gib_tb_env env_i);
    super.new(env_i, "wbpwr_clean_held");
    if (!$value$plusargs("case=%s", mode)) mode = "whole";
    name = {"wbpwr_clean_held_", mode};
  endfunction

  task wb_status(output logic [31:0] st);
    reg_rd(R_WB_STATUS, st);
  endtask

  virtual task run();
    longint              v;
    longint              w;
    logic        [511:0] v_exp;
    logic        [ 31:0] st;
    logic        [ 31:0] ws;
    longint              t0;
    longint              t_cmd;
    longint              t_done;
    int                  idx;
    int unsigned         x0;
    int unsigned         op;
    bit                  range_kind;
    bit                  in_mem_at_done;
    longint              drains;
    case (mode)
      "whole": begin
        op         = OP_CLEAN;
        range_kind = 1'b0;
      end
      "whole_ci": begin
        op         = OP_CLEAN_INVAL;
        range_kind = 1'b0;
      end
      "range": begin
        op         = OP_CLEAN;
        range_kind = 1'b1;
      end
      "range_ci": begin
        op         = OP_CLEAN_INVAL;
        range_kind = 1'b1;
      end
      default: begin
        gib_dv_log::error(name, {"unknown +case=", mode});
        return;
      end
    endcase
    if (env.mem_sr == null) begin
      gib_dv_log::error(name, "no self-refresh model in the environment");
      return;
    end
    prefetch_off();
    env.set_full_speed();
    env.mem.set_latency(40, 40, 20, 20);
    env.mem.interleave = 1'b0;
    mem_sr_on(SR_IDLE, SR_EXIT);
    start_sr_flag();
    set_part_mask(0, 16'h0001);
    wb_setup(SR_EN | BATCH_EN, nv, 16, 0, 0);
    v = la(0, SET_V, TAG_V);
    w = la(0, SET_V, TAG_V + 1);
    one(0, env.seq.line(1'b1, v, 8'h11), "full-line write of V");
    env.cycles(4);  // the model takes the write's B at a falling edge
    check(model_line(v, v_exp), "premise: the model has no exact value of V after its write");
    check(v_exp != mem_line(v), "premise: V's written data equals memory's (test data)");
    check(mon_wb.writes_since(0) == 0 && mon_wb.reads_since(0) == 0,
          "premise: the full-line write of V touched memory");
    wait_sr(20000, "V dirty");
    x0 = env.mem_sr.exits;
    t0 = env.mem.cyc;
    one(1 % env.np, env.seq.line(1'b1, w, 8'h12), "full-line write of W (evicts V)");
    env.cycles(50);
    wb_status(ws);
    gib_dv_log::info(name, $sformatf("after the eviction of V: WB_STATUS %08h", ws));
    check(ws[13:8] == 6'd1 && ws[2], $sformatf(
          "premise: WB_STATUS %08h after V's eviction, expected HOLD and one victim held", ws));
    // W discarded by a range invalidate, so the clean below has no dirty line of its own
    env.model.allow_memory(env.mem, w >> 6, w >> 6);
    maint_range(OP_INVAL, w, w, "range invalidate of W", st);
    check_status(st, 1'b0, "range invalidate of W");
    env.model.adopt_memory(env.mem, w >> 6, w >> 6);
    env.cycles(50);
    wb_status(ws);
    check(ws[13:8] == 6'd1 && mon_wb.first_write(v, t0) < 0 && exits_since(x0) == 0, $sformatf(
          "premise: V not held after the invalidate of W (WB_STATUS %08h, %0d exits)",
          ws,
          exits_since(
              x0
          )
          ));
    clear_wb_counters();
    // The clean: a bounded wait for DONE (a clean that waits for the held line never ends)
    max_polls = 600;
    t_cmd     = env.mem.cyc;
    if (range_kind) maint_range(op, v, v, $sformatf("range %s of V", op_name(op)), st);
    else maint_cmd(op, KIND_ALL, $sformatf("whole-cache %s", op_name(op)), st);
    if (!st[ST_DONE]) begin
      wb_status(ws);
      check(1'b0, $sformatf(
            "%s: no DONE with V held (WB_STATUS %08h, V written %0d times)",
            op_name(
                op
            ),
            ws,
            mem_writes(
                v
            )
            ));
      return;
    end
    t_done         = env.mem.cyc;
    in_mem_at_done = mon_wb.first_write(v, t0) >= 0;
    check(!st[ST_ERROR], $sformatf("%s: ERROR set (status %08h)", op_name(op), st));
    // A clean's completion is the point after which software may reset (write-back batching
    // chapter, Reset): the held line must be in memory when DONE is seen
    check(in_mem_at_done, $sformatf(
          "%s: DONE with the held victim V %010h not yet written to memory", op_name(op), v));
    wait_write(v, t0, DRAIN_TIME, idx);
    wb_status(ws);
    if (idx >= 0)
      gib_dv_log::info(name, $sformatf(
                       "FIGURE %s: DONE %0d cycles after the command, V's writeback AW %0d %s %0d",
                       op_name(
                           op
                       ),
                       t_done - t_cmd,
                       mon_wb.wr_aw[idx] - t_cmd,
                       "and B",
                       mon_wb.wr_b[idx] - t_cmd
                       ));
    gib_dv_log::info(name, $sformatf(
                     "%s: V in memory at DONE %0d, WB_STATUS %08h", op_name(op), in_mem_at_done, ws
                     ));
    check(idx >= 0, $sformatf(
          "%s: DONE, and the held victim V %010h not in memory %0d cycles later (WB_STATUS %08h)",
          op_name(
              op
          ),
          v,
          DRAIN_TIME,
          ws
          ));
    check(mem_line(v) == v_exp, $sformatf(
          "%s: memory line V %010h does not hold V's written data (the model's)", op_name(op), v));
    check(mem_writes(v) == 1, $sformatf("V written to memory %0d times, expected 1", mem_writes(v)
          ));
    check(ws[13:8] == 6'd0, $sformatf("%s: WB_STATUS %08h, a victim still held", op_name(op), ws));
    check(exits_since(x0) == 1, $sformatf(
          "%0d self-refresh exits for the drain (%s)", exits_since(x0), env.mem_sr.summary()));
    env.cycles(50);
    read_wb_counters();
    drains = wbc[WC_DRAIN_READ] + wbc[WC_DRAIN_LEVEL] + wbc[WC_DRAIN_HOLD] + wbc[WC_DRAIN_FORCED];
    gib_dv_log::info(name, $sformatf("counters after the clean:%s", wb_counters_str()));
    check(drains == 1, $sformatf("%0d drains counted for the clean, expected 1", drains));
    check(env.mem_sr.violations == 0, "the memory model saw a handshake violation");
    reg_wr_chk(R_WB_CTRL, 32'h0, 32'h0);
    final_clean_and_image(name);
  endtask

  function string op_name(int unsigned op);
    return (op == OP_CLEAN) ? "clean" : "clean-invalidate";
  endfunction
endclass
