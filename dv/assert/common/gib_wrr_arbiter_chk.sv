// gib_wrr_arbiter_chk: protocol checker of gib_wrr_arbiter, bound to every instance.
//
// Checks: grant one-hot or zero, only to a requester, present whenever there is a request;
//   grant_idx matches grant; no starvation: a continuously requesting input sees at most
//   (N - 1) * (2^WEIGHT_W - 1) advanced grants to other inputs before its own; an input that
//   requests with weight 1 (or 0) never gets two advanced grants in a row while another
//   input requests.
// Latency, handshakes: observes only.
module gib_wrr_arbiter_chk #(
    parameter  int unsigned N        = 4,
    parameter  int unsigned WEIGHT_W = 4,
    localparam int unsigned IDX_W    = unsigned'((N > 1) ? $clog2(N) : 1)
) (
    input logic                           clk,
    input logic                           rst_n,
    input logic [    N-1:0]               req,
    input logic [    N-1:0][WEIGHT_W-1:0] weight,
    input logic                           advance,
    input logic [    N-1:0]               grant,
    input logic [IDX_W-1:0]               grant_idx,
    input logic                           grant_valid
);

  localparam logic [WEIGHT_W-1:0] WEIGHT_ONE = 1;
  localparam int unsigned MAX_WEIGHT = (1 << WEIGHT_W) - 1;
  localparam int unsigned MAX_WAIT = (N - 1) * MAX_WEIGHT;
  localparam int unsigned WAIT_W = $clog2(MAX_WAIT + 2) + 1;

  logic [N-1:0][WAIT_W-1:0] wait_q;
  logic [N-1:0]             last_adv_grant_q;  // grant of the last advanced cycle
  logic [N-1:0]             single_q;  // input had weight <= 1 at its last advanced grant
  logic                     others_q;  // another input requested at the last advanced grant

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_q           <= '0;
      last_adv_grant_q <= '0;
      single_q         <= '0;
      others_q         <= 1'b0;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        if (!req[i] || (advance && grant[i])) begin
          wait_q[i] <= '0;
        end else if (advance && grant_valid && (wait_q[i] != '1)) begin
          wait_q[i] <= wait_q[i] + 1'b1;
        end
      end
      if (advance && grant_valid) begin
        last_adv_grant_q <= grant;
        for (int unsigned i = 0; i < N; i++) begin
          single_q[i] <= (weight[i] <= WEIGHT_ONE);
        end
        others_q <= (req & ~grant) != '0;
      end
    end
  end

  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("gib_wrr_arbiter_chk: grant %b not one-hot", grant);

  a_grant_to_requester :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0)
  else $error("gib_wrr_arbiter_chk: grant %b to an input not requesting (req %b)", grant, req);

  a_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      (grant_valid == (req != '0)) && (grant_valid == (grant != '0)))
  else $error("gib_wrr_arbiter_chk: grant_valid does not match req/grant");

  a_grant_idx :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> grant[grant_idx])
  else $error("gib_wrr_arbiter_chk: grant_idx %0d does not match grant %b", grant_idx, grant);

  // A weight-1 input gives up the grant after one advance when others requested then and
  // still request now (their requests held).
  a_weight_one :
  assert property (@(posedge clk) disable iff (!rst_n)
      (advance && grant_valid && others_q && ((req & ~last_adv_grant_q) != '0) &&
       ((last_adv_grant_q & single_q) != '0)) |-> (grant != last_adv_grant_q))
  else $error("gib_wrr_arbiter_chk: weight-1 input granted twice in a row");

  for (genvar i = 0; i < N; i++) begin : g_starve
    a_no_starvation :
    assert property (@(posedge clk) disable iff (!rst_n) wait_q[i] <= WAIT_W'(MAX_WAIT))
    else $error("gib_wrr_arbiter_chk: input %0d waited %0d grants", i, wait_q[i]);
  end

endmodule

bind gib_wrr_arbiter gib_wrr_arbiter_chk #(
    .N       (N),
    .WEIGHT_W(WEIGHT_W)
) u_gib_wrr_arbiter_chk (.*);
