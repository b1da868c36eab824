// gib_bank_evq_chk: checker of gib_bank_evq (the bank's prefetch and error event queues), bound
// to every instance.
//
// Checks: no event is dropped (the bank's sizing leaves room for every event); the occupancy
//   stays within DEPTH and follows the writes and reads of the previous cycle; out_valid is high
//   exactly while the queue holds an event; events leave in the order they were written
//   (a reference queue of write sequence numbers kept here).
// Latency, handshakes: observes only.
module gib_bank_evq_chk #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 8
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic [                1:0]            in_valid,
    input logic [                1:0][WIDTH-1:0] in_data,
    input logic                                  out_valid,
    input logic [          WIDTH-1:0]            out_data,
    input logic [$clog2(DEPTH+1)-1:0]            count,
    input logic                                  drop
);

  localparam int unsigned RefDepth = 2 * DEPTH;  // reference entries (room for a drop)

  logic        [WIDTH-1:0] ref_mem                                     [RefDepth];
  int unsigned             ref_wr;  // events written (and not dropped)
  int unsigned             ref_rd;  // events read
  int unsigned             ref_count;
  int unsigned             wr1;
  logic        [WIDTH-1:0] ref_head;

  // Reference queue: the writes of a cycle in order (index 0 first), one read a cycle
  assign wr1 = ref_wr + ((in_valid[0] && !drop) ? 1 : 0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ref_wr <= 0;
      ref_rd <= 0;
    end else begin
      if (in_valid[0] && !drop) ref_mem[ref_wr%RefDepth] <= in_data[0];
      if (in_valid[1] && !drop) ref_mem[wr1%RefDepth] <= in_data[1];
      ref_wr <= wr1 + ((in_valid[1] && !drop) ? 1 : 0);
      if (out_valid && ref_wr != ref_rd) ref_rd <= ref_rd + 1;
    end
  end

  assign ref_count = ref_wr - ref_rd;
  assign ref_head  = ref_mem[ref_rd%RefDepth];

  a_no_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !drop)
  else $error("gib_bank_evq_chk: event dropped, queue of %0d full", DEPTH);

  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) <= DEPTH)
  else $error("gib_bank_evq_chk: occupancy %0d above %0d", count, DEPTH);

  a_count_ref :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(count) == ref_count)
  else $error("gib_bank_evq_chk: occupancy %0d, %0d events written and not read", count, ref_count);

  a_valid_count :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == (count != '0))
  else $error("gib_bank_evq_chk: out_valid does not follow the occupancy");

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_valid && ref_count != 0) |-> (out_data == ref_head))
  else $error("gib_bank_evq_chk: event out of order");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({in_valid, out_valid, drop}))
  else $error("gib_bank_evq_chk: unknown control");

endmodule

bind gib_bank_evq gib_bank_evq_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_gib_bank_evq_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_data (out_data),
    .count    (count),
    .drop     (drop)
);
