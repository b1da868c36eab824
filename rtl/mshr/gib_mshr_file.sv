// gib_mshr_file: miss status holding registers of one bank, with their data slots and fills.
//
// Function: CFG.mshrs_per_bank entries, each with line, set, reserved victim way, install flag,
//   prefetch flag and insertion level, PC and partition of the primary, allocation and issue
//   times, a target list (gib_bank_pkg::mshr_tgt_t: the primary plus CFG.mshr_secondaries) and
//   the byte mask of the write data merged into it. Each entry has a data slot in two
//   gib_ram_1r1w of one line per entry: the merge RAM holds the bytes of merged writes (written
//   at the write's D2: read-modify-write, the old slot read at its D1), the fill RAM the line
//   from memory, written whole in the cycle it arrives. The fill's data stages read both at D1
//   and merge them under the mask at D2 (fill_line) for the data array write and the fill
//   response buffer. Lookup (T3): line match, state of the match, victim ways reserved in a
//   set. Allocation, merge and release at T4. Misses issue by age in the best bandwidth class
//   (gib_mshr_issue); issue time stamped at allocation. A fill marks its entry filling (no merges
//   after that) and queues {entry, response, measured latency} for T1. An entry allocated by
//   an atomic has no target and accepts no secondary (mc_room low): the atomic replays until
//   the fill and is the first to use the line. A target of an exclusive read or of an
//   exclusive write (which reaches a merge or an allocation only when the monitor is armed
//   for it) is marked exclusive: the fill response answers it EXOKAY.
// Latency: lookup combinational; slot reads the cycle after dr_en; fill data written at once.
// Handshakes: miss_o valid/ready (valid from the staged register); fill_i valid only.
module gib_mshr_file #(
    parameter string         CONFIG     = "datacenter_nvme",
    parameter gib_pkg::cfg_t CFG        = gib_pkg::cfg_by_name(CONFIG),
    parameter int unsigned   BANK_INDEX = 0
) (
    // Clock and reset
    input logic clk,
    input logic rst_n,
    input logic [gib_pkg::TIME_W-1:0] now,
    input logic [gib_pkg::TIME_W-1:0] t4_now,  // now at the T3 of the T4 request
    // Lookup (T3)
    input logic [gib_pkg::LINE_ADDR_W-1:0] mc_line,
    input logic [gib_pkg::cfg_set_w(CFG)-1:0] mc_set,
    output logic mc_hit,
    output logic [gib_pkg::MSHR_IDX_W-1:0] mc_idx,
    output logic mc_filling,
    output logic mc_install,
    output logic mc_room,
    output logic mc_pf,
    output logic [CFG.num_ways-1:0] mc_resv_ways,
    output logic [4:0] mc_free_count,
    // Allocation and merge (T4): request fields from the T4 op
    input gib_pkg::line_req_t t4_req,
    input logic [gib_pkg::cfg_set_w(CFG)-1:0] t4_set,
    input logic ma_en,
    input logic ma_install,
    input logic [gib_pkg::cfg_way_w(CFG)-1:0] ma_way,
    output logic [gib_pkg::MSHR_IDX_W-1:0] ma_idx,
    input logic mm_en,
    input logic [gib_pkg::MSHR_IDX_W-1:0] mm_idx,
    // Fills from memory and the fill queue (popped at T1)
    gib_fill_if.dst fill_i,
    output logic fq_valid,
    output logic [gib_pkg::MSHR_IDX_W-1:0] fq_idx,
    output gib_pkg::axi_resp_e fq_resp,
    output logic [gib_pkg::TIME_W-1:0] fq_lat,
    output logic [gib_pkg::LINE_ADDR_W-1:0] fq_line,
    input logic fq_pop,
    output logic fq_overflow,
    // Fill at T4: entry fields and targets; the entry is released
    input logic mf_en,
    input logic [gib_pkg::MSHR_IDX_W-1:0] mf_idx,
    output logic [gib_pkg::LINE_ADDR_W-1:0] mf_line,
    output logic [gib_pkg::cfg_set_w(CFG)-1:0] mf_set,
    output logic [gib_pkg::cfg_way_w(CFG)-1:0] mf_way,
    output logic mf_install,
    output logic mf_dirty,
    output logic mf_pf,
    output gib_pkg::insert_e mf_insert,
    output logic [gib_pkg::PC_W-1:0] mf_pc,
    output logic [gib_pkg::PART_IDX_W-1:0] mf_part,
    output logic [gib_pkg::TIME_W-1:0] mf_t_alloc,
    output logic mf_no_pf,
    output logic [gib_bank_pkg::TGT_CNT_W-1:0] mf_ntgt,
    output gib_bank_pkg::mshr_tgt_t [gib_bank_pkg::MAX_TGTS-1:0] mf_tgts,
    // Data slots: read at D1 (a write merge or a fill), write data merged at D2, fill line D2
    input logic dr_en,
    input logic [gib_pkg::MSHR_IDX_W-1:0] dr_idx,
    input logic dw_en,
    input logic [gib_pkg::MSHR_IDX_W-1:0] dw_idx,
    input gib_pkg::line_wdata_t dw_data,
    output logic [gib_pkg::LINE_BITS-1:0] fill_line,
    // Miss requests; bandwidth regulation (configuration, allocation blocks for T4)
    gib_miss_req_if.src miss_o,
    input gib_pkg::bwreg_cfg_t bw_cfg,
    output gib_bank_pkg::bw_block_t bw_block,
    // Status
    output logic [gib_pkg::MAX_MSHRS-1:0] valid_vec,
    output logic [gib_pkg::MAX_MSHRS-1:0] release_vec,
    // Way reservations (valid entries that install), for the maintenance step unit
    output logic [gib_pkg::MAX_MSHRS-1:0] resv_vec,
    output logic [gib_pkg::MAX_MSHRS-1:0][gib_pkg::SET_IDX_W-1:0] resv_set,
    output logic [gib_pkg::MAX_MSHRS-1:0][gib_pkg::WAY_IDX_W-1:0] resv_way,
    // Power control of the slot RAMs
    input logic retain
);

  import gib_pkg::*;
  import gib_bank_pkg::*;

  localparam int unsigned N = CFG.mshrs_per_bank;
  localparam int unsigned IdxW = cfg_mshr_w(CFG);
  localparam int unsigned SetW = cfg_set_w(CFG);
  localparam int unsigned WayW = cfg_way_w(CFG);
  localparam int unsigned NTgt = 1 + CFG.mshr_secondaries;
  localparam int unsigned EntBits = $clog2(N);
  localparam int unsigned FqW = IdxW + AXI_RESP_W + TIME_W;
  // Master read ID {bank, entry}
  localparam logic [MID_W-1:0] BankBase = MID_W'(BANK_INDEX) << EntBits;

  if (!cfg_check(CFG) || (NTgt > MAX_TGTS) || (N > MAX_MSHRS)) begin : g_cfg_check
    $error("gib_mshr_file: illegal configuration");
  end

  logic      [   N-1:0]                  valid_q;
  logic      [   N-1:0]                  filling_q;
  logic      [   N-1:0]                  install_q;
  logic      [   N-1:0]                  pf_q;
  logic      [   N-1:0]                  np_q;  // no-prefetch hint of the training demand
  logic      [   N-1:0]                  nosec_q;  // allocated by an atomic: no secondary
  insert_e   [   N-1:0]                  insert_q;
  logic      [   N-1:0][LINE_ADDR_W-1:0] line_q;
  logic      [   N-1:0][       SetW-1:0] set_q;
  logic      [   N-1:0][       WayW-1:0] way_q;
  logic      [   N-1:0][       PC_W-1:0] pc_q;
  logic      [   N-1:0][ PART_IDX_W-1:0] part_q;
  logic      [   N-1:0][     TIME_W-1:0] t_alloc_q;
  logic      [   N-1:0][     TIME_W-1:0] t_issue_q;
  logic      [   N-1:0][  TGT_CNT_W-1:0] ntgt_q;
  mshr_tgt_t [   N-1:0][       NTgt-1:0] tgt_q;
  logic      [   N-1:0][ LINE_BYTES-1:0] mask_q;

  logic      [   N-1:0]                  match;
  logic      [   N-1:0]                  free_vec;
  logic      [   N-1:0]                  alloc_oh;
  logic      [IdxW-1:0]                  alloc_idx;
  mshr_tgt_t                             t4_tgt;
  logic                                  t4_is_wr;
  logic      [IdxW-1:0]                  mm_e;
  logic      [IdxW-1:0]                  mf_e;
  logic      [IdxW-1:0]                  dw_e;

  assign mm_e = mm_idx[IdxW-1:0];
  assign mf_e = mf_idx[IdxW-1:0];
  assign dw_e = dw_idx[IdxW-1:0];

  // ---------------------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------------------
  always_comb begin
    mc_resv_ways = '0;
    for (int unsigned e = 0; e < N; e++) begin
      match[e]    = valid_q[e] && (line_q[e] == mc_line);
      free_vec[e] = !valid_q[e];
      if (valid_q[e] && install_q[e] && set_q[e] == mc_set) mc_resv_ways[way_q[e]] = 1'b1;
    end
  end

  logic [N-1:0] match_onehot;
  gib_prio_enc #(
      .N(N)
  ) u_match (
      .in    (match),
      .found (mc_hit),
      .idx   (mc_idx[IdxW-1:0]),
      .onehot(match_onehot)
  );
  if (MSHR_IDX_W > IdxW) begin : g_idx_pad
    assign mc_idx[MSHR_IDX_W-1:IdxW] = '0;
    assign ma_idx[MSHR_IDX_W-1:IdxW] = '0;
    assign fq_idx[MSHR_IDX_W-1:IdxW] = '0;
  end

  assign mc_filling = filling_q[mc_idx[IdxW-1:0]];
  assign mc_install = install_q[mc_idx[IdxW-1:0]];
  assign mc_room    = (ntgt_q[mc_idx[IdxW-1:0]] < TGT_CNT_W'(NTgt)) && !nosec_q[mc_idx[IdxW-1:0]];
  assign mc_pf      = pf_q[mc_idx[IdxW-1:0]];

  always_comb begin
    mc_free_count = '0;
    for (int unsigned e = 0; e < N; e++) begin
      mc_free_count += 5'(free_vec[e]);
    end
  end

  logic alloc_found;
  gib_prio_enc #(
      .N(N)
  ) u_alloc (
      .in    (free_vec),
      .found (alloc_found),
      .idx   (alloc_idx),
      .onehot(alloc_oh)
  );

  assign ma_idx[IdxW-1:0] = alloc_idx;

  // ---------------------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------------------
  assign t4_is_wr         = op_is_write(t4_req.op);

  always_comb begin
    t4_tgt        = '0;
    t4_tgt.wr     = t4_is_wr;
    t4_tgt.excl   = (t4_req.op == OP_EXCL_READ) || (t4_req.op == OP_EXCL_WRITE);
    t4_tgt.port   = t4_req.port;
    t4_tgt.slot   = t4_is_wr ? RSLOT_W'(t4_req.wslot) : t4_req.rslot;
    // A read target is answered with the halves its beats use, as the port expects them
    t4_tgt.halves = t4_is_wr ? 2'b00 : rd_ret_halves(t4_req.byte_first, t4_req.byte_last);
    // ... the half that holds its first beat first (a burst that wraps may start in half 1)
    t4_tgt.first  = !t4_is_wr && t4_req.first_half;
  end

  logic            fill_take;
  logic [IdxW-1:0] fill_e;

  assign fill_take = fill_i.valid;
  assign fill_e    = fill_i.flit.mshr_id[IdxW-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q   <= '0;
      filling_q <= '0;
    end else begin
      if (ma_en) begin
        valid_q[alloc_idx]   <= 1'b1;
        filling_q[alloc_idx] <= 1'b0;
      end
      if (fill_take) filling_q[fill_e] <= 1'b1;
      if (mf_en) begin
        valid_q[mf_e]   <= 1'b0;
        filling_q[mf_e] <= 1'b0;
      end
    end
  end

  // Entry fields (datapath, written with the entry)
  always_ff @(posedge clk) begin
    if (ma_en) begin
      install_q[alloc_idx] <= ma_install;
      pf_q[alloc_idx] <= (t4_req.op == OP_PREFETCH);
      np_q[alloc_idx] <= t4_req.no_prefetch;
      nosec_q[alloc_idx] <= (t4_req.op == OP_ATOMIC);
      insert_q[alloc_idx] <= t4_req.insert;
      line_q[alloc_idx] <= t4_req.line_addr;
      set_q[alloc_idx] <= t4_set;
      way_q[alloc_idx] <= ma_way;
      pc_q[alloc_idx] <= t4_req.pc;
      part_q[alloc_idx] <= t4_req.partition;
      t_alloc_q[alloc_idx] <= t4_now;
      t_issue_q[alloc_idx] <= now;  // issue stamp: now at allocation
      // A prefetch, an atomic or a fetch and lock has no target; a demand primary is target 0
      // A tracking read (snoop filter) is answered by its hit after the fill: no target either
      ntgt_q[alloc_idx]    <= (t4_req.op == OP_PREFETCH || t4_req.op == OP_ATOMIC ||
                               t4_req.op == OP_LOCK_FETCH || coh_is_tracking(
          t4_req.coh
      )) ? '0 : TGT_CNT_W'(1'b1);
      tgt_q[alloc_idx][0] <= t4_tgt;
    end
    if (mm_en) begin
      tgt_q[mm_e][ntgt_q[mm_e]] <= t4_tgt;
      ntgt_q[mm_e]              <= ntgt_q[mm_e] + TGT_CNT_W'(1'b1);
      // A demand target turns a prefetch into a demand miss (installed at MRU, not prefetched);
      // the fill then trains with the merging demand's PC, partition, time and hint
      pf_q[mm_e]                <= 1'b0;
      if (pf_q[mm_e]) begin
        np_q[mm_e]      <= t4_req.no_prefetch;
        pc_q[mm_e]      <= t4_req.pc;
        part_q[mm_e]    <= t4_req.partition;
        t_alloc_q[mm_e] <= t4_now;
      end
    end
  end

  // Write byte mask: cleared at allocation (T4), extended by each write's strobes at its D2.
  // The same-set hazard keeps a second write to the line out of T3 until the first has left
  // D2; a fill reaches T4 at least three cycles after the last merge's T3, so the last
  // merge's D2 is at the latest in the fill's T4 (forwarded into mf_mask).
  always_ff @(posedge clk) begin
    if (ma_en) mask_q[alloc_idx] <= '0;
    if (dw_en) mask_q[dw_e] <= mask_q[dw_e] | dw_data.strb;
  end

  // ---------------------------------------------------------------------------------------
  // Data slots: merge RAM (write bytes) and fill RAM (memory line), one line per entry
  // ---------------------------------------------------------------------------------------
  logic [LINE_BITS-1:0] merge_rdata;
  logic [LINE_BITS-1:0] merge_wdata;
  logic [LINE_BITS-1:0] fill_rdata;

  // Read-modify-write of a merge: the slot was read at the write's D1
  always_comb begin
    for (int unsigned b = 0; b < LINE_BYTES; b++) begin
      merge_wdata[b*8+:8] = dw_data.strb[b] ? dw_data.data[b*8+:8] : merge_rdata[b*8+:8];
    end
  end

  gib_ram_1r1w #(
      .DEPTH(N),
      .WIDTH(LINE_BITS)
  ) u_merge_ram (
      .clk     (clk),
      .we      (dw_en),
      .waddr   (dw_e),
      .wdata   (merge_wdata),
      .re      (dr_en),
      .raddr   (dr_idx[IdxW-1:0]),
      .rdata   (merge_rdata),
      .retain  (retain),
      .power_en(1'b1)
  );

  gib_ram_1r1w #(
      .DEPTH(N),
      .WIDTH(LINE_BITS)
  ) u_fill_ram (
      .clk     (clk),
      .we      (fill_take),
      .waddr   (fill_e),
      .wdata   (fill_i.flit.data),
      .re      (dr_en),
      .raddr   (dr_idx[IdxW-1:0]),
      .rdata   (fill_rdata),
      .retain  (retain),
      .power_en(1'b1)
  );

  // The fill's mask travels with it from T4 (where the entry is released) to D2. A write that
  // merged in the fill's arrival cycle (its T3 saw the entry not yet filling) is at D2 in the
  // fill's T4: its strobes are added here
  logic [LINE_BYTES-1:0] mf_mask;
  logic                  mf_en_q;
  logic [LINE_BYTES-1:0] fmask_d1_q;
  logic [LINE_BYTES-1:0] fmask_d2_q;

  always_ff @(posedge clk) begin
    if (!rst_n) mf_en_q <= 1'b0;
    else mf_en_q <= mf_en;
  end

  assign mf_mask = mask_q[mf_e] | ((dw_en && dw_e == mf_e) ? dw_data.strb : '0);

  always_ff @(posedge clk) begin
    if (mf_en) fmask_d1_q <= mf_mask;
    if (mf_en_q) fmask_d2_q <= fmask_d1_q;
  end

  always_comb begin
    for (int unsigned b = 0; b < LINE_BYTES; b++) begin
      fill_line[b*8+:8] = fmask_d2_q[b] ? merge_rdata[b*8+:8] : fill_rdata[b*8+:8];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Fill queue: one entry per MSHR, so it never overflows; falls through when empty, so a fill
  // enters T1 in its arrival cycle
  // ---------------------------------------------------------------------------------------
  logic [ FqW-1:0] fq_in;
  logic [ FqW-1:0] fq_out;
  logic            fq_in_ready;
  logic [IdxW-1:0] fq_e;

  assign fq_in = {fill_e, fill_i.flit.resp, now - t_issue_q[fill_e]};

  logic [$clog2(N+1)-1:0] fill_q_count;
  logic                   fill_q_full;
  logic                   fill_q_empty;
  gib_fifo #(
      .WIDTH       (FqW),
      .DEPTH       (N),
      .FALL_THROUGH(1)
  ) u_fill_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fill_take),
      .in_ready (fq_in_ready),
      .in_data  (fq_in),
      .out_valid(fq_valid),
      .out_ready(fq_pop),
      .out_data (fq_out),
      .count    (fill_q_count),
      .full     (fill_q_full),
      .empty    (fill_q_empty)
  );

  assign fq_overflow             = fill_take && !fq_in_ready;
  assign {fq_e, fq_resp, fq_lat} = fq_out;
  assign fq_idx[IdxW-1:0]        = fq_e;
  assign fq_line                 = line_q[fq_e];

  // Fill fields at T4
  assign mf_line                 = line_q[mf_e];
  assign mf_set                  = set_q[mf_e];
  assign mf_way                  = way_q[mf_e];
  assign mf_install              = install_q[mf_e];
  assign mf_dirty                = |mf_mask;
  assign mf_pf                   = pf_q[mf_e];
  assign mf_insert               = insert_q[mf_e];
  assign mf_pc                   = pc_q[mf_e];
  assign mf_part                 = part_q[mf_e];
  assign mf_t_alloc              = t_alloc_q[mf_e];
  assign mf_no_pf                = np_q[mf_e];
  assign mf_ntgt                 = ntgt_q[mf_e];
  always_comb begin
    mf_tgts = '0;
    for (int unsigned t = 0; t < NTgt; t++) begin
      mf_tgts[t] = tgt_q[mf_e][t];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Miss request issue: allocation order within the best partition class (gib_mshr_issue)
  // ---------------------------------------------------------------------------------------
  logic [      IdxW-1:0] iq_out;
  logic [PART_IDX_W-1:0] iq_part;

  gib_mshr_issue #(
      .CFG(CFG)
  ) u_issue (
      .clk       (clk),
      .rst_n     (rst_n),
      .bw_cfg    (bw_cfg),
      .part_class(miss_o.part_class),
      .alloc_en  (ma_en),
      .alloc_idx (alloc_idx),
      .alloc_part(t4_req.partition),
      .free_count(mc_free_count),
      .miss_valid(miss_o.valid),
      .miss_ready(miss_o.ready),
      .miss_idx  (iq_out),
      .miss_part (iq_part),
      .part_wait (miss_o.part_wait),
      .bw_block  (bw_block)
  );

  assign miss_o.flit.mshr_id   = BankBase | MID_W'(iq_out);
  assign miss_o.flit.line_addr = line_q[iq_out];
  assign miss_o.flit.partition = iq_part;

  always_comb begin
    valid_vec   = '0;
    release_vec = '0;
    resv_vec    = '0;
    resv_set    = '0;
    resv_way    = '0;
    for (int unsigned e = 0; e < N; e++) begin
      valid_vec[e]          = valid_q[e];
      resv_vec[e]           = valid_q[e] && install_q[e];
      resv_set[e][SetW-1:0] = set_q[e];
      resv_way[e][WayW-1:0] = way_q[e];
    end
    if (mf_en) release_vec[mf_idx] = 1'b1;
  end

  logic unused;
  assign unused = ^{alloc_oh, fill_i.flit.mshr_id, t4_req, mm_idx, mf_idx, dr_idx, dw_idx};

  // Status outputs of common cells that this module does not need
  logic unused_cell_outputs;
  assign unused_cell_outputs = ^{match_onehot, alloc_found, fill_q_count, fill_q_full,
      fill_q_empty};

endmodule
