// gib_req_xbar_test_starve: no starvation at the request crossbar (test starve).
//
// Function: one port at weight 0 (acting as 1) against every other port at 15, all saturating
//   one bank, for each port and bank in turn. By the round-robin rule of gib_wrr_arbiter
//   (Common cells), a port that starts requesting sees at most one run of every other port,
//   sum over j != i of max(1, w_j) grants, before its own grant; with the bank draining a flit
//   a cycle and credits never running out that is one grant a cycle, so no flit waits more
//   than that many cycles. The scoreboard checks the grant bound on every wait; this test also
//   checks each port's longest wait in cycles against it. Then the same weights with random
//   bank stalls and random issue (grant bound only, the cycle bound needs a draining bank),
//   and prefetches aimed at the same bank, which must never take a grant from a saturating
//   port (with random issue they may fill the gaps). Each phase starts from idle sources and
//   banks (flits held from the previous phase, for another bank, drained first), so that every
//   port requests the bank from the first cycle, and counts after two weighted rounds.
//   Included in tb_gib_req_xbar (uses its tasks and objects).
// Latency, handshakes: none (test sequencing).
// Stop the sources and let every held flit and prefetch leave (banks draining, no stalls)
task automatic starve_idle();
  bit busy;
  stop_sources();
  for (int unsigned i = 0; i < NB; i++) begin
    bank[i].pop_pct    = 100;
    bank[i].stall_pct  = 0;
    bank[i].pop_budget = -1;
  end
  busy = 1'b1;
  for (int unsigned i = 0; i < 500 && busy; i++) begin
    run(1);
    busy = pf.valid;
    for (int unsigned p = 0; p < NP; p++) if (port[p].valid) busy = 1'b1;
    for (int unsigned k = 0; k < NB; k++) if (bank[k].stall_left != 0) busy = 1'b1;
  end
  if (busy) sb.error(cyc, "starve: sources or banks not idle 500 cycles after stopping");
endtask

task automatic starve_phase(int unsigned low, int unsigned b, bit stalls);
  int unsigned w[NP];
  starve_idle();
  for (int unsigned p = 0; p < NP; p++) w[p] = (p == low) ? 0 : 15;
  set_weights(w);
  for (int unsigned p = 0; p < NP; p++) begin
    port[p].enable    = 1'b1;
    port[p].bank      = b;
    port[p].issue_pct = stalls ? $urandom_range(100, 40) : 100;
  end
  pf.enable    = 1'b1;
  pf.bank      = b;
  pf.issue_pct = 100;
  for (int unsigned i = 0; i < NB; i++) begin
    bank[i].pop_pct    = stalls ? $urandom_range(100, 30) : 100;
    bank[i].stall_pct  = stalls ? 3 : 0;
    bank[i].stall_max  = 20;
    bank[i].pop_budget = -1;
  end
  run(2 * (15 * (NP - 1) + 1));
  sb.clear_counts();
  sb.count_en = 1'b1;
  run(4000);
  sb.count_en = 1'b0;
  for (int unsigned p = 0; p < NP; p++) begin
    if (!stalls && sb.max_wait_port[p] > longint'(sb.wait_bound(p))) begin
      sb.error(cyc, $sformatf(
               "port %0d (weight %0d) waited %0d cycles at bank %0d, bound %0d",
               p,
               sb.weight[p],
               sb.max_wait_port[p],
               b,
               sb.wait_bound(
                   p
               )
               ));
    end
  end
  $display("starve low port %0d bank %0d%s: longest wait of port %0d %0d cycles (bound %0d)", low,
           b, stalls ? " with stalls" : "", low, sb.max_wait_port[low], sb.wait_bound(low));
  if (!stalls && sb.pf_grants[b] != 0) begin
    sb.error(cyc, $sformatf("prefetch granted %0d times at saturated bank %0d", sb.pf_grants[b], b
             ));
  end
endtask

task automatic test_starve();
  for (int unsigned p = 0; p < NP; p++) begin
    starve_phase(p, p % NB, 1'b0);
    starve_phase(p, (p + 1) % NB, 1'b1);
  end
  stop_sources();
endtask
