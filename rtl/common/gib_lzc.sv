// gib_lzc: leading-zero counter.
//
// Function: count = number of zero bits above the highest set bit of in, counted from the MSB;
//   count = WIDTH and all_zero = 1 when in is zero.
// Latency: combinational.
// Handshakes: none.
module gib_lzc #(
    parameter  int unsigned WIDTH   = 16,
    localparam int unsigned COUNT_W = unsigned'($clog2(WIDTH + 1))
) (
    input  logic [  WIDTH-1:0] in,
    output logic [COUNT_W-1:0] count,
    output logic               all_zero
);

  // Parameter checks at elaboration
  if (WIDTH < 1) begin : g_width_check
    $error("gib_lzc: WIDTH must be at least 1");
  end

  // The highest set bit wins: scan from the LSB up so that the last set bit written is the
  // highest one (a parallel priority select after synthesis).
  always_comb begin
    count = COUNT_W'(WIDTH);
    for (int unsigned i = 0; i < WIDTH; i++) begin
      if (in[i]) count = COUNT_W'(WIDTH - 1 - i);
    end
  end

  assign all_zero = ~|in;

endmodule
