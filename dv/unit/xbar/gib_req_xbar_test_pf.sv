// gib_req_xbar_test_pf: prefetch requests at the lowest priority (test pf).
//
// Function: checks the rules of Bank request (prefetch flits in the bank queue) and Prefetch
//   request: a prefetch is taken only in a cycle no port requests its bank and two or more
//   credits are held, so one queue entry is always left for a demand flit.
//   - Every port saturates one bank while prefetches aim at the other banks: they are served.
//     Then prefetches aim at the saturated bank: none is taken, each cycle is a refusal. (The
//     prefetcher presents one request at a time and holds it until taken, so a prefetch for
//     the saturated bank blocks the ones behind it: the two cases run one after the other.)
//   - No port traffic, one bank's pipeline stopped, prefetches aimed at it: the queue fills to
//     exactly depth - 1 prefetches and the last credit stays; a demand flit then takes it. The
//     pipeline then frees one entry (one credit: the prefetch must still wait) and one more (two
//     credits: the prefetch is taken).
//   - Prefetches alone with random pops: a queue never holds more than depth - 1 flits.
//   - Random ports and prefetches with stalls; the scoreboard checks every cycle that a
//     prefetch is taken exactly when the rules allow and arrives as the specified flit.
//   Each refusal and take case must have been reached. Included in tb_gib_req_xbar.
// Latency, handshakes: none (test sequencing).
task automatic pf_expect_queue(int unsigned b, int unsigned occ, int credits, bit pf_wait,
                               string what);
  if (bank[b].q.size() != occ || sb.avail[b] != credits || pf.valid != pf_wait) begin
    sb.error(cyc, $sformatf(
             {
               "pf %s: bank %0d holds %0d flits and %0d credits, prefetch waiting %0d; ",
               "expected %0d, %0d, %0d"
             },
             what,
             b,
             bank[b].q.size(),
             sb.avail[b],
             pf.valid,
             occ,
             credits,
             pf_wait
             ));
  end
endtask

task automatic test_pf();
  int unsigned tgt;
  int unsigned depth;
  longint      other;
  depth = CFG.bank_queue_depth;
  // Prefetches beside a bank saturated by every port
  tgt   = $urandom_range(NB - 1);
  for (int unsigned p = 0; p < NP; p++) begin
    port[p].enable    = 1'b1;
    port[p].bank      = tgt;
    port[p].issue_pct = 100;
  end
  pf.enable    = 1'b1;
  pf.bank      = -1;
  pf.avoid     = tgt;
  pf.issue_pct = 100;
  for (int unsigned b = 0; b < NB; b++) begin
    bank[b].pop_pct    = 100;
    bank[b].stall_pct  = 0;
    bank[b].pop_budget = -1;
  end
  run(64);
  sb.clear_counts();
  sb.count_en = 1'b1;
  run(3000);
  sb.count_en = 1'b0;
  other       = 0;
  for (int unsigned b = 0; b < NB; b++) if (b != tgt) other += sb.pf_grants[b];
  $display("pf: saturated bank %0d, prefetches to the other banks taken %0d in 3000 cycles", tgt,
           other);
  if (sb.pf_grants[tgt] != 0) sb.error(cyc, "pf: prefetch taken for the saturated bank");
  // Another bank drains a flit a cycle; a prefetch needs two credits, so at least one in two
  // cycles is served
  if (other < 1000) begin
    sb.error(cyc, $sformatf("pf: only %0d prefetches served beside the saturated bank", other));
  end
  // Prefetches aimed at the saturated bank: refused in every cycle
  pf.bank  = tgt;
  pf.avoid = -1;
  run(16);
  sb.clear_counts();
  sb.count_en = 1'b1;
  run(2000);
  sb.count_en = 1'b0;
  $display("pf: prefetch for saturated bank %0d taken %0d, refused in %0d of 2000 cycles", tgt,
           sb.pf_grants[tgt], sb.pf_port_block);
  if (sb.pf_grants[tgt] != 0) sb.error(cyc, "pf: prefetch taken for the saturated bank");
  if (sb.pf_port_block != 2000) begin
    sb.error(cyc, $sformatf(
             "pf: prefetch for the saturated bank refused for a port request in %0d of 2000 cycles",
             sb.pf_port_block
             ));
  end

  // One bank's pipeline stopped: prefetches fill depth - 1 entries, one stays for a demand
  stop_sources();
  run(50);
  tgt                  = $urandom_range(NB - 1);
  bank[tgt].pop_budget = 0;
  pf.enable            = 1'b1;
  pf.bank              = tgt;
  pf.issue_pct         = 100;
  sb.clear_counts();
  run(100);
  pf_expect_queue(tgt, depth - 1, 1, 1'b1, "prefetches alone");
  if (sb.pf_one_credit == 0) sb.error(cyc, "pf: no prefetch refused at one credit");
  port[0].enable    = 1'b1;
  port[0].bank      = tgt;
  port[0].issue_pct = 100;
  run(1);
  port[0].enable = 1'b0;
  run(10);
  if (port[0].valid) sb.error(cyc, "pf: demand flit not taken with the last credit");
  pf_expect_queue(tgt, depth, 0, 1'b1, "demand on the last credit");
  bank[tgt].pop_budget = 1;
  run(10);
  pf_expect_queue(tgt, depth - 1, 1, 1'b1, "one entry freed");
  bank[tgt].pop_budget = 1;
  run(10);
  pf_expect_queue(tgt, depth - 1, 1, 1'b1, "two entries freed, one prefetch taken");
  if (sb.pf_two_taken == 0) sb.error(cyc, "pf: no prefetch taken at exactly two credits");
  bank[tgt].pop_budget = -1;

  // Prefetches alone with random pops: never more than depth - 1 flits in a queue
  pf.bank              = -1;
  for (int unsigned b = 0; b < NB; b++) begin
    bank[b].pop_pct = $urandom_range(60, 10);
    bank[b].max_occ = 0;
  end
  run(3000);
  for (int unsigned b = 0; b < NB; b++) begin
    if (bank[b].max_occ > depth - 1) begin
      sb.error(cyc, $sformatf(
               "pf: bank %0d queue held %0d prefetch flits, at most %0d allowed",
               b,
               bank[b].max_occ,
               depth - 1
               ));
    end
  end

  // Random ports and prefetches with stalls
  sb.clear_counts();
  for (int unsigned p = 0; p < NP; p++) begin
    port[p].enable    = 1'b1;
    port[p].bank      = -1;
    port[p].issue_pct = $urandom_range(40, 5);
  end
  for (int unsigned b = 0; b < NB; b++) begin
    bank[b].pop_pct   = $urandom_range(100, 30);
    bank[b].stall_pct = 3;
    bank[b].stall_max = 15;
  end
  run(8000);
  $display("pf: refused for a port %0d, refused at one credit %0d, taken at two credits %0d",
           sb.pf_port_block, sb.pf_one_credit, sb.pf_two_taken);
  if (sb.pf_port_block == 0 || sb.pf_one_credit == 0 || sb.pf_two_taken == 0) begin
    sb.error(cyc, "pf: random phase did not reach every prefetch case");
  end
  stop_sources();
endtask
