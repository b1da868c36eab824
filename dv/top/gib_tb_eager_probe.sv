// gib_tb_eager_probe: probe of gib_bank_eager for the top-level eager write-back tests.
//
// Function: bound to every gib_bank_eager (bind below). At each rising edge of the bank's own
//   clock (its gated clock) at which T1 takes the unit's pass (ea_pop), it reports the pass to
//   gib_tb_eager_obs. A closed gate delivers no edge, so a pass counted here was taken.
// Timing: samples at the rising edge of the bank clock; observes only.
module gib_tb_eager_probe #(
    parameter int unsigned BANK_INDEX = 0
) (
    // Clock and reset of the bound unit, and the pass taken by T1
    input logic clk,
    input logic rst_n,
    input logic ea_pop
);
  always @(posedge clk) begin
    if (rst_n && ea_pop) gib_tb_pkg::gib_tb_eager_obs::pass(BANK_INDEX);
  end
endmodule

bind gib_bank_eager gib_tb_eager_probe #(
    .BANK_INDEX(BANK_INDEX)
) u_gib_tb_eager_probe (
    .clk   (clk),
    .rst_n (rst_n),
    .ea_pop(ea_pop)
);
