// gib_handshake_sync_chk: protocol of gib_handshake_sync, bound to every instance.
//
// Checks, source domain: src_valid and src_data held until taken (the sender's obligation);
//   the source register src_data_q unchanged while src_ready is low (request or acknowledge
//   in flight). Destination domain: dst_valid and dst_data held until taken; src_data_q
//   unchanged in consecutive destination cycles with the synchronized request high (the
//   window in which the destination copies it).
module gib_handshake_sync_chk #(
    parameter int unsigned WIDTH = 32
) (
    // Source domain
    input logic             src_clk,
    input logic             src_rst_n,
    input logic             src_valid,
    input logic             src_ready,
    input logic [WIDTH-1:0] src_data,
    // Destination domain
    input logic             dst_clk,
    input logic             dst_rst_n,
    input logic             dst_valid,
    input logic             dst_ready,
    input logic [WIDTH-1:0] dst_data,
    // Internal state of the bound instance
    input logic [WIDTH-1:0] src_data_q,
    input logic             dst_req_sync
);

  a_src_valid_held :
  assert property (@(posedge src_clk) disable iff (!src_rst_n)
      src_valid && !src_ready |=> src_valid)
  else $error("gib_handshake_sync_chk: src_valid dropped before it was taken");

  a_src_data_held :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) src_valid && !src_ready |=> $stable(
      src_data
  ))
  else $error("gib_handshake_sync_chk: src_data changed before it was taken");

  a_src_reg_stable :
  assert property (@(posedge src_clk) disable iff (!src_rst_n) !src_ready |=> $stable(src_data_q))
  else $error("gib_handshake_sync_chk: source register changed while a request is in flight");

  a_dst_valid_held :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n)
      dst_valid && !dst_ready |=> dst_valid)
  else $error("gib_handshake_sync_chk: dst_valid dropped before it was taken");

  a_dst_data_held :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n) dst_valid && !dst_ready |=> $stable(
      dst_data
  ))
  else $error("gib_handshake_sync_chk: dst_data changed before it was taken");

  a_src_reg_stable_at_dst :
  assert property (@(posedge dst_clk) disable iff (!dst_rst_n || !src_rst_n)
      dst_req_sync ##1 dst_req_sync |-> $stable(
      src_data_q
  ))
  else $error("gib_handshake_sync_chk: source register changed while the destination copies it");

endmodule

bind gib_handshake_sync gib_handshake_sync_chk #(.WIDTH(WIDTH)) u_gib_handshake_sync_chk (.*);
