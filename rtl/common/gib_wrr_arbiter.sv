// gib_wrr_arbiter: weighted round-robin arbiter.
//
// Function: grant is the first requester at or after the pointer (circularly), one-hot, or zero
//   with no request; combinational from req and the pointer. The input at the pointer keeps the
//   grant for up to max(1, weight[i]) consecutive advances, then the pointer moves to the input
//   after it. If the pointer's input does not request, the grant goes to the next requester,
//   whose run starts with that grant. With all inputs requesting, input i gets
//   max(1, weight[i]) / sum(max(1, weight)) of the grants; no input starves.
// Latency: grant combinational; pointer and run counter update at the next clock edge.
// Handshakes: advance (the granted request was taken) from the user.
module gib_wrr_arbiter #(
    parameter  int unsigned N        = 4,
    parameter  int unsigned WEIGHT_W = 4,
    localparam int unsigned IDX_W    = unsigned'((N > 1) ? $clog2(N) : 1)
) (
    // Clock and reset
    input  logic                           clk,
    input  logic                           rst_n,
    // Requests and weights
    input  logic [    N-1:0]               req,
    input  logic [    N-1:0][WEIGHT_W-1:0] weight,
    input  logic                           advance,
    // Grant
    output logic [    N-1:0]               grant,
    output logic [IDX_W-1:0]               grant_idx,
    output logic                           grant_valid
);

  // Parameter checks at elaboration
  if (N < 1) begin : g_n_check
    $error("gib_wrr_arbiter: N must be at least 1");
  end
  if (WEIGHT_W < 1) begin : g_weight_w_check
    $error("gib_wrr_arbiter: WEIGHT_W must be at least 1");
  end

  localparam logic [IDX_W-1:0] LAST_IDX = IDX_W'(N - 1);
  localparam int unsigned RUN_W = WEIGHT_W + 1;
  localparam logic [IDX_W-1:0] IDX_ONE = 1;
  localparam logic [RUN_W-1:0] RUN_ONE = 1;

  logic [   IDX_W-1:0] ptr_q;
  logic [WEIGHT_W-1:0] run_q;  // grants already given in the run of the pointer's input
  logic [       N-1:0] at_or_above;  // inputs at or after the pointer
  logic [       N-1:0] req_high;
  logic [       N-1:0] grant_high;
  logic [       N-1:0] grant_low;
  logic [   IDX_W-1:0] idx_high;
  logic [   IDX_W-1:0] idx_low;
  logic                found_high;
  logic                found_low;
  logic [WEIGHT_W-1:0] grant_weight;
  logic [   RUN_W-1:0] run_len;  // grants in the run including this one
  logic                run_done;

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      at_or_above[i] = (IDX_W'(i) >= ptr_q);
    end
  end

  assign req_high = req & at_or_above;

  gib_prio_enc #(
      .N(N)
  ) u_enc_high (
      .in    (req_high),
      .found (found_high),
      .idx   (idx_high),
      .onehot(grant_high)
  );

  gib_prio_enc #(
      .N(N)
  ) u_enc_low (
      .in    (req),
      .found (found_low),
      .idx   (idx_low),
      .onehot(grant_low)
  );

  assign grant       = found_high ? grant_high : grant_low;
  assign grant_idx   = found_high ? idx_high : idx_low;
  assign grant_valid = found_low;

  // Weight of the granted input (AND-OR over the one-hot grant).
  gib_onehot_mux #(
      .N    (N),
      .WIDTH(WEIGHT_W)
  ) u_weight_mux (
      .sel(grant),
      .in (weight),
      .out(grant_weight)
  );

  // A grant to an input other than the pointer's starts a new run; weight 0 counts as 1.
  always_comb begin
    run_len = RUN_ONE;
    if (grant_idx == ptr_q) run_len = RUN_W'(run_q) + RUN_ONE;
    run_done = (run_len >= RUN_W'(grant_weight));
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ptr_q <= '0;
      run_q <= '0;
    end else if (advance && grant_valid) begin
      if (run_done) begin
        ptr_q <= (grant_idx == LAST_IDX) ? '0 : grant_idx + IDX_ONE;
        run_q <= '0;
      end else begin
        ptr_q <= grant_idx;
        run_q <= run_len[WEIGHT_W-1:0];
      end
    end
  end

endmodule
