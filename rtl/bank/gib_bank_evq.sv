// gib_bank_evq: event queue of one bank with two write ports and one read port.
//
// Function: DEPTH entries of WIDTH bits in flops, first in first out. Up to two events are
//   written a cycle (in_valid[0] is older than in_valid[1] when both are high) and one leaves a
//   cycle on out_valid (valid only: the sink takes every event). An event that finds no room
//   is dropped (drop); the bank's sizing makes that impossible and the checker asserts it.
// Latency: an event written in cycle j is on out_valid in cycle j+1 at the earliest.
// Handshakes: in_valid and out_valid valid only.
module gib_bank_evq #(
    parameter int unsigned WIDTH = 8,
    parameter int unsigned DEPTH = 8
) (
    // Clock and reset
    input  logic                                  clk,
    input  logic                                  rst_n,
    // Writes (index 0 first)
    input  logic [                1:0]            in_valid,
    input  logic [                1:0][WIDTH-1:0] in_data,
    // Read
    output logic                                  out_valid,
    output logic [          WIDTH-1:0]            out_data,
    // Status
    output logic [$clog2(DEPTH+1)-1:0]            count
);

  localparam int unsigned PtrW = $clog2(DEPTH);
  localparam int unsigned CntW = $clog2(DEPTH + 1);

  if (DEPTH < 2 || (DEPTH & (DEPTH - 1)) != 0) begin : g_param_check
    $error("gib_bank_evq: DEPTH must be a power of two of at least 2");
  end

  logic [DEPTH-1:0][WIDTH-1:0] mem_q;
  logic [ PtrW-1:0]            wptr_q;
  logic [ PtrW-1:0]            rptr_q;
  logic [ CntW-1:0]            count_q;
  logic [      1:0]            take;  // write port accepted
  logic [ PtrW-1:0]            waddr1;
  logic                        pop;
  logic [ CntW-1:0]            room;
  logic [ CntW-1:0]            n_in;
  logic                        drop;  // an event found no room (observed by the checker)

  assign pop  = (count_q != '0);
  assign room = CntW'(DEPTH) - count_q;

  // Room is counted before this cycle's pop, so a full queue refuses a write even while it pops
  always_comb begin
    take[0] = in_valid[0] && (room != '0);
    take[1] = in_valid[1] && (room > CntW'(take[0]));
    n_in    = CntW'(take[0]) + CntW'(take[1]);
  end

  assign waddr1 = wptr_q + PtrW'(take[0]);
  assign drop   = (in_valid != take);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wptr_q  <= '0;
      rptr_q  <= '0;
      count_q <= '0;
    end else begin
      wptr_q  <= wptr_q + PtrW'(n_in);
      rptr_q  <= rptr_q + PtrW'(pop);
      count_q <= count_q + n_in - CntW'(pop);
    end
  end

  always_ff @(posedge clk) begin
    if (take[0]) mem_q[wptr_q] <= in_data[0];
    if (take[1]) mem_q[waddr1] <= in_data[1];
  end

  assign out_valid = pop;
  assign out_data  = mem_q[rptr_q];
  assign count     = count_q;

  logic unused;
  assign unused = drop;

endmodule
