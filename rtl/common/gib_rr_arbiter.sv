// gib_rr_arbiter: round-robin arbiter with a priority pointer.
//
// Function: grant is the first requester at or after the pointer (circularly), one-hot, or zero
//   with no request; combinational from req and the pointer. When advance is high in a cycle
//   with a grant, the pointer moves to the input after the granted one, so every continuously
//   requesting input is granted within N grants. With advance low the pointer holds.
// Latency: grant combinational; pointer update at the next clock edge.
// Handshakes: advance (the granted request was taken) from the user.
module gib_rr_arbiter #(
    parameter  int unsigned N     = 4,
    localparam int unsigned IDX_W = unsigned'((N > 1) ? $clog2(N) : 1)
) (
    // Clock and reset
    input  logic             clk,
    input  logic             rst_n,
    // Requests
    input  logic [    N-1:0] req,
    input  logic             advance,
    // Grant
    output logic [    N-1:0] grant,
    output logic [IDX_W-1:0] grant_idx,
    output logic             grant_valid
);

  // Parameter checks at elaboration
  if (N < 1) begin : g_n_check
    $error("gib_rr_arbiter: N must be at least 1");
  end

  localparam logic [IDX_W-1:0] LAST_IDX = IDX_W'(N - 1);
  localparam logic [IDX_W-1:0] IDX_ONE = 1;

  logic [IDX_W-1:0] ptr_q;
  logic [    N-1:0] at_or_above;  // inputs at or after the pointer
  logic [    N-1:0] req_high;
  logic [    N-1:0] grant_high;
  logic [    N-1:0] grant_low;
  logic [IDX_W-1:0] idx_high;
  logic [IDX_W-1:0] idx_low;
  logic             found_high;
  logic             found_low;

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      at_or_above[i] = (IDX_W'(i) >= ptr_q);
    end
  end

  assign req_high = req & at_or_above;

  // Two lowest-index-first encoders: requesters at or after the pointer, then all requesters
  // (the wrap-around case).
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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ptr_q <= '0;
    end else if (advance && grant_valid) begin
      ptr_q <= (grant_idx == LAST_IDX) ? '0 : grant_idx + IDX_ONE;
    end
  end

endmodule
