// gib_mem_err_q: error-event queue of the memory interface (read and write errors -> err_o).
//
// Function: read errors (failed fills) and write errors (failed B) may arrive in the same
//   cycle; each source has its own queue of QUEUE_DEPTH events, and a round-robin arbiter
//   sends one event a cycle to the register block. No event is dropped while its queue has
//   room; an event that finds its queue full is dropped and counted in drop_count (saturating).
// Latency: an event pushed in cycle k leaves in k+1 at the earliest.
// Handshakes: rd_valid and wr_valid are valid-only pushes; err_valid has no ready (the register
//   block takes an event in the cycle it is valid).
module gib_mem_err_q #(
    parameter int unsigned QUEUE_DEPTH = 4,
    parameter int unsigned DROP_W      = 16
) (
    // Clock and reset
    input  logic                             clk,
    input  logic                             rst_n,
    // Event sources
    input  logic                             rd_valid,
    input  gib_pkg::err_event_t              rd_flit,
    input  logic                             wr_valid,
    input  gib_pkg::err_event_t              wr_flit,
    // Events to the register block
    output logic                             err_valid,
    output gib_pkg::err_event_t              err_flit,
    // Dropped events (a queue was full)
    output logic                [DROP_W-1:0] drop_count
);
  import gib_pkg::*;

  localparam int unsigned SRC_N = 2;  // 0: read errors, 1: write errors
  localparam int unsigned EV_W = $bits(err_event_t);
  localparam int unsigned COUNT_W = $clog2(QUEUE_DEPTH + 1);

  if (QUEUE_DEPTH < 1) begin : g_depth_error
    $error("gib_mem_err_q: QUEUE_DEPTH must be at least 1");
  end

  logic [SRC_N-1:0]              push;
  logic [SRC_N-1:0][   EV_W-1:0] push_data;
  logic [SRC_N-1:0]              push_ready;
  logic [SRC_N-1:0]              head_valid;
  logic [SRC_N-1:0][   EV_W-1:0] head_data;
  logic [SRC_N-1:0]              pop;
  logic [SRC_N-1:0][COUNT_W-1:0] unused_count;
  logic [SRC_N-1:0]              unused_full;
  logic [SRC_N-1:0]              unused_empty;
  logic                          unused_grant_idx;
  logic [ EV_W-1:0]              err_data;
  logic [SRC_N-1:0]              drop;
  logic [ DROP_W:0]              drop_sum;

  assign push         = {wr_valid, rd_valid};
  assign push_data[0] = rd_flit;
  assign push_data[1] = wr_flit;
  // An event is offered to its queue only while the queue has room (the queue's input is a
  // valid/ready handshake; an event source cannot wait), otherwise it is counted as dropped.
  assign drop         = push & ~push_ready;

  for (genvar s = 0; s < SRC_N; s++) begin : g_queue
    gib_fifo #(
        .WIDTH       (EV_W),
        .DEPTH       (QUEUE_DEPTH),
        .FALL_THROUGH(1'b0)
    ) u_fifo (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (push[s] && push_ready[s]),
        .in_ready (push_ready[s]),
        .in_data  (push_data[s]),
        .out_valid(head_valid[s]),
        .out_ready(pop[s]),
        .out_data (head_data[s]),
        .count    (unused_count[s]),
        .full     (unused_full[s]),
        .empty    (unused_empty[s])
    );
  end

  gib_rr_arbiter #(
      .N(SRC_N)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (head_valid),
      .advance    (1'b1),
      .grant      (pop),
      .grant_idx  (unused_grant_idx),
      .grant_valid(err_valid)
  );

  gib_onehot_mux #(
      .N    (SRC_N),
      .WIDTH(EV_W)
  ) u_mux (
      .sel(pop),
      .in (head_data),
      .out(err_data)
  );

  assign err_flit = err_event_t'(err_data);

  assign drop_sum = {1'b0, drop_count} + (DROP_W + 1)'(drop[0]) + (DROP_W + 1)'(drop[1]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_count <= '0;
    end else begin
      drop_count <= drop_sum[DROP_W] ? '1 : drop_sum[DROP_W-1:0];
    end
  end

endmodule
