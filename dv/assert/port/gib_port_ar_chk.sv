// gib_port_ar_chk: bound checker of gib_port_ar (AR stage and read splitter).
//
// Function: pwr hold keeps ARREADY low; an AR is taken only with an ordering table entry; the
//   read line candidate (flit, slot metadata, entry) stays valid and unchanged until taken; a
//   line request candidate covers one or more beats, no more than the burst has left, and a
//   byte range that is not empty; the AR FIFO head leaves only with a taken candidate.
// Latency, handshakes: checker only (inputs). Each condition is captured by a flop at the clock
//   edge (the values before the edge's updates) and asserted on the flop.
module gib_port_ar_chk (
    // Clock and reset
    input logic                                                 clk,
    input logic                                                 rst_n,
    // AR acceptance
    input logic                                                 hold,
    input logic                                                 s_arvalid,
    input logic                                                 s_arready,
    input logic                                                 claim_ok,
    // Line candidate
    input logic                                                 cand_valid,
    input logic                                                 cand_noflit,
    input gib_pkg::line_req_t                                   cand_flit,
    input gib_port_pkg::slot_meta_t                             cand_meta,
    input logic                     [  gib_port_pkg::ENT_W-1:0] cand_ent,
    input logic                                                 cand_take,
    input logic                                                 fifo_pop,
    // Line geometry of the candidate
    input logic                     [gib_port_pkg::BEATS_W-1:0] nbeats,
    input logic                     [gib_port_pkg::BEATS_W-1:0] cur_left
);

  localparam int unsigned FLIT_W = $bits(gib_pkg::line_req_t);
  localparam int unsigned META_W = $bits(gib_port_pkg::slot_meta_t);
  localparam int unsigned PAY_W = 1 + FLIT_W + META_W + gib_port_pkg::ENT_W;

  logic [PAY_W-1:0] pay;
  logic [PAY_W-1:0] pay_q;
  logic             held_q;
  logic             hold_bad_q;
  logic             claim_bad_q;
  logic             stable_bad_q;
  logic             beats_bad_q;
  logic             range_bad_q;
  logic             pop_bad_q;

  assign pay = {cand_noflit, cand_flit, cand_meta, cand_ent};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q       <= 1'b0;
      hold_bad_q   <= 1'b0;
      claim_bad_q  <= 1'b0;
      stable_bad_q <= 1'b0;
      beats_bad_q  <= 1'b0;
      range_bad_q  <= 1'b0;
      pop_bad_q    <= 1'b0;
    end else begin
      held_q       <= cand_valid && !cand_take;
      hold_bad_q   <= hold && s_arready;
      claim_bad_q  <= s_arvalid && s_arready && !claim_ok;
      stable_bad_q <= held_q && (!cand_valid || (pay != pay_q));
      beats_bad_q  <= cand_valid && !cand_noflit && ((nbeats == '0) || (nbeats > cur_left));
      range_bad_q  <= cand_valid && !cand_noflit && (cand_flit.byte_first > cand_flit.byte_last);
      pop_bad_q    <= fifo_pop && !(cand_valid && cand_take);
    end
  end

  always_ff @(posedge clk) begin
    pay_q <= pay;
  end

  // The power controller's hold blocks new reads
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) !hold_bad_q);

  // An AR is taken only with a read ordering table entry for its ID
  a_ar_claim :
  assert property (@(posedge clk) disable iff (!rst_n) !claim_bad_q);

  // The candidate is held unchanged until the request arbiter takes it
  a_cand_stable :
  assert property (@(posedge clk) disable iff (!rst_n) !stable_bad_q);

  // A line request carries at least one beat and no more than the burst has left
  a_cand_beats :
  assert property (@(posedge clk) disable iff (!rst_n) !beats_bad_q);

  // byte_first <= byte_last (Interfaces, line request)
  a_cand_range :
  assert property (@(posedge clk) disable iff (!rst_n) !range_bad_q);

  // The burst leaves the AR FIFO only with its last candidate taken
  a_fifo_pop :
  assert property (@(posedge clk) disable iff (!rst_n) !pop_bad_q);

endmodule

bind gib_port_ar gib_port_ar_chk u_gib_port_ar_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .hold       (hold),
    .s_arvalid  (s_arvalid),
    .s_arready  (s_arready),
    .claim_ok   (claim_ok),
    .cand_valid (cand_valid),
    .cand_noflit(cand_noflit),
    .cand_flit  (cand_flit),
    .cand_meta  (cand_meta),
    .cand_ent   (cand_ent),
    .cand_take  (cand_take),
    .fifo_pop   (fifo_pop),
    .nbeats     (nbeats),
    .cur_left   (cur_left)
);
