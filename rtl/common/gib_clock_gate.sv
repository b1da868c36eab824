// gib_clock_gate: integrated clock gate (latch-based).
//
// Function: gclk = clk & en_latch, where en_latch follows en | test_en while clk is low and
//   holds while clk is high, so a change of en during the high phase cannot clip a clock
//   pulse. test_en forces the clock on (scan). With GIB_ASAP7 defined the cell is the
//   platform's ICGx1_ASAP7_75t_R (CLK, ENA, SE, GCLK); otherwise a behavioural model whose
//   enable latch (always_latch en_latch) is the only latch intended in the design.
// Latency: en sampled at the end of the low phase: a change of en before the rising edge
//   gates that edge. Timing: en must meet the latch setup to the rising edge of clk.
// Handshakes: none.
module gib_clock_gate (
    // Free-running clock
    input  logic clk,
    // Enables: functional and scan test
    input  logic en,
    input  logic test_en,
    // Gated clock
    output logic gclk
);

`ifdef GIB_ASAP7
  ICGx1_ASAP7_75t_R u_icg (
      .CLK (clk),
      .ENA (en),
      .SE  (test_en),
      .GCLK(gclk)
  );
`else
  logic en_latch;  // enable latch, transparent while clk is low

  always_latch begin
    if (!clk) begin
      en_latch = en | test_en;
    end
  end

  assign gclk = clk & en_latch;
`endif

endmodule
