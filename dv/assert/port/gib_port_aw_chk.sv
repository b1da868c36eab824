// gib_port_aw_chk: bound checker of gib_port_aw (AW stage).
//
// Function: pwr hold keeps AWREADY low; an AW is taken only with a write transaction and write
//   ordering table entry; an atomic is taken only while its ID has no read ordering table entry,
//   and takes a free one only if it returns data; a non-atomic write is never taken while an
//   atomic holds its ID on the read channel (Ordering: atomics use their ID on both channels).
// Latency, handshakes: checker only (inputs). Each condition is captured by a flop at the clock
//   edge (the values before the edge's updates) and asserted on the flop.
module gib_port_aw_chk (
    // Clock and reset
    input logic clk,
    input logic rst_n,
    // AW acceptance
    input logic hold,
    input logic s_awvalid,
    input logic s_awready,
    input logic is_atomic,
    input logic wclaim_ok,
    // Read ordering table lookup and claim
    input logic rclaim_busy,
    input logic rclaim_atom,
    input logic rclaim_free,
    input logic rclaim_fire,
    input logic rdata
);

  logic fire;
  logic hold_bad_q;
  logic wclaim_bad_q;
  logic atom_bad_q;
  logic write_bad_q;
  logic rclaim_bad_q;

  assign fire = s_awvalid && s_awready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hold_bad_q   <= 1'b0;
      wclaim_bad_q <= 1'b0;
      atom_bad_q   <= 1'b0;
      write_bad_q  <= 1'b0;
      rclaim_bad_q <= 1'b0;
    end else begin
      hold_bad_q   <= hold && s_awready;
      wclaim_bad_q <= fire && !wclaim_ok;
      atom_bad_q   <= fire && is_atomic && rclaim_busy;
      write_bad_q  <= fire && !is_atomic && rclaim_atom;
      rclaim_bad_q <= rclaim_fire && !(fire && is_atomic && rdata && rclaim_free);
    end
  end

  // The power controller's hold blocks new writes
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !hold_bad_q);

  // An AW is taken only with a write transaction and a write ordering table entry
  a_aw_wclaim :
  assert property (@(posedge clk) disable iff (!rst_n) !wclaim_bad_q);

  // An atomic is not started while a read of its ID is outstanding
  a_aw_atomic_id_free :
  assert property (@(posedge clk) disable iff (!rst_n) !atom_bad_q);

  // A write waits while an atomic holds its ID on the read channel
  a_aw_write_not_atomic_id :
  assert property (@(posedge clk) disable iff (!rst_n) !write_bad_q);

  // Only an accepted atomic with read data claims a read ordering table entry, a free one
  a_aw_rclaim :
  assert property (@(posedge clk) disable iff (!rst_n) !rclaim_bad_q);

endmodule

bind gib_port_aw gib_port_aw_chk u_gib_port_aw_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .hold       (hold),
    .s_awvalid  (s_awvalid),
    .s_awready  (s_awready),
    .is_atomic  (is_atomic),
    .wclaim_ok  (wclaim_ok),
    .rclaim_busy(rclaim_busy),
    .rclaim_atom(rclaim_atom),
    .rclaim_free(rclaim_free),
    .rclaim_fire(rclaim_fire),
    .rdata      (dec.rdata)
);
