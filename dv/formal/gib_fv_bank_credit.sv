// gib_fv_bank_credit: formal harness of one bank's request credits: the crossbar's credit counter
// (gib_credit_counter, CFG.bank_queue_depth credits) in front of the bank's input queues
// (gib_bank_in, demand and prefetch queues sharing those credits, one credit returned the cycle
// after T1 takes a flit).
//
// Function: free inputs choose when the crossbar sends (only with a credit, as the crossbar
//   does), whether the flit is a prefetch, and which queue T1 takes from (at most one flit a
//   cycle, from a valid queue, as the tag pipeline's input arbiter does). Shadow counters of the
//   flits in each queue. Properties (clocked, one expression each, read alike by Yosys and
//   the simulator): credits + flits queued + credit in return == CFG.bank_queue_depth at
//   every cycle; no queue holds more than its depth (no flit is sent to a full queue); a
//   queue offers a flit to T1 exactly when it holds one or one arrives (fall-through), so no
//   flit is lost; the queues' own counts equal the shadow counts.
// Latency, handshakes: as gib_bank_in and gib_credit_counter; the harness adds none.
module gib_fv_bank_credit #(
    parameter string         CONFIG = "dramless_client",
    parameter gib_pkg::cfg_t CFG    = gib_pkg::cfg_by_name(CONFIG)
) (
    // Clock and reset
    input logic clk,
    input logic rst_n,
    // Free choices of the environment
    input logic send_want,  // crossbar has a flit for the bank
    input logic send_pf,    // ... and it is a prefetch
    input logic take_nq,    // T1 wants the demand queue's head
    input logic take_pq     // T1 wants the prefetch queue's head
);

  import gib_pkg::*;

  localparam int unsigned Depth = CFG.bank_queue_depth;
  localparam int unsigned CntW = $clog2(Depth + 1);
  localparam int unsigned OccW = CntW + 1;  // one bit more, so that an overflow is visible

  gib_bank_req_if req ();

  logic                 avail;
  logic      [CntW-1:0] credits;
  logic                 send;
  logic                 nq_valid;
  logic                 pq_valid;
  logic                 nq_pop;
  logic                 pq_pop;
  logic                 nq_empty;
  logic                 pq_empty;
  line_req_t            nq_req;
  line_req_t            pq_req;

  // The crossbar sends only with a credit and spends it in the same cycle
  assign send = send_want && avail;

  gib_credit_counter #(
      .MAX_CREDITS(Depth)
  ) u_credits (
      .clk  (clk),
      .rst_n(rst_n),
      .take (send),
      .give (req.credit),
      .avail(avail),
      .count(credits)
  );

  always_comb begin
    req.valid   = send;
    req.flit    = '0;
    req.flit.op = send_pf ? OP_PREFETCH : OP_READ;
    req.wdata   = '0;
  end

  // T1 takes at most one flit a cycle, the demand queue first
  assign nq_pop = take_nq && nq_valid;
  assign pq_pop = take_pq && pq_valid && !nq_pop;

  gib_bank_in #(
      .CFG(CFG)
  ) u_bank_in (
      .clk     (clk),
      .rst_n   (rst_n),
      .req_i   (req),
      .wdb_idx ('0),
      .nq_valid(nq_valid),
      .nq_req  (nq_req),
      .nq_pop  (nq_pop),
      .nq_empty(nq_empty),
      .pq_valid(pq_valid),
      .pq_req  (pq_req),
      .pq_pop  (pq_pop),
      .pq_empty(pq_empty)
  );

  // Write data credits are not part of this harness
  assign req.wd_credit = 1'b0;

  // Shadow occupancy of each queue, and the credit in return
  logic [OccW-1:0] nq_occ_q;
  logic [OccW-1:0] pq_occ_q;
  logic            ret_q;
  logic            push_n;
  logic            push_p;

  assign push_n = send && !send_pf;
  assign push_p = send && send_pf;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nq_occ_q <= '0;
      pq_occ_q <= '0;
      ret_q    <= 1'b0;
    end else begin
      nq_occ_q <= nq_occ_q + OccW'(push_n) - OccW'(nq_pop);
      pq_occ_q <= pq_occ_q + OccW'(push_p) - OccW'(pq_pop);
      ret_q    <= nq_pop || pq_pop;
    end
  end

  logic unused_fv;
  assign unused_fv = ^{nq_req, pq_req, nq_empty, pq_empty};

`ifdef GIB_FORMAL
  // The solver starts in reset
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_n);
`endif

  // The shadow counts are the queues' own occupancy (their count outputs, which gib_bank_in
  // leaves unused): this ties the harness to the queue state and makes the sum inductive.
  a_nq_shadow :
  assert property (@(posedge clk) !rst_n || (32'(nq_occ_q) == 32'(u_bank_in.in_q_count)));

  a_pq_shadow :
  assert property (@(posedge clk) !rst_n || (32'(pq_occ_q) == 32'(u_bank_in.pf_q_count)));

  a_credit_sum :
  assert property (@(posedge clk) !rst_n ||
      (32'(credits) + 32'(nq_occ_q) + 32'(pq_occ_q) + 32'(ret_q) == Depth));

  a_nq_bound :
  assert property (@(posedge clk) !rst_n || (32'(nq_occ_q) <= Depth));

  a_pq_bound :
  assert property (@(posedge clk) !rst_n || (32'(pq_occ_q) <= Depth));

  a_credit_matches_return :
  assert property (@(posedge clk) !rst_n || (req.credit == ret_q));

  a_nq_offers :
  assert property (@(posedge clk) !rst_n || (nq_valid == ((nq_occ_q != '0) || push_n)));

  a_pq_offers :
  assert property (@(posedge clk) !rst_n || (pq_valid == ((pq_occ_q != '0) || push_p)));

endmodule
