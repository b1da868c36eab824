// gib_sync_2ff: two-flop synchronizer, one per bit.
//
// Function: q follows d (from another clock domain, or asynchronous) through two flops in the
//   clk domain, giving the first flop a full cycle to resolve metastability. Bits are
//   synchronized independently: use only for independent bits or for a Gray-coded value that
//   changes one bit at a time. Both flops reset synchronously to RESET_VALUE.
// Latency: a change of d is seen at q after two or three clk edges.
// Handshakes: none.
module gib_sync_2ff #(
    parameter int unsigned             WIDTH       = 1,
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    // Destination clock and reset
    input  logic             clk,
    input  logic             rst_n,
    // Data
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  if (WIDTH < 1) begin : g_width_check
    $error("gib_sync_2ff: WIDTH must be at least 1");
  end

  (* async_reg = "true" *)logic [WIDTH-1:0] sync_meta_q;  // first flop: may go metastable
  (* async_reg = "true" *)logic [WIDTH-1:0] sync_q;  // second flop: resolved

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sync_meta_q <= RESET_VALUE;
      sync_q      <= RESET_VALUE;
    end else begin
      sync_meta_q <= d;
      sync_q      <= sync_meta_q;
    end
  end

  assign q = sync_q;

endmodule
