// gib_credit_counter: credit counter of a credited link (sender side).
//
// Function: count resets to MAX_CREDITS. take spends one credit and is legal only while avail
//   (count > 0; a give in the same cycle does not make a take at count 0 legal). give returns
//   one and is legal only while count < MAX_CREDITS, or together with a take. take and give in
//   one cycle leave count unchanged. avail = (count != 0).
// Latency: count and avail reflect take/give from the next cycle.
// Handshakes: take/give are one-cycle pulses; the checker flags illegal ones.
module gib_credit_counter #(
    parameter  int unsigned MAX_CREDITS = 4,
    localparam int unsigned COUNT_W     = unsigned'($clog2(MAX_CREDITS + 1))
) (
    // Clock and reset
    input  logic               clk,
    input  logic               rst_n,
    // Credit events
    input  logic               take,
    input  logic               give,
    // Credit state
    output logic               avail,
    output logic [COUNT_W-1:0] count
);

  // Parameter checks at elaboration
  if (MAX_CREDITS < 1) begin : g_max_credits_check
    $error("gib_credit_counter: MAX_CREDITS must be at least 1");
  end

  localparam logic [COUNT_W-1:0] COUNT_ONE = 1;

  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_d;

  always_comb begin
    count_d = count_q;
    if (take && !give) count_d = count_q - COUNT_ONE;
    if (give && !take) count_d = count_q + COUNT_ONE;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q <= COUNT_W'(MAX_CREDITS);
    end else begin
      count_q <= count_d;
    end
  end

  assign count = count_q;
  assign avail = (count_q != '0);

endmodule
