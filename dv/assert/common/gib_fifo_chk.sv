// gib_fifo_chk: protocol checker of gib_fifo, bound to every instance.
//
// Checks: no overflow (no push accepted when full) and no underflow (no pop of an empty
//   FIFO without fall-through); count within 0..DEPTH and consistent with full/empty and with
//   the transfers of the previous cycle; in_ready/out_valid as specified; valid and data
//   stable until taken on both interfaces; fall-through output equal to the input when empty.
// Latency, handshakes: observes only.
module gib_fifo_chk #(
    parameter  int unsigned WIDTH        = 8,
    parameter  int unsigned DEPTH        = 4,
    parameter  bit          FALL_THROUGH = 0,
    localparam int unsigned COUNT_W      = unsigned'($clog2(DEPTH + 1))
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic [  WIDTH-1:0] in_data,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count,
    input logic               full,
    input logic               empty
);

  logic             push;
  logic             pop;
  logic             bypass;
  logic [COUNT_W:0] count_exp;

  assign push   = in_valid && in_ready;
  assign pop    = out_valid && out_ready;
  assign bypass = FALL_THROUGH && empty && push && pop;

  // Expected count after this cycle's transfers (one bit wider, so an overflow shows).
  always_comb begin
    count_exp = {1'b0, count};
    if (push && !bypass) count_exp = count_exp + 1'b1;
    if (pop && !bypass) count_exp = count_exp - 1'b1;
  end

  a_count_range :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(DEPTH))
  else $error("gib_fifo_chk: count %0d above DEPTH %0d", count, DEPTH);

  a_full_flag :
  assert property (@(posedge clk) disable iff (!rst_n) full == (count == COUNT_W'(DEPTH)))
  else $error("gib_fifo_chk: full flag does not match count");

  a_empty_flag :
  assert property (@(posedge clk) disable iff (!rst_n) empty == (count == '0))
  else $error("gib_fifo_chk: empty flag does not match count");

  a_in_ready :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == !full)
  else $error("gib_fifo_chk: in_ready is not !full");

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) full |-> !push)
  else $error("gib_fifo_chk: push accepted while full");

  a_count_update :
  assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> ({1'b0, count} == $past(count_exp)))
  else $error("gib_fifo_chk: count %0d does not follow the transfers", count);

  a_out_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid == (!empty || (FALL_THROUGH && in_valid)))
  else $error("gib_fifo_chk: out_valid does not match the occupancy");

  if (FALL_THROUGH) begin : g_fall_through
    a_fall_through_data :
    assert property (@(posedge clk) disable iff (!rst_n)
        (empty && in_valid) |-> (out_data == in_data))
    else $error("gib_fifo_chk: fall-through data differs from in_data");
  end else begin : g_registered
    a_no_underflow :
    assert property (@(posedge clk) disable iff (!rst_n) empty |-> !pop)
    else $error("gib_fifo_chk: pop of an empty FIFO");
  end

  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_valid && !in_ready) |=> (in_valid && $stable(
      in_data
  )))
  else $error("gib_fifo_chk: source dropped or changed in_* before it was taken");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_valid && !out_ready) |=> (out_valid && $stable(
      out_data
  )))
  else $error("gib_fifo_chk: out_* dropped or changed before it was taken");

endmodule

bind gib_fifo gib_fifo_chk #(
    .WIDTH       (WIDTH),
    .DEPTH       (DEPTH),
    .FALL_THROUGH(FALL_THROUGH)
) u_gib_fifo_chk (.*);
