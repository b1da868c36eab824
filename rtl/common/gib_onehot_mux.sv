// gib_onehot_mux: AND-OR multiplexer with a one-hot select.
//
// Function: out = OR over i of (in[i] AND sel[i]); sel must be one-hot or zero, and out is zero
//   when sel is zero. A select with more than one bit set ORs the inputs (checker flags it).
// Latency: combinational.
// Handshakes: none.
module gib_onehot_mux #(
    parameter int unsigned N     = 4,
    parameter int unsigned WIDTH = 8
) (
    input  logic [    N-1:0]            sel,
    input  logic [    N-1:0][WIDTH-1:0] in,
    output logic [WIDTH-1:0]            out
);

  // Parameter checks at elaboration
  if (N < 1) begin : g_n_check
    $error("gib_onehot_mux: N must be at least 1");
  end
  if (WIDTH < 1) begin : g_width_check
    $error("gib_onehot_mux: WIDTH must be at least 1");
  end

  always_comb begin
    out = '0;
    for (int unsigned i = 0; i < N; i++) begin
      out = out | (in[i] & {WIDTH{sel[i]}});
    end
  end

endmodule
