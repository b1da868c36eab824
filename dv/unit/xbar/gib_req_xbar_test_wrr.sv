// gib_req_xbar_test_wrr: weighted service shares of the request crossbar (test wrr).
//
// Function: the bank arbiter is a gib_wrr_arbiter over the ports with weights port_weight
//   (Common cells: the holder keeps the grant for up to max(1, w_i) consecutive advances; with
//   all requesting, input i gets max(1, w_i) / sum max(1, w_j) of the grants). Under saturation
//   (every port always presents a flit, the bank drains one a cycle, credits never run out) the
//   grant sequence is periodic with period S = sum max(1, w_j), one run of max(1, w_i) per port,
//   so over any window of T grants port i gets T * max(1, w_i) / S within max(1, w_i) grants;
//   the check allows max(1, w_i) + 1. Weight sets: all 1, all 0 (acting as 1), one port at 15,
//   rising, falling, alternating 0 and 15 and three random sets, each on every bank in turn;
//   weights change live between sets. Then the ports split over the banks (port p to bank
//   p mod banks): each bank's ports share that bank by their weights, all banks at once.
//   Included in tb_gib_req_xbar (uses its tasks and objects).
// Latency, handshakes: none (test sequencing).

int unsigned wrr_window = 6000;  // counted cycles per weight set and bank

// Saturate with port p aimed at bank tgt[p]; returns after a warm-up and a counted window
task automatic wrr_saturate(int tgt[NP], int unsigned window);
  for (int unsigned p = 0; p < NP; p++) begin
    port[p].enable    = 1'b1;
    port[p].bank      = tgt[p];
    port[p].issue_pct = 100;
  end
  pf.enable = 1'b0;
  for (int unsigned b = 0; b < NB; b++) begin
    bank[b].pop_pct    = 100;
    bank[b].stall_pct  = 0;
    bank[b].pop_budget = -1;
  end
  run(64);
  sb.clear_counts();
  sb.count_en = 1'b1;
  run(window);
  sb.count_en = 1'b0;
endtask

// Check the grants of the ports aimed at bank b against their weighted shares
task automatic wrr_check(int tgt[NP], int unsigned b, string what);
  longint total;
  longint sum_w;
  real    expect_n;
  real    dev;
  total = 0;
  sum_w = 0;
  for (int unsigned p = 0; p < NP; p++) begin
    if (tgt[p] != int'(b)) continue;
    total += sb.grants[p];
    sum_w += longint'(sb.wmax1(p));
  end
  if (sum_w == 0) return;
  $display("wrr %s bank %0d: %0d grants", what, b, total);
  for (int unsigned p = 0; p < NP; p++) begin
    if (tgt[p] != int'(b)) continue;
    expect_n = real'(total) * real'(sb.wmax1(p)) / real'(sum_w);
    dev      = real'(sb.grants[p]) - expect_n;
    $display("  port %0d weight %0d: %0d grants, expected %0.1f, tolerance %0d", p, sb.weight[p],
             sb.grants[p], expect_n, sb.wmax1(p) + 1);
    if (dev > real'(sb.wmax1(p) + 1) || -dev > real'(sb.wmax1(p) + 1)) begin
      sb.error(cyc, $sformatf(
               "wrr %s: port %0d weight %0d: %0d of %0d grants at bank %0d, expected %0.1f +- %0d",
               what,
               p,
               sb.weight[p],
               sb.grants[p],
               total,
               b,
               expect_n,
               sb.wmax1(
                   p
               ) + 1
               ));
    end
  end
  // One flit a cycle: the bank never idles while its ports saturate it
  if (total != longint'(wrr_window)) begin
    sb.error(
        cyc, $sformatf(
        "wrr %s: bank %0d granted %0d flits in %0d saturated cycles", what, b, total, wrr_window));
  end
endtask

task automatic test_wrr();
  int unsigned w    [NP];
  int          tgt  [NP];
  string       what;
  for (int unsigned s = 0; s < 9; s++) begin
    for (int unsigned p = 0; p < NP; p++) begin
      case (s)
        0:       w[p] = 1;
        1:       w[p] = 0;
        2:       w[p] = (p == 0) ? 15 : 1;
        3:       w[p] = p + 1;
        4:       w[p] = 15 - 2 * p;
        5:       w[p] = (p % 2 == 0) ? 0 : 15;
        default: w[p] = $urandom_range(15);
      endcase
    end
    set_weights(w);
    for (int unsigned b = 0; b < NB; b++) begin
      for (int unsigned p = 0; p < NP; p++) tgt[p] = b;
      what = $sformatf("set %0d", s);
      wrr_saturate(tgt, wrr_window);
      wrr_check(tgt, b, what);
    end
  end
  // Ports split over the banks, every bank saturated at once by its own ports
  for (int unsigned s = 0; s < 3; s++) begin
    for (int unsigned p = 0; p < NP; p++) begin
      w[p]   = $urandom_range(15);
      tgt[p] = p % NB;
    end
    set_weights(w);
    wrr_saturate(tgt, wrr_window);
    for (int unsigned b = 0; b < NB; b++) wrr_check(tgt, b, $sformatf("split %0d", s));
  end
  stop_sources();
endtask
