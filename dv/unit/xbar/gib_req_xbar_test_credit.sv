// gib_req_xbar_test_credit: credit conservation at the request crossbar (test credit).
//
// Function: checks the credited class of Bank request: after reset the crossbar holds
//   bank_queue_depth credits per bank, sends only while it holds one, and gets one back per
//   credit pulse; a flit sent is never lost.
//   - Every bank's pipeline stopped, every port saturating: each bank receives exactly
//     bank_queue_depth flits and then nothing; then the pipeline takes one flit at a time and
//     exactly one more flit follows each credit pulse.
//   - A reset under traffic: afterwards the crossbar again sends exactly bank_queue_depth flits
//     to a stopped bank (the credits are back at the queue depth).
//   - Heavy random traffic with long stalls: the queue models report any flit beyond the
//     depth; every bank must have reached a full queue; the final drain checks that every
//     credit came back and every flit taken arrived.
//   Included in tb_gib_req_xbar (uses its tasks and objects).
// Latency, handshakes: none (test sequencing).
task automatic credit_fill_check(string what);
  for (int unsigned b = 0; b < NB; b++) begin
    if (bank[b].q.size() != CFG.bank_queue_depth || sb.avail[b] != 0) begin
      sb.error(cyc, $sformatf(
               {
                 "credit %s: bank %0d holds %0d flits with its pipeline stopped, ",
                 "%0d credits left; expected %0d and 0"
               },
               what,
               b,
               bank[b].q.size(),
               sb.avail[b],
               CFG.bank_queue_depth
               ));
    end
  end
endtask

task automatic credit_stop_all(bit stop);
  for (int unsigned b = 0; b < NB; b++) begin
    bank[b].pop_pct    = 100;
    bank[b].stall_pct  = 0;
    bank[b].pop_budget = stop ? 0 : -1;
  end
endtask

task automatic credit_saturate();
  // Port p aims at bank p mod banks, so that every bank has a port
  for (int unsigned p = 0; p < NP; p++) begin
    port[p].enable    = 1'b1;
    port[p].bank      = p % NB;
    port[p].issue_pct = 100;
  end
endtask

task automatic test_credit();
  longint n_before;
  credit_stop_all(1'b1);
  credit_saturate();
  run(100);
  credit_fill_check("after reset");
  // One credit at a time, on every bank
  for (int unsigned i = 0; i < 3; i++) begin
    for (int unsigned b = 0; b < NB; b++) begin
      n_before           = sb.delivered;
      bank[b].pop_budget = 1;
      run(12);
      if (sb.delivered != n_before + 1) begin
        sb.error(
            cyc, $sformatf(
            "credit: %0d flits followed one credit pulse of bank %0d", sb.delivered - n_before, b));
      end
      credit_fill_check($sformatf("one credit to bank %0d", b));
    end
  end
  // Reset under traffic with full queues; the bank models are reset with the crossbar
  do_reset(3);
  credit_stop_all(1'b1);
  run(100);
  credit_fill_check("after a reset under traffic");
  credit_stop_all(1'b0);
  // Heavy random traffic with long stalls
  for (int unsigned p = 0; p < NP; p++) begin
    port[p].bank      = -1;
    port[p].issue_pct = $urandom_range(100, 60);
  end
  pf.enable    = 1'b1;
  pf.bank      = -1;
  pf.issue_pct = 50;
  for (int unsigned b = 0; b < NB; b++) begin
    bank[b].pop_pct   = $urandom_range(90, 20);
    bank[b].stall_pct = 4;
    bank[b].stall_max = 60;
    bank[b].max_occ   = 0;
  end
  run(15000);
  for (int unsigned b = 0; b < NB; b++) begin
    $display("credit: bank %0d fullest queue %0d of %0d", b, bank[b].max_occ, CFG.bank_queue_depth);
    if (bank[b].max_occ != CFG.bank_queue_depth) begin
      sb.error(cyc, $sformatf("credit: bank %0d queue never full in the random phase", b));
    end
  end
  stop_sources();
endtask
