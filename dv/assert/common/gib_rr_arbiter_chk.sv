// gib_rr_arbiter_chk: protocol checker of gib_rr_arbiter, bound to every instance.
//
// Checks: grant one-hot or zero, only to a requester, present whenever there is a request;
//   grant_idx matches grant; round-robin fairness: a continuously requesting input sees at most
//   N - 1 advanced grants to other inputs before its own.
// Latency, handshakes: observes only.
module gib_rr_arbiter_chk #(
    parameter  int unsigned N     = 4,
    localparam int unsigned IDX_W = unsigned'((N > 1) ? $clog2(N) : 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic [    N-1:0] req,
    input logic             advance,
    input logic [    N-1:0] grant,
    input logic [IDX_W-1:0] grant_idx,
    input logic             grant_valid
);

  localparam int unsigned WAIT_W = unsigned'($clog2(N + 1)) + 1;

  // Advanced grants to other inputs while input i requests and waits.
  logic [N-1:0][WAIT_W-1:0] wait_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        if (!req[i] || (advance && grant[i])) begin
          wait_q[i] <= '0;
        end else if (advance && grant_valid && (wait_q[i] != '1)) begin
          wait_q[i] <= wait_q[i] + 1'b1;
        end
      end
    end
  end

  a_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant))
  else $error("gib_rr_arbiter_chk: grant %b not one-hot", grant);

  a_grant_to_requester :
  assert property (@(posedge clk) disable iff (!rst_n) (grant & ~req) == '0)
  else $error("gib_rr_arbiter_chk: grant %b to an input not requesting (req %b)", grant, req);

  a_grant_valid :
  assert property (@(posedge clk) disable iff (!rst_n)
      (grant_valid == (req != '0)) && (grant_valid == (grant != '0)))
  else $error("gib_rr_arbiter_chk: grant_valid does not match req/grant");

  a_grant_idx :
  assert property (@(posedge clk) disable iff (!rst_n) grant_valid |-> grant[grant_idx])
  else $error("gib_rr_arbiter_chk: grant_idx %0d does not match grant %b", grant_idx, grant);

  for (genvar i = 0; i < N; i++) begin : g_fair
    a_fair :
    assert property (@(posedge clk) disable iff (!rst_n) wait_q[i] < WAIT_W'(N))
    else $error("gib_rr_arbiter_chk: input %0d waited %0d grants", i, wait_q[i]);
  end

endmodule

bind gib_rr_arbiter gib_rr_arbiter_chk #(.N(N)) u_gib_rr_arbiter_chk (.*);
