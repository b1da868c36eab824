// tb_gib_bank: unit testbench of gib_bank (one cache bank, BANK_INDEX 0).
//
// Function: the bank between a credited crossbar stand-in, a response sink with random ready, and
//   a memory stand-in with its own image and fill error injection, with the reference memory
//   image of gib_bank_tb_ref and the bound checkers of the bank and its cells. The test is
//   chosen by +test=NAME, the seed by +seed=N (default 1), the configuration by CONFIG. Ends with
//   TEST PASSED or TEST FAILED: <first failure>; a cycle watchdog (+max_cycles=N) ends a hung
//   test.
// Latency, handshakes: see the classes of gib_bank_tb_pkg.
module tb_gib_bank #(
    parameter string CONFIG = "datacenter_nvme"
);
  import gib_bank_tb_pkg::*;

  localparam gib_pkg::cfg_t CFG = gib_pkg::cfg_by_name(CONFIG);
  localparam int unsigned BANK_INDEX = 0;

  logic clk;

  gib_bank_tb_if tb_if (.clk(clk));
  gib_bank_req_if req_if ();
  gib_rd_ret_if rd_if ();
  gib_wr_done_if wr_if ();
  gib_miss_req_if miss_if ();
  gib_fill_if fill_if ();
  gib_wb_if wb_if ();
  gib_mem_wr_done_if wbd_if ();
  gib_pf_event_if pf_if ();
  gib_maint_if maint_if ();
  gib_pwr_bank_if pwr_if ();
  gib_cfg_if cfg_if ();
  gib_err_if err_if ();
  gib_perf_if perf_if ();
  gib_snp_req_if snp_req_if ();
  gib_snp_rsp_if snp_rsp_if ();
  gib_snp_stat_if snp_stat_if ();
  // Exclusive monitor arm events: the bank drives its own element; the other banks are absent
  gib_excl_arm_if excl_arm_if[CFG.num_banks] ();

  // No bandwidth regulation at the unit level: every partition is in class NORM
  for (genvar p = 0; p < gib_pkg::MAX_PARTS; p++) begin : g_part_class
    assign miss_if.part_class[p] = gib_pkg::BWC_NORM;
  end

  gib_bank #(
      .CFG       (CFG),
      .BANK_INDEX(BANK_INDEX)
  ) u_dut (
      .clk          (clk),
      .rst_n        (tb_if.rst_n),
      .now          (tb_if.now),
      .req_i        (req_if),
      .rd_ret_o     (rd_if),
      .wr_done_o    (wr_if),
      .miss_o       (miss_if),
      .fill_i       (fill_if),
      .wb_o         (wb_if),
      .wb_done_i    (wbd_if),
      .vb_high_water(tb_if.vb_high_water),
      .wb_hold      (1'b0),
      .eager_ok     (1'b0),
      .vb_queued    (),
      .vb_level     (),
      .vb_forced    (),
      .vb_probe     (),
      .vb_full      (),
      .vb_held_inc  (),
      .vb_held_cnt  (),
      .eager_wrote  (),
      .pf_event_o   (pf_if),
      .maint_i      (maint_if),
      .pwr          (pwr_if),
      .cfg          (cfg_if),
      .err_o        (err_if),
      .perf_o       (perf_if),
      .snp_req_o    (snp_req_if),
      .snp_rsp_i    (snp_rsp_if),
      .snp_stat_o   (snp_stat_if),
      .excl_arm_o   (excl_arm_if[BANK_INDEX]),
      .excl_arm_i   (excl_arm_if)
  );

  for (genvar b = 0; b < CFG.num_banks; b++) begin : g_excl_arm
    if (b != BANK_INDEX) begin : g_other
      assign excl_arm_if[b].valid  = 1'b0;
      assign excl_arm_if[b].port   = '0;
      assign excl_arm_if[b].axi_id = '0;
    end
  end

  // Snoop filter ports: every snoop request taken; no snoop response unless a test drives one
  assign snp_req_if.ready    = 1'b1;
  assign snp_rsp_if.valid    = tb_if.snp_rsp_valid;
  assign snp_rsp_if.flit     = tb_if.snp_rsp_flit;
  assign snp_rsp_if.data     = tb_if.snp_rsp_data;
  assign tb_if.snp_req_valid = snp_req_if.valid;
  assign tb_if.snp_req_flit  = snp_req_if.flit;
  assign tb_if.snp_stat      = snp_stat_if.stat;

  initial begin
    tb_if.snp_rsp_valid = 1'b0;
    tb_if.snp_rsp_flit  = '0;
    tb_if.snp_rsp_data  = '0;
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Test backdoor of the behavioural RAM models (see gib_bank_tb_if): at the falling edge,
  // between the RAMs' rising-edge accesses
  localparam int unsigned TagEntryW = gib_pkg::cfg_tag_entry_w(CFG);

  initial begin
    tb_if.bd_set      = 0;
    tb_if.bd_flip_cw  = '0;
    tb_if.bd_flip_tag = '0;
    tb_if.bd_cw_xor   = '0;
    tb_if.bd_tag_xor  = '0;
  end

  for (genvar w = 0; w < CFG.num_ways; w++) begin : g_backdoor
    always @(negedge clk) begin
      if (tb_if.bd_flip_cw[w]) begin
        u_dut.u_data_array.g_way[w].u_ram.mem_q[tb_if.bd_set] =
            u_dut.u_data_array.g_way[w].u_ram.mem_q[tb_if.bd_set] ^ tb_if.bd_cw_xor;
        tb_if.bd_flip_cw[w] = 1'b0;
      end
      tb_if.bd_cw[w] = u_dut.u_data_array.g_way[w].u_ram.mem_q[tb_if.bd_set];
    end
  end

  // The tag RAM holds every way of a set in one word, way w at [w*TagEntryW +: TagEntryW]
  always @(negedge clk) begin
    logic [CFG.num_ways*TagEntryW-1:0] word;
    word = u_dut.u_tag_pipe.u_tag_array.u_ram.mem_q[tb_if.bd_set];
    for (int w = 0; w < int'(CFG.num_ways); w++) begin
      if (tb_if.bd_flip_tag[w]) begin
        word[w*TagEntryW+:TagEntryW] = word[w*TagEntryW+:TagEntryW] ^
            tb_if.bd_tag_xor[TagEntryW-1:0];
        u_dut.u_tag_pipe.u_tag_array.u_ram.mem_q[tb_if.bd_set] = word;
        tb_if.bd_flip_tag[w] = 1'b0;
      end
      tb_if.bd_tag[w] = 64'(word[w*TagEntryW+:TagEntryW]);
    end
  end

  // T4 observation for the PLRU reference (see gib_bank_tb_if): the decision of the cycle
  assign tb_if.t4_valid    = u_dut.u_tag_pipe.u_exec.s4_op.valid;
  assign tb_if.t4_act      = u_dut.u_tag_pipe.u_exec.x.act;
  assign tb_if.t4_src      = u_dut.u_tag_pipe.u_exec.s4_op.src;
  assign tb_if.t4_go       = u_dut.u_tag_pipe.u_exec.go;
  assign tb_if.t4_install  = u_dut.u_tag_pipe.u_exec.install;
  assign tb_if.t4_line     = u_dut.u_tag_pipe.u_exec.s4_op.req.line_addr;
  assign tb_if.t4_part     = u_dut.u_tag_pipe.u_exec.s4_op.req.partition;
  assign tb_if.t4_vict_oh  = gib_pkg::MAX_WAYS'(u_dut.u_tag_pipe.u_exec.vict_oh);
  assign tb_if.t4_fill_way = 4'(u_dut.u_tag_pipe.u_exec.mf_way);
  assign tb_if.t4_fill_ok  = u_dut.u_tag_pipe.u_exec.fill_ok;
  assign tb_if.t4_upd_en   = u_dut.u_tag_pipe.u_exec.pl_upd_en;
  assign tb_if.t4_upd_way  = 4'(u_dut.u_tag_pipe.u_exec.pl_upd_way);
  assign tb_if.t4_upd_mru  = u_dut.u_tag_pipe.u_exec.pl_upd_mru;

  gib_bank_tb_cfg cfg;
  gib_bank_tb_env env;
  gib_bank_test   test;

  always @(posedge clk) begin
    if (env != null) env.step();
  end

  initial begin
    int unsigned seed;
    longint      max_cycles;
    string       tname;
    bit          finished;
    seed       = 1;
    max_cycles = 2000000;
    tname      = "random";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("test=%s", tname));
    gib_bank_tb_cfg::seed_rng(seed);
    cfg = new(CFG, BANK_INDEX);
    env = new(
        cfg,
        tb_if,
        req_if,
        rd_if,
        wr_if,
        miss_if,
        fill_if,
        wb_if,
        wbd_if,
        pf_if,
        err_if,
        perf_if,
        pwr_if,
        cfg_if,
        maint_if
    );
    test = gib_bank_tests::create(tname, env);
    if (test == null) begin
      $display("TEST FAILED: unknown test '%s'", tname);
      $finish;
    end
    $display("tb_gib_bank: test %s, config %s, seed %0d", tname, CONFIG, seed);
    tb_if.rst_n = 1'b0;
    repeat (10) @(posedge clk);
    tb_if.rst_n <= 1'b1;
    finished = 1'b0;
    fork
      begin
        test.wait_init();
        test.run();
        finished = 1'b1;
      end
      begin
        while (!finished && cfg.cyc < max_cycles) @(posedge clk);
      end
    join_any
    if (!finished)
      cfg.error("tb", $sformatf("watchdog: test not finished after %0d cycles", max_cycles));
    if (cfg.errors == 0 && cfg.checks == 0) cfg.error("tb", "no check was made");
    cfg.summary();
    if (cfg.errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %s (%0d failures)", cfg.first_error, cfg.errors);
    $finish;
  end
endmodule
