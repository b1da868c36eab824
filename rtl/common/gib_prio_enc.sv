// gib_prio_enc: priority encoder, lowest set bit wins.
//
// Function: found = |in; idx = index of the lowest set bit of in (index 0 has the highest
//   priority); onehot = that bit alone. idx and onehot are zero when in is zero.
// Latency: combinational.
// Handshakes: none.
module gib_prio_enc #(
    parameter  int unsigned N     = 8,
    localparam int unsigned IDX_W = unsigned'((N > 1) ? $clog2(N) : 1)
) (
    input  logic [    N-1:0] in,
    output logic             found,
    output logic [IDX_W-1:0] idx,
    output logic [    N-1:0] onehot
);

  // Parameter checks at elaboration
  if (N < 1) begin : g_n_check
    $error("gib_prio_enc: N must be at least 1");
  end

  // A bit wins when it is set and no lower bit is set; the loop synthesizes to a parallel
  // prefix-OR chain, idx to an OR of the winning one-hot bit positions.
  always_comb begin
    logic seen;
    seen   = 1'b0;
    onehot = '0;
    idx    = '0;
    for (int unsigned i = 0; i < N; i++) begin
      onehot[i] = in[i] & ~seen;
      seen      = seen | in[i];
      if (onehot[i]) idx = idx | IDX_W'(i);
    end
  end

  assign found = |in;

endmodule
