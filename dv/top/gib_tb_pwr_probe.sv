// gib_tb_pwr_probe: clock probe of a gated unit for the top-level power tests.
//
// Function: bound to every gib_bank and to gib_prefetch (bind below). The unit's clock input is
//   its gated clock once the power and quiesce controller drives it (bank_gclk[b], pf_gclk),
//   the free-running clk before. At every falling edge of that clock, which follows each
//   delivered rising edge, the probe reports the edge and the unit's registered idle output to
//   gib_tb_pwr_obs. A closed gate delivers no edge, so the unit's idle output cannot change
//   while it is closed and sampling it at delivered edges sees every cycle in which it is low.
// Timing: falling edge of the unit's clock; the cycle count is advanced at rising edges of clk
//   by gib_tb_pwr_cov.
module gib_tb_pwr_probe #(
    parameter int unsigned UNIT = 0
) (
    // Clock of the bound unit (gated) and its idle output
    input logic clk,
    input logic idle
);
  always @(negedge clk) begin
    gib_tb_pkg::gib_tb_pwr_obs::gated_edge(UNIT, idle);
  end
endmodule

bind gib_bank gib_tb_pwr_probe #(
    .UNIT(BANK_INDEX)
) u_gib_tb_pwr_probe (
    .clk (clk),
    .idle(pwr.idle)
);

bind gib_prefetch gib_tb_pwr_probe #(
    .UNIT(gib_pkg::MAX_BANKS)
) u_gib_tb_pwr_probe (
    .clk (clk),
    .idle(idle)
);
