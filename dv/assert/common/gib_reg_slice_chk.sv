// gib_reg_slice_chk: protocol checker of gib_reg_slice, bound to every instance.
//
// Checks: in_ready = !out_valid || out_ready; a word taken at the input is at the output in
//   the next cycle; the output holds at most one word (reference occupancy model); valid and
//   data stable until taken on both interfaces.
// Latency, handshakes: observes only.
module gib_reg_slice_chk #(
    parameter int unsigned WIDTH = 8
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic             in_ready,
    input logic [WIDTH-1:0] in_data,
    input logic             out_valid,
    input logic             out_ready,
    input logic [WIDTH-1:0] out_data
);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  a_in_ready :
  assert property (@(posedge clk) disable iff (!rst_n) in_ready == (!out_valid || out_ready))
  else $error("gib_reg_slice_chk: in_ready is not !out_valid || out_ready");

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) push |=> (out_valid && (out_data == $past(
      in_data
  ))))
  else $error("gib_reg_slice_chk: word taken at the input is not at the output next cycle");

  a_drain :
  assert property (@(posedge clk) disable iff (!rst_n) (pop && !push) |=> !out_valid)
  else $error("gib_reg_slice_chk: output still valid after its word was taken");

  a_in_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_valid && !in_ready) |=> (in_valid && $stable(
      in_data
  )))
  else $error("gib_reg_slice_chk: source dropped or changed in_* before it was taken");

  a_out_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_valid && !out_ready) |=> (out_valid && $stable(
      out_data
  )))
  else $error("gib_reg_slice_chk: out_* dropped or changed before it was taken");

endmodule

bind gib_reg_slice gib_reg_slice_chk #(.WIDTH(WIDTH)) u_gib_reg_slice_chk (.*);
