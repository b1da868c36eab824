// gib_test_maint_race_merge: the race of a range clean-invalidate against a write merging
//   into a pending MSHR inside the range (Test plan, Races; Maintenance engine chapter,
//   Commands and their operations, Coverage, and Bank side, Line step, rule 2).
//
// Function: against a memory with a long read latency, each round reads a line X (its miss
//   holds an MSHR), sends a partial write to X from another port (it merges into the MSHR as
//   a secondary target) and starts a clean-invalidate of a range of nine lines around X over
//   APB; the write is sent at a swept offset from the command's start, so that it merges
//   before the line step reaches X or while the step waits for the MSHR. The other lines of
//   the range are dirty, clean or absent. After DONE (ERROR 0, WROTE 1): the write completed
//   into X first, so X is written to memory once with the read data under the write's bytes
//   (the reference model's value), and a later read of X misses; every dirty line of the
//   range is written once and every line of the range misses afterwards. The cover points of
//   gib_tb_maint_cov count both orders (a line step at T4 waiting for an MSHR that a write has
//   merged into; a write merging into the MSHR a held line step waits for); each must be
//   non-zero.
// Latency, handshakes: read latency 500 to 520 cycles, writes 10 to 20; ports at full speed.
class gib_test_maint_race_merge extends gib_test_maint_ops;
  localparam longint BASE = 40'h00_5100_0000;
  localparam int unsigned ROUNDS = 12;
  localparam int unsigned CMD_AT = 150;  // cycles from the read to the command's start

  function new(gib_tb_env env_i);
    super.new(env_i, "maint_race_merge");
  endfunction

  virtual task run();
    longint                               x;
    longint                               rq       [$];
    int unsigned                          w0       [$];
    int unsigned                          wr_at;
    int unsigned                          rport;
    int unsigned                          wport;
    logic                          [31:0] st;
    gib_dv_agents_pkg::gib_axi_txn        rd;
    gib_dv_agents_pkg::gib_axi_txn        wr;
    bit                                   cmd_done;
    longint                               a0;
    longint                               b0;
    rport = 0;
    wport = (env.np > 1) ? 1 : 0;
    env.set_full_speed();
    reg_wr_chk(R_PF_CTRL, 0, 0);
    for (int unsigned r = 0; r < ROUNDS; r++) begin
      x = BASE + 64 * 64 * longint'(r);
      rq.delete();
      for (int k = -4; k <= 4; k++) rq.push_back(x + 64 * longint'(k));
      // lines of the range: dirty (even offsets), clean (offset 1), absent (others)
      env.mem.set_latency(20, 20, 10, 20);
      foreach (rq[i]) begin
        if (rq[i] == x) continue;
        if (i % 2 == 0) one(wport, env.seq.line(1'b1, rq[i], 8'h3), "dirty line of the range");
        else if (i == 5) one(wport, env.seq.line(1'b0, rq[i], 8'h3), "clean line of the range");
      end
      mem_settle("setup");
      wr_counts(rq, w0);
      wr_ok(R_MAINT_FIRST_LO, rq[0][31:0], "range");
      wr_ok(R_MAINT_FIRST_HI, 32'(rq[0][39:32]), "range");
      wr_ok(R_MAINT_LAST_LO, rq[8][31:0], "range");
      wr_ok(R_MAINT_LAST_HI, 32'(rq[8][39:32]), "range");
      env.mem.set_latency(500, 520, 10, 20);
      wr_at = 20 + r * 30;
      cmd_done = 1'b0;
      rd = env.seq.line(1'b0, x, 8'h5);
      wr = env.seq.make(1'b1, x + 8 * longint'(r % 8), 0, 3, gib_dv_agents_pkg::gib_axi_txn::INCR,
                        8'h6);
      a0 = gib_tb_maint_obs::cov_merge_then_step;
      b0 = gib_tb_maint_obs::cov_step_then_merge;
      env.masters[rport].issue(rd);
      fork
        begin
          env.cycles(CMD_AT);
          maint_cmd(OP_CLEAN_INVAL, KIND_RANGE, $sformatf("round %0d clean-invalidate", r), st);
          cmd_done = 1'b1;
        end
        begin
          env.cycles(wr_at);
          env.masters[wport].issue(wr);
        end
      join
      check_status(st, 1'b1, $sformatf("round %0d: clean-invalidate of the range", r));
      env.wait_idle(20000, "race round");
      env.mem.set_latency(20, 20, 10, 20);
      mem_settle("race round");
      gib_dv_log::info(name, $sformatf(
                       "round %0d: write %0d cycles after the read, command at %0d: %s %0d, %s %0d",
                       r,
                       wr_at,
                       CMD_AT,
                       "merge before the step",
                       gib_tb_maint_obs::cov_merge_then_step - a0,
                       "merge while the step waits",
                       gib_tb_maint_obs::cov_step_then_merge - b0
                       ));
      foreach (rq[i]) begin
        if (rq[i] == x || i % 2 == 0) begin
          check(mem_writes(rq[i]) == w0[i] + 1, $sformatf(
                "round %0d: line %010h written %0d times by the clean-invalidate, expected 1",
                r,
                rq[i],
                mem_writes(
                    rq[i]
                ) - w0[i]
                ));
          check_mem_line(rq[i], $sformatf("round %0d", r));
        end else
          check(mem_writes(rq[i]) == w0[i], $sformatf(
                "round %0d: clean line %010h written by the clean-invalidate", r, rq[i]));
      end
      foreach (rq[i]) dread_expect(rq[i], 1'b1, $sformatf("round %0d: read after", r));
    end
    gib_dv_log::info(name, $sformatf(
                     "cover: write merged before the line step %0d, while it waited %0d",
                     gib_tb_maint_obs::cov_merge_then_step,
                     gib_tb_maint_obs::cov_step_then_merge
                     ));
    check(gib_tb_maint_obs::cov_merge_then_step > 0,
          "race not reached: no line step met an MSHR holding a merged write");
    check(gib_tb_maint_obs::cov_step_then_merge > 0,
          "race not reached: no write merged into an MSHR a line step waited for");
    env.readback(name);
  endtask
endclass
