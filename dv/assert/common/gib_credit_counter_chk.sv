// gib_credit_counter_chk: protocol checker of gib_credit_counter, bound to every instance.
//
// Checks: count within 0..MAX_CREDITS and MAX_CREDITS after reset; avail = (count != 0); a
//   take only with a credit (a give in the same cycle does not make it legal); a give only
//   below MAX_CREDITS or together with a take; count follows take and give.
// Latency, handshakes: observes only.
module gib_credit_counter_chk #(
    parameter  int unsigned MAX_CREDITS = 4,
    localparam int unsigned COUNT_W     = unsigned'($clog2(MAX_CREDITS + 1))
) (
    input logic               clk,
    input logic               rst_n,
    input logic               take,
    input logic               give,
    input logic               avail,
    input logic [COUNT_W-1:0] count
);

  localparam logic [COUNT_W-1:0] COUNT_ONE = 1;

  // Expected count after this cycle's take and give.
  logic [COUNT_W-1:0] count_exp;
  always_comb begin
    count_exp = count;
    if (take && !give) count_exp = count - COUNT_ONE;
    if (give && !take) count_exp = count + COUNT_ONE;
  end

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(MAX_CREDITS))
  else $error("gib_credit_counter_chk: count %0d above MAX_CREDITS", count);

  a_reset_value :
  assert property (@(posedge clk) disable iff (!rst_n) !$past(
      rst_n
  ) |-> (count == COUNT_W'(MAX_CREDITS)))
  else $error("gib_credit_counter_chk: count %0d after reset, not MAX_CREDITS", count);

  a_avail :
  assert property (@(posedge clk) disable iff (!rst_n) avail == (count != '0))
  else $error("gib_credit_counter_chk: avail does not match count");

  a_take_with_credit :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> (count != '0))
  else $error("gib_credit_counter_chk: take without a credit");

  a_give_below_max :
  assert property (@(posedge clk) disable iff (!rst_n)
      (give && !take) |-> (count < COUNT_W'(MAX_CREDITS)))
  else $error("gib_credit_counter_chk: give at MAX_CREDITS");

  a_count_update :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> (count == $past(count_exp)))
  else $error("gib_credit_counter_chk: count does not follow take/give");

endmodule

bind gib_credit_counter gib_credit_counter_chk #(
    .MAX_CREDITS(MAX_CREDITS)
) u_gib_credit_counter_chk (.*);
