// gib_fv_wrr: formal harness of the crossbar's weighted round-robin arbiter (gib_wrr_arbiter,
// one per bank, over the ports).
//
// Function: free requests, weights and advance. A request, once raised, is held until it is
//   granted with advance (a port's head flit waits until the crossbar takes it); weights change
//   only while no request is raised (they are configuration registers). Properties (clocked,
//   one expression each): the grant is one-hot or zero, only to a requester, and valid exactly
//   when some input requests; grant_idx names the granted input; no input starves: a waiting
//   requester sees at most (N - 1) x (2^WEIGHT_W - 1) grants to other inputs before its own.
// Latency, handshakes: as gib_wrr_arbiter; the harness adds none.
module gib_fv_wrr #(
    parameter int unsigned N        = 6,
    parameter int unsigned WEIGHT_W = 4
) (
    // Clock and reset
    input logic                       clk,
    input logic                       rst_n,
    // Free choices of the environment
    input logic [N-1:0]               req,
    input logic [N-1:0][WEIGHT_W-1:0] weight,
    input logic                       advance
);

  localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned Bound = (N - 1) * ((1 << WEIGHT_W) - 1);
  localparam int unsigned WaitW = $clog2(Bound + 2);

  logic [   N-1:0] grant;
  logic [IdxW-1:0] grant_idx;
  logic            grant_valid;

  gib_wrr_arbiter #(
      .N       (N),
      .WEIGHT_W(WEIGHT_W)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .weight     (weight),
      .advance    (advance),
      .grant      (grant),
      .grant_idx  (grant_idx),
      .grant_valid(grant_valid)
  );

  logic [N-1:0]               req_q;
  logic [N-1:0]               taken_q;
  logic [N-1:0][WEIGHT_W-1:0] weight_q;
  logic [N-1:0][   WaitW-1:0] wait_q;  // grants to others while the input waits
  logic                       past_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_q   <= '0;
      taken_q <= '0;
      wait_q  <= '0;
      past_q  <= 1'b0;
    end else begin
      req_q   <= req;
      taken_q <= grant & {N{advance}};
      past_q  <= 1'b1;
      for (int unsigned i = 0; i < N; i++) begin
        if (!req[i] || (grant[i] && advance)) wait_q[i] <= '0;
        else if (grant_valid && advance && (wait_q[i] != '1)) wait_q[i] <= wait_q[i] + 1'b1;
      end
    end
    weight_q <= weight;
  end

`ifdef GIB_FORMAL
  // The solver starts in reset
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_n);
`endif

  // Environment: requests held until taken; weights stable while any input requests
  m_req_hold :
  assume property (@(posedge clk) !rst_n || !past_q || ((req_q & ~taken_q & ~req) == '0));

  m_weight_stable :
  assume property (@(posedge clk) !rst_n || !past_q || (req_q == '0) || (weight == weight_q));

  a_onehot :
  assert property (@(posedge clk) !rst_n || ((grant & (grant - 1'b1)) == '0));

  a_grant_req :
  assert property (@(posedge clk) !rst_n || ((grant & ~req) == '0));

  a_grant_valid :
  assert property (@(posedge clk) !rst_n || (grant_valid == (req != '0)) &&
      (grant_valid == (grant != '0)));

  a_grant_idx :
  assert property (@(posedge clk) !rst_n || !grant_valid || grant[grant_idx]);

  logic starve;
  always_comb begin
    starve = 1'b0;
    for (int unsigned i = 0; i < N; i++) begin
      if (32'(wait_q[i]) > Bound) starve = 1'b1;
    end
  end

  // Invariant that makes the bound inductive: while input i waits, the pointer stays at or
  // before i (circular distance d_ptr from the pointer to i), and every input from the pointer
  // up to i gets at most 2^WEIGHT_W - 1 grants before i; so wait_q[i] <= Run x (N - 1 - d_ptr)
  // + run_q, with run_q < 2^WEIGHT_W - 1 (a run ends when it reaches the weight)
  localparam int unsigned Run = (1 << WEIGHT_W) - 1;
  logic wait_inv;
  always_comb begin
    wait_inv = 1'b1;
    for (int unsigned i = 0; i < N; i++) begin
      int unsigned d_ptr;
      d_ptr = (i >= 32'(u_arb.ptr_q)) ? i - 32'(u_arb.ptr_q) : i + N - 32'(u_arb.ptr_q);
      if (wait_q[i] != '0 && d_ptr != 0 &&
          32'(wait_q[i]) > Run * (N - 1 - d_ptr) + 32'(u_arb.run_q)) begin
        wait_inv = 1'b0;
      end
    end
  end

  a_ptr_range :
  assert property (@(posedge clk) !rst_n || (32'(u_arb.ptr_q) < N));

  a_run_bound :
  assert property (@(posedge clk) !rst_n || (32'(u_arb.run_q) < Run));

  a_wait_inv :
  assert property (@(posedge clk) !rst_n || wait_inv);

  a_no_starvation :
  assert property (@(posedge clk) !rst_n || !starve);

endmodule
