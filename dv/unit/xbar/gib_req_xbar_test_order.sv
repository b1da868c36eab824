// gib_req_xbar_test_order: per-port, per-bank flit order through the crossbar (test order).
//
// Function: checks Ordering (per-port, per-bank flit order through the crossbar): flits from
//   one port to one bank reach the bank in the order the port sent them. Each port sends long
//   runs of flits that alternate between two banks or go to random banks, while the banks stall
//   at random for long stretches (credits run out, ports block at their head flit) and weights
//   change live; the scoreboard matches every arrival against the oldest flit taken for its
//   (port, bank) pair, whole flit and tag, so a lost, duplicated, reordered or altered flit
//   fails. Then the same with prefetches mixed in and a reset under traffic. Every pair must
//   have carried flits. Included in tb_gib_req_xbar (uses its tasks and objects).
// Latency, handshakes: none (test sequencing).
task automatic order_phase(bit two_banks, int unsigned n);
  for (int unsigned p = 0; p < NP; p++) begin
    port[p].enable    = 1'b1;
    port[p].bank      = -1;
    port[p].issue_pct = $urandom_range(100, 50);
  end
  for (int unsigned b = 0; b < NB; b++) begin
    bank[b].pop_pct    = $urandom_range(100, 20);
    bank[b].stall_pct  = 5;
    bank[b].stall_max  = 40;
    bank[b].pop_budget = -1;
  end
  // Two banks per port: alternate the target every few cycles
  for (int unsigned i = 0; i < n; i += 8) begin
    if (two_banks) begin
      for (int unsigned p = 0; p < NP; p++) begin
        port[p].bank = ((i / 8) % 2 == 0) ? (p % NB) : ((p + 1) % NB);
      end
    end
    run(8);
    if (i % 2000 == 0) random_weights();
  end
endtask

task automatic test_order();
  order_phase(1'b1, 10000);
  order_phase(1'b0, 10000);
  pf.enable    = 1'b1;
  pf.bank      = -1;
  pf.issue_pct = 60;
  order_phase(1'b0, 5000);
  do_reset(2);
  order_phase(1'b1, 5000);
  stop_sources();
  for (int unsigned p = 0; p < NP; p++) begin
    for (int unsigned b = 0; b < NB; b++) begin
      if (sb.pair_count[p][b] == 0) begin
        sb.error(cyc, $sformatf("order: no flit from port %0d reached bank %0d", p, b));
      end
    end
  end
endtask
