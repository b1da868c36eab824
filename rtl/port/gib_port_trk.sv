// gib_port_trk: tracking table and read acknowledge (RACK) of a coherent slave port.
//
// Function: CFG.snp_trk_per_port entries, each the line of one outstanding tracking read
//   (ReadShared, ReadClean, ReadNotSharedDirty, ReadUnique, CleanUnique, MakeUnique), taken at
//   its AR handshake. Every read (AR) that completes on R (RLAST taken) enters the completion
//   queue in R order; each s_rack pulse (the master acknowledges every read on an ACE port, in R
//   completion order) pops one. An atomic's R data is not reported (a write transaction, which
//   RACK does not acknowledge). A popped tracking read marks its entry for RACK: the RACK
//   register sends one SNP_RSP_RACK flit {port, bank_of(line), line} per marked entry and frees
//   the entry when the flit is taken. Also counts the outstanding reads of more than one line
//   request (deadlock freedom: never beside a tracking read).
// Latency: RLAST taken in cycle k -> queued in k+1 (the earliest RACK is in k+1); s_rack in
//   cycle j -> entry marked in j+1 -> RACK flit valid in j+2.
// Handshakes: rack_valid/rack_take; rack_valid and rack_flit held until taken. start_ok (from
//   registers) keeps the completion queue from overflowing: a new R burst may start only while
//   the queue has room for it and for the two bursts that may be between RLAST emission and
//   the RLAST handshake (the port's release FIFO).
module gib_port_trk #(
    parameter string         CONFIG     = "datacenter_nvme",
    parameter gib_pkg::cfg_t CFG        = gib_pkg::cfg_by_name(CONFIG),
    parameter int unsigned   PORT_INDEX = 0
) (
    // Clock and reset
    input logic clk,
    input logic rst_n,
    // Coherence enabled on this port (RACKs are counted only then)
    input logic coh_on,
    // Table entry claim at a tracking read's AR handshake
    input logic alloc,
    input logic [gib_pkg::LINE_ADDR_W-1:0] alloc_line,
    output logic free,
    output logic [gib_port_pkg::TRK_IDX_W-1:0] free_idx,
    output logic any,
    output logic [gib_port_pkg::MAX_TRK-1:0] entries,  // valid entries (for the checker)
    // Reads of more than one line request: accepted, completed, any outstanding
    input logic multi_inc,
    output logic multi_any,
    // Read completions (RLAST of a read taken) in R order
    input logic rdone_valid,
    input logic rdone_multi,
    input logic rdone_trk,
    input logic [gib_port_pkg::TRK_IDX_W-1:0] rdone_trk_idx,
    output logic start_ok,
    output logic [gib_port_pkg::RACK_CNT_W-1:0] rack_wait,  // reads queued (for the checker)
    // ACE read acknowledge
    input logic s_rack,
    // RACK flit toward the snoop response arbiter
    output logic rack_valid,
    output gib_pkg::snp_rsp_t rack_flit,
    input logic rack_take
);

  import gib_pkg::*;
  import gib_port_pkg::*;

  localparam int unsigned T = CFG.snp_trk_per_port;
  localparam int unsigned CQ_DEPTH = RACK_DEPTH;  // completed reads waiting for their RACK
  localparam int unsigned CQ_CNT_W = RACK_CNT_W;
  localparam int unsigned MULTI_W = 8;  // at most ids_tracked x bursts outstanding

  generate
    if (!cfg_check(CFG)) begin : g_cfg_bad
      $error("gib_port_trk: illegal configuration");
    end
    if (T > MAX_TRK) begin : g_trk_bad
      $error("gib_port_trk: snp_trk_per_port above %0d", MAX_TRK);
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Tracking table
  // ---------------------------------------------------------------------------------------
  logic [          T-1:0]                  valid_q;
  logic [          T-1:0]                  pend_q;  // RACK received, flit not yet loaded
  logic [          T-1:0][LINE_ADDR_W-1:0] line_q;
  logic [    MAX_TRK-1:0]                  free_in;
  logic [    MAX_TRK-1:0]                  pend_in;
  logic [    MAX_TRK-1:0]                  free_oh;
  logic [    MAX_TRK-1:0]                  pend_oh;
  logic                                    pend_any;
  logic [  TRK_IDX_W-1:0]                  pend_enc;
  logic [LINE_ADDR_W-1:0]                  rack_line;

  // Encoders over MAX_TRK entries (those at or above T are never free nor marked), so the
  // entry index has one width in every configuration
  always_comb begin
    free_in = '0;
    pend_in = '0;
    entries = '0;
    for (int unsigned e = 0; e < T; e++) begin
      entries[e] = valid_q[e];
      free_in[e] = !valid_q[e];
      pend_in[e] = pend_q[e];
    end
  end

  gib_prio_enc #(
      .N(MAX_TRK)
  ) u_free_enc (
      .in    (free_in),
      .found (free),
      .idx   (free_idx),
      .onehot(free_oh)
  );

  gib_prio_enc #(
      .N(MAX_TRK)
  ) u_pend_enc (
      .in    (pend_in),
      .found (pend_any),
      .idx   (pend_enc),
      .onehot(pend_oh)
  );

  assign any = |valid_q;

  // ---------------------------------------------------------------------------------------
  // Completion queue: one entry per completed read, popped by RACK
  // ---------------------------------------------------------------------------------------
  logic                 cq_push;
  logic                 cq_in_ready;
  logic                 cq_valid;
  logic                 cq_pop;
  logic                 cq_trk;
  logic [TRK_IDX_W-1:0] cq_idx;
  logic [ CQ_CNT_W-1:0] cq_count;
  logic                 cq_full;
  logic                 cq_empty;

  assign cq_push = coh_on && rdone_valid;
  assign cq_pop  = coh_on && s_rack && cq_valid;

  gib_fifo #(
      .WIDTH       (1 + TRK_IDX_W),
      .DEPTH       (CQ_DEPTH),
      .FALL_THROUGH(1'b0)
  ) u_cq (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (cq_push),
      .in_ready (cq_in_ready),
      .in_data  ({rdone_trk, rdone_trk_idx}),
      .out_valid(cq_valid),
      .out_ready(cq_pop),
      .out_data ({cq_trk, cq_idx}),
      .count    (cq_count),
      .full     (cq_full),
      .empty    (cq_empty)
  );

  // Room for the burst about to start and for up to two bursts past their RLAST emission; the
  // count does not tell their kinds, so R also waits for it before an atomic (which takes none)
  assign start_ok  = !coh_on || (cq_count <= CQ_CNT_W'(CQ_DEPTH - 3));
  assign rack_wait = cq_count;

  // ---------------------------------------------------------------------------------------
  // RACK register
  // ---------------------------------------------------------------------------------------
  logic                 rack_valid_q;
  logic [TRK_IDX_W-1:0] rack_idx_q;
  logic                 rack_load;

  assign rack_load = pend_any && (!rack_valid_q || rack_take);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rack_valid_q <= 1'b0;
      rack_idx_q   <= '0;
    end else if (rack_load) begin
      rack_valid_q <= 1'b1;
      rack_idx_q   <= pend_enc;
    end else if (rack_take) begin
      rack_valid_q <= 1'b0;
    end
  end

  always_comb begin
    rack_line = '0;
    for (int unsigned e = 0; e < T; e++) begin
      if (rack_idx_q == TRK_IDX_W'(e)) rack_line = line_q[e];
    end
  end

  always_comb begin
    rack_flit           = '0;
    rack_flit.kind      = SNP_RSP_RACK;
    rack_flit.port      = PORT_IDX_W'(PORT_INDEX);
    rack_flit.line_addr = rack_line;
    rack_flit.bank      = bank_of(CFG, rack_flit.line_addr);
  end

  assign rack_valid = rack_valid_q;

  // Table update: claim at AR, RACK marks, freed when the RACK flit is taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      pend_q  <= '0;
    end else begin
      for (int unsigned e = 0; e < T; e++) begin
        if (alloc && free_oh[e]) valid_q[e] <= 1'b1;
        else if (rack_take && rack_idx_q == TRK_IDX_W'(e)) valid_q[e] <= 1'b0;
        if (cq_pop && cq_trk && cq_idx == TRK_IDX_W'(e)) pend_q[e] <= 1'b1;
        else if (rack_load && pend_oh[e]) pend_q[e] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned e = 0; e < T; e++) begin
      if (alloc && free_oh[e]) line_q[e] <= alloc_line;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Reads of more than one line request outstanding (AR handshake to RLAST taken)
  // ---------------------------------------------------------------------------------------
  logic [MULTI_W-1:0] multi_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      multi_q <= '0;
    end else begin
      multi_q <= multi_q + MULTI_W'(multi_inc) - MULTI_W'(rdone_valid && rdone_multi);
    end
  end

  assign multi_any = (multi_q != '0);

  logic unused_signals;
  assign unused_signals = ^{cq_in_ready, cq_full, cq_empty};

endmodule
