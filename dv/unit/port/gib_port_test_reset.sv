// gib_port_test_reset: reset under traffic.
//
// Function: random bursts of every type with a few atomics and exclusives, R and B backpressure
//   and random return delay; at a random cycle rst_n is asserted for a few cycles while bursts
//   are in every state (address waiting, W beats half sent, line requests waiting, returns due,
//   R bursts half sent). After release the port must be empty: no R beat, no B, no line request
//   and pwr.busy low (the environment flags any R or B with nothing outstanding, any line
//   request not expected and busy high on an idle port), and it must then serve a new batch of
//   traffic with every check of the other tests. Eight rounds, the last ends without a reset.
// Latency, handshakes: none (test sequencing).
class gib_port_test_reset extends gib_port_test;
  function new(gib_port_tb_env e);
    super.new(e);
    name = "reset";
  endfunction

  virtual task run();
    int unsigned n_cut;
    int unsigned total_cut;
    total_cut             = 0;
    env.bank.rd_delay_max = 40;
    env.bank.wr_delay_max = 40;
    for (int round = 0; round < 8; round++) begin
      for (int i = 0; i < 40; i++) env.master.issue(rand_burst(gib_port_tb_cfg::rnd() % 2));
      if (round == 7) begin
        issue_and_wait();
        break;
      end
      env.wait_cycles(20 + gib_port_tb_cfg::rnd() % 400);
      env.reset_port(2 + gib_port_tb_cfg::rnd() % 6, n_cut);
      total_cut += n_cut;
      // Quiet after reset: nothing outstanding, so nothing may come out of the port
      for (int c = 0; c < 40; c++) begin
        @(negedge env.vif.clk);
        cfg.checks++;
        if (env.vif.rvalid || env.vif.bvalid || env.req_vif.valid)
          cfg.error("test", $sformatf(
                    "%0d cycles after reset: RVALID %0b, BVALID %0b, line request valid %0b",
                    c,
                    env.vif.rvalid,
                    env.vif.bvalid,
                    env.req_vif.valid
                    ));
        if (c >= 3 && env.pwr_vif.busy !== 1'b0)
          cfg.error("test", $sformatf("pwr.busy high %0d cycles after reset with nothing in", c));
      end
    end
    cfg.checks++;
    if (total_cut == 0) cfg.error("test", "no reset met a transaction in flight");
    cfg.info("test", $sformatf("%0d accepted transactions cut off by resets", total_cut));
  endtask
endclass
