// gib_test_maint_way_noen: allocation when no way that is on is enabled (Maintenance engine
//   chapter, Way power: Ways, enables and partitions).
//
// Function: the allocatable ways are the ways on, enabled and not being shut down; when that
//   set is empty, because software cleared every WAY_ENABLE bit of the ways that are on, a
//   miss falls back to the ways on and not being shut down, so that it always finds a way.
//   With one way shut down (so the fallback excludes it) and WAY_ENABLE then cleared to 0
//   (every way stays powered: none is both off and disabled except the shut one), read misses
//   and write misses of fresh lines on every port must complete within a bound, install in a
//   way that is on (probe) and return the written data (scoreboard); WAY_ENABLE is then
//   restored and a read-back checks every line.
// Latency, handshakes: memory latency 20 cycles; each access given 20,000 cycles.
class gib_test_maint_way_noen extends gib_test_maint_ops;
  localparam longint BASE = 40'h00_5c00_0000;

  function new(gib_tb_env env_i);
    super.new(env_i, "maint_way_noen");
  endfunction

  virtual task run();
    logic                          [31:0] st;
    longint                               a;
    int unsigned                          sw;
    gib_dv_agents_pkg::gib_axi_txn        t;
    sw = env.cfg.num_ways - 1;
    env.set_full_speed();
    env.mem.set_latency(20, 20, 10, 20);
    way_cmd(KIND_WAY_SHUT, sw, "shutdown of the last way", st);
    check_status(st, 1'b0, "shutdown of the last way");
    set_way_enable(16'h0);
    check_way_power(16'h0, 16'h1 << sw, "every way disabled");
    for (int unsigned i = 0; i < 4 * env.cfg.num_banks; i++) begin
      a = BASE + 64 * longint'(i);
      t = env.seq.line(i % 2 == 1, a, 8'(i % 16));
      env.masters[i%env.np].issue(t);
      env.masters[i%env.np].wait_idle(20000, ok_flag);
      check(ok_flag, $sformatf(
            "%s miss of line %010h with every way disabled did not complete in 20000 cycles",
            (i % 2 == 1) ? "write" : "read",
            a
            ));
      if (!ok_flag) break;
      check(gib_tb_maint_obs::inst_way.exists(a >> 6) && gib_tb_maint_obs::inst_way[a>>6] != sw,
            $sformatf("line %010h not installed in a way that is on", a));
    end
    if (!ok_flag) begin
      gib_dv_log::info(name, "the miss never allocated: the test ends without its read-back");
      return;
    end
    set_way_enable(all_ways());
    way_cmd(KIND_WAY_UP, sw, "power-up of the last way", st);
    check_status(st, 1'b0, "power-up of the last way");
    check_no_violation(name);
    env.readback(name);
  endtask
endclass
