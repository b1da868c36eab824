// gib_test_perf_hit_latency_gated: read hit latency from a clock-gated bank (target at most 10
// cycles: requirements, read hit latency and Power timing; gating costs no hit latency).
//
// Function: the read hit latency test (gib_test_perf_hit_latency: every port and bank, a line
//   filled, the cache idle, one line read measured from its AR handshake to its first R beat,
//   no memory read) with clock gating enabled and applied over APB (CG_CTRL.CG_ENABLE 1,
//   CG_IDLE_CYCLES 8, CFG_APPLY) and, before each measured AR, the target bank's clock stopped:
//   the probe gib_tb_pwr_probe of the bank's clock input (its gated clock) must show no edge
//   for at least QUIET cycles. The early wake of the port must open the gate in time (power
//   controller specification, Early wake and the latency budget). Prints every figure and the
//   worst; fails above the target or when a bank's gate never closed.
// Latency, handshakes: as gib_test_perf_hit_latency.
class gib_test_perf_hit_latency_gated extends gib_test_perf_hit_latency;
  localparam logic [11:0] R_CFG_APPLY = 12'h040;
  localparam logic [11:0] R_CG_CTRL = 12'h054;
  localparam logic [31:0] CG_ON_8 = 32'h0000_0801;
  localparam int unsigned QUIET = 20;

  int unsigned gated_rounds;

  function new(gib_tb_env env_i);
    super.new(env_i, "perf_hit_latency_gated");
    gated_rounds = 0;
  endfunction

  virtual task before_hit(int unsigned b, longint a);
    int unsigned k;
    k = 0;
    @(negedge env.ctrl.clk);
    #(500ps);
    while (gib_tb_pwr_obs::quiet_cycles(
        b
    ) < QUIET && k < 2000) begin
      @(negedge env.ctrl.clk);
      #(500ps);
      k++;
    end
    check(gib_tb_pwr_obs::quiet_cycles(b) >= QUIET, $sformatf(
          "bank %0d clock not stopped before the measured AR of line %010h", b, a));
    if (gib_tb_pwr_obs::quiet_cycles(b) >= QUIET) gated_rounds++;
    gib_dv_log::info(name, $sformatf(
                     "bank %0d gated: no clock edge for %0d cycles before the AR",
                     b,
                     gib_tb_pwr_obs::quiet_cycles(
                         b
                     )
                     ));
  endtask

  virtual task run();
    logic [31:0] rd;
    bit          err;
    env.apb.write(R_CG_CTRL, CG_ON_8, err);
    check(!err, "APB write of CG_CTRL answered PSLVERR");
    env.apb.read(R_CG_CTRL, rd, err);
    check(!err && rd == CG_ON_8, $sformatf("CG_CTRL reads %08h, written %08h", rd, CG_ON_8));
    env.apb.write(R_CFG_APPLY, 32'h1, err);
    check(!err, "APB write of CFG_APPLY answered PSLVERR");
    super.run();
    check(gated_rounds == env.np * env.cfg.num_banks, $sformatf(
          "%0d of %0d reads measured from a gated bank", gated_rounds, env.np * env.cfg.num_banks));
  endtask
endclass
