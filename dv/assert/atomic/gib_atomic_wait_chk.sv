// gib_atomic_wait_chk: starvation checker of the atomics of one bank, bound to every gib_bank.
//
// Checks: every atomic lookup in T3 finds a lock entry free (lk_free): T1 admits an atomic only
//   when it will (Atomics and exclusives unit, Throughput); and no atomic that has found its
//   line waits more than BOUND = 64 x LOCK_ENTRIES cycles to start while the bank performs
//   more than CFG.wdb_entries other atomics. An atomic is known by its write data buffer entry
//   (wdb_idx), which it keeps until it is answered. Its wait starts at its first T3 pass that
//   finds the line in the tags and replays (lock hit, same-set hazard, response room), and
//   ends at a T3 pass that starts it (ACT_ATOMIC) or answers it (ACT_RESP), or that does not
//   find the line (it then waits for memory: a fetch, a pending fill, a victim write). Every
//   atomic present when the wait started may go first (per-line order), and the bank holds at
//   most CFG.wdb_entries atomics, so more others than that within the bound is starvation.
// Latency, handshakes: observes only.
module gib_atomic_wait_chk #(
    parameter  string         CONFIG       = "datacenter_nvme",
    parameter  gib_pkg::cfg_t CFG          = gib_pkg::cfg_by_name(CONFIG),
    parameter  int unsigned   LOCK_ENTRIES = 2,
    localparam int unsigned   BOUND        = 64 * LOCK_ENTRIES
) (
    input logic                                 clk,
    input logic                                 rst_n,
    // T3 pass, its tag hit and its decision; the lock set and the lock entry query
    input gib_bank_pkg::op_t                    s3_op,
    input gib_bank_pkg::op_t                    s3_dec,
    input logic              [CFG.num_ways-1:0] hit_oh,
    input logic                                 lk_free,
    input logic                                 lk_set_en
);

  import gib_pkg::*;
  import gib_bank_pkg::*;

  localparam int unsigned N = CFG.wdb_entries;
  localparam int unsigned CntW = 16;

  logic                           t3_atomic;
  logic [WDB_IDX_W-1:0]           t3_idx;
  logic [        N-1:0]           waiting;
  logic [        N-1:0][CntW-1:0] wait_cyc;
  logic [        N-1:0][CntW-1:0] others;

  assign t3_atomic = s3_op.valid && src_is_lookup(s3_op.src) && (s3_op.req.op == OP_ATOMIC);
  assign t3_idx    = s3_op.req.wdb_idx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waiting  <= '0;
      wait_cyc <= '0;
      others   <= '0;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        if (waiting[i]) begin
          if (wait_cyc[i] != '1) wait_cyc[i] <= wait_cyc[i] + 1'b1;
          if (lk_set_en && !(t3_atomic && t3_idx == WDB_IDX_W'(i)) && others[i] != '1)
            others[i] <= others[i] + 1'b1;
        end
        if (t3_atomic && t3_idx == WDB_IDX_W'(i)) begin
          if (s3_dec.act == ACT_ATOMIC || s3_dec.act == ACT_RESP || hit_oh == '0) begin
            waiting[i] <= 1'b0;
          end else if (!waiting[i]) begin
            waiting[i]  <= 1'b1;
            wait_cyc[i] <= '0;
            others[i]   <= '0;
          end
        end
      end
    end
  end

  a_lock_entry_at_t3 :
  assert property (@(posedge clk) disable iff (!rst_n) t3_atomic |-> lk_free)
  else $error("gib_atomic_wait_chk: atomic in T3 without a free lock entry (wdb %0d)", t3_idx);

  for (genvar i = 0; i < N; i++) begin : g_wait
    a_no_starvation :
    assert property (@(posedge clk) disable iff (!rst_n) !(waiting[i] &&
        32'(wait_cyc[i]) > BOUND && 32'(others[i]) > N))
    else
      $error(
          "gib_atomic_wait_chk: atomic of wdb %0d waited %0d cycles while %0d others started",
          i,
          wait_cyc[i],
          others[i]
      );
  end

endmodule

bind gib_bank gib_atomic_wait_chk #(
    .CFG         (CFG),
    .LOCK_ENTRIES(LockEntries)
) u_gib_atomic_wait_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .s3_op    (u_tag_pipe.s3_q),
    .s3_dec   (u_tag_pipe.s3_d),
    .hit_oh   (u_tag_pipe.hit_oh3),
    .lk_free  (at_lk_free),
    .lk_set_en(at_lk_set_en)
);
