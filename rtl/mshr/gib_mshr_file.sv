// gib_mshr_file: miss status holding registers of one bank, merge buffer and fill capture.
//
// Function: CFG.mshrs_per_bank entries, each with line, set, reserved victim way, install flag,
//   prefetch flag and insertion level, PC and partition of the primary, allocation and issue
//   timestamps, a target list (primary plus CFG.mshr_secondaries: read or write, port, slot)
//   and a byte mask of merged write data. Write data lives in a data slot (gib_ram_1r1w,
//   2 x mshrs_per_bank lines), which after the fill holds the merged line for the target
//   responses: the MSHR is released at the fill's T4 while its slot stays with the fill
//   response buffer until the last target has been answered. Lookup (T3): line match, state
//   of the match, victim ways reserved in a set. Allocation, merge and fill at T4. Miss
//   requests leave in allocation order; the issue time is stamped at allocation. A fill is
//   captured into a four-entry queue at once (the entry is marked filling, so no target merges
//   after it) and its measured latency (now - issue time) computed.
// Latency: lookup combinational; merge buffer read data the cycle after mb_rd_en; fill data at
//   T4 from a register chain (T1 pop, T2, T3, T4).
// Handshakes: miss_o valid/ready (valid from the issue queue register); fill_i valid only.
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
    output logic mc_slot_avail,
    // Merge buffer read (T3), data at T4
    input logic mb_rd_en,
    input logic [gib_pkg::MSHR_IDX_W-1:0] mb_rd_mshr,
    // Allocation and merge (T4): request fields from the T4 op
    input gib_pkg::line_req_t t4_req,
    input logic [gib_pkg::cfg_set_w(CFG)-1:0] t4_set,
    input logic ma_en,
    input logic ma_install,
    input logic [gib_pkg::cfg_way_w(CFG)-1:0] ma_way,
    input logic mm_en,
    input logic [gib_pkg::MSHR_IDX_W-1:0] mm_idx,
    // Fill capture and queue (popped at T1)
    gib_fill_if.dst fill_i,
    output logic fq_valid,
    output logic [gib_pkg::MSHR_IDX_W-1:0] fq_idx,
    output gib_pkg::axi_resp_e fq_resp,
    output logic [gib_pkg::TIME_W-1:0] fq_lat,
    output logic [gib_pkg::LINE_ADDR_W-1:0] fq_line,
    input logic fq_pop,
    output logic fq_overflow,
    // Fill at T4: entry fields, merged line, release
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
    output logic [gib_pkg::LINE_BITS-1:0] mf_merged,
    output logic [2:0] mf_ntgt,
    output logic [4:0][9:0] mf_tgts,  // {write, port[2:0], slot[5:0]}
    output logic [5:0] mf_slot,
    // Data slot read for the fill response buffer (when T3 does not read) and slot free
    input logic dr_req,
    input logic [5:0] dr_slot,
    output logic dr_gnt,
    output logic [gib_pkg::LINE_BITS-1:0] dr_data,
    input logic sl_free_en,
    input logic [5:0] sl_free_idx,
    // Miss requests
    gib_miss_req_if.src miss_o,
    // Status
    output logic [gib_pkg::MAX_MSHRS-1:0] valid_vec,
    output logic [gib_pkg::MAX_MSHRS-1:0] release_vec,
    // Power control of the data slot RAM
    input logic retain
);

  import gib_pkg::*;

  localparam int unsigned N = CFG.mshrs_per_bank;
  localparam int unsigned IdxW = cfg_mshr_w(CFG);
  localparam int unsigned SetW = cfg_set_w(CFG);
  localparam int unsigned WayW = cfg_way_w(CFG);
  localparam int unsigned NTgt = 1 + CFG.mshr_secondaries;
  localparam int unsigned NSlot = 2 * N;
  localparam int unsigned SlotW = $clog2(NSlot);
  localparam int unsigned EntBits = $clog2(N);
  localparam int unsigned FqW = IdxW + AXI_RESP_W + TIME_W + LINE_BITS;
  // Master read ID {bank, entry}
  localparam logic [MID_W-1:0] BankBase = MID_W'(BANK_INDEX) << EntBits;

  if (!cfg_check(CFG) || (NSlot > 64)) begin : g_cfg_check
    $error("gib_mshr_file: illegal configuration");
  end

  typedef logic [9:0] tgt_t;

  logic [N-1:0] valid_q;
  logic [N-1:0] filling_q;
  logic [N-1:0] install_q;
  logic [N-1:0] pf_q;
  logic [N-1:0] np_q;  // no-prefetch hint of the demand that trains on the fill
  insert_e [N-1:0] insert_q;
  logic [N-1:0][LINE_ADDR_W-1:0] line_q;
  logic [N-1:0][SetW-1:0] set_q;
  logic [N-1:0][WayW-1:0] way_q;
  logic [N-1:0][PC_W-1:0] pc_q;
  logic [N-1:0][PART_IDX_W-1:0] part_q;
  logic [N-1:0][TIME_W-1:0] t_alloc_q;
  logic [N-1:0][TIME_W-1:0] t_issue_q;
  logic [N-1:0][SlotW-1:0] slot_q;
  logic [N-1:0][2:0] ntgt_q;
  tgt_t [N-1:0][NTgt-1:0] tgt_q;
  logic [N-1:0][LINE_BYTES-1:0] mask_q;
  logic [NSlot-1:0] slot_busy_q;

  logic [N-1:0] match;
  logic [N-1:0] free_vec;
  logic [N-1:0] alloc_oh;
  logic [IdxW-1:0] alloc_idx;
  logic [NSlot-1:0] slot_free_vec;
  logic [SlotW-1:0] alloc_slot;
  logic slot_found;
  tgt_t t4_tgt;
  logic t4_is_wr;
  logic [LINE_BITS-1:0] mb_rdata;
  logic [LINE_BITS-1:0] mb_wdata;
  logic mb_we;
  logic [SlotW-1:0] mb_waddr;
  logic mb_re;
  logic [SlotW-1:0] mb_raddr;
  logic [IdxW-1:0] mm_e;
  logic [IdxW-1:0] mf_e;

  assign mm_e = mm_idx[IdxW-1:0];
  assign mf_e = mf_idx[IdxW-1:0];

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
  end

  assign mc_filling = filling_q[mc_idx[IdxW-1:0]];
  assign mc_install = install_q[mc_idx[IdxW-1:0]];
  assign mc_room    = ntgt_q[mc_idx[IdxW-1:0]] < 3'(NTgt);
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

  assign slot_free_vec = ~slot_busy_q;

  logic [NSlot-1:0] slot_onehot;
  gib_prio_enc #(
      .N(NSlot)
  ) u_slot (
      .in    (slot_free_vec),
      .found (slot_found),
      .idx   (alloc_slot),
      .onehot(slot_onehot)
  );

  assign mc_slot_avail = slot_found;

  // ---------------------------------------------------------------------------------------
  // Entry state
  // ---------------------------------------------------------------------------------------
  assign t4_is_wr      = (t4_req.op == OP_WRITE);
  assign t4_tgt        = {t4_is_wr, t4_req.port, t4_is_wr ? RSLOT_W'(t4_req.wslot) : t4_req.rslot};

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

  always_ff @(posedge clk) begin
    if (ma_en) begin
      install_q[alloc_idx] <= ma_install;
      pf_q[alloc_idx]      <= (t4_req.op == OP_PREFETCH);
      np_q[alloc_idx]      <= t4_req.no_prefetch;
      insert_q[alloc_idx]  <= t4_req.insert;
      line_q[alloc_idx]    <= t4_req.line_addr;
      set_q[alloc_idx]     <= t4_set;
      way_q[alloc_idx]     <= ma_way;
      pc_q[alloc_idx]      <= t4_req.pc;
      part_q[alloc_idx]    <= t4_req.partition;
      t_alloc_q[alloc_idx] <= t4_now;
      t_issue_q[alloc_idx] <= now;  // issue stamp: now at allocation
      slot_q[alloc_idx]    <= alloc_slot;
      // A prefetch has no target; a demand primary is target 0
      ntgt_q[alloc_idx]    <= (t4_req.op == OP_PREFETCH) ? 3'd0 : 3'd1;
      tgt_q[alloc_idx][0]  <= t4_tgt;
      mask_q[alloc_idx]    <= t4_is_wr ? t4_req.strb : '0;
    end
    if (mm_en) begin
      tgt_q[mm_e][ntgt_q[mm_e]] <= t4_tgt;
      ntgt_q[mm_e]              <= ntgt_q[mm_e] + 3'd1;
      if (t4_is_wr) mask_q[mm_e] <= mask_q[mm_e] | t4_req.strb;
      // A demand target turns a prefetch into a demand miss (installed at MRU, not prefetched);
      // the fill then trains with the merging demand's PC, partition, time and hint
      pf_q[mm_e] <= 1'b0;
      if (pf_q[mm_e]) begin
        np_q[mm_e]      <= t4_req.no_prefetch;
        pc_q[mm_e]      <= t4_req.pc;
        part_q[mm_e]    <= t4_req.partition;
        t_alloc_q[mm_e] <= t4_now;
      end
    end
  end

  // Data slots: taken at allocation, freed after the fill (no targets) or by the response
  // buffer after the last target
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_busy_q <= '0;
    end else begin
      if (ma_en) slot_busy_q[alloc_slot] <= 1'b1;
      if (mf_en && ntgt_q[mf_e] == 3'd0) slot_busy_q[slot_q[mf_e]] <= 1'b0;
      if (sl_free_en) slot_busy_q[SlotW'(sl_free_idx)] <= 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Merge buffer / data slots: read at T3 (or for the response buffer), write at T4
  // ---------------------------------------------------------------------------------------
  logic [LINE_BITS-1:0] fd2_q;
  logic [LINE_BITS-1:0] fd3_q;
  logic [LINE_BITS-1:0] fd4_q;
  logic                 fv2_q;
  logic                 fv3_q;
  logic [LINE_BITS-1:0] fq_data;

  always_comb begin
    mb_we    = 1'b0;
    mb_waddr = slot_q[mm_e];
    mb_wdata = t4_req.data;
    if (ma_en && t4_is_wr) begin
      mb_we    = 1'b1;
      mb_waddr = alloc_slot;
    end else if (mm_en && t4_is_wr) begin
      mb_we = 1'b1;
      for (int unsigned b = 0; b < LINE_BYTES; b++) begin
        mb_wdata[b*8+:8] = t4_req.strb[b] ? t4_req.data[b*8+:8] : mb_rdata[b*8+:8];
      end
    end else if (mf_en) begin
      mb_we    = 1'b1;
      mb_waddr = slot_q[mf_e];
      mb_wdata = mf_merged;
    end
  end

  // The fill's bytes under the merge mask come from the merge buffer
  always_comb begin
    for (int unsigned b = 0; b < LINE_BYTES; b++) begin
      mf_merged[b*8+:8] = mask_q[mf_e][b] ? mb_rdata[b*8+:8] : fd4_q[b*8+:8];
    end
  end

  assign mb_re    = mb_rd_en || dr_req;
  assign mb_raddr = mb_rd_en ? slot_q[mb_rd_mshr[IdxW-1:0]] : dr_slot[SlotW-1:0];
  assign dr_gnt   = dr_req && !mb_rd_en;
  assign dr_data  = mb_rdata;

  gib_ram_1r1w #(
      .DEPTH(NSlot),
      .WIDTH(LINE_BITS)
  ) u_slots (
      .clk     (clk),
      .we      (mb_we),
      .waddr   (mb_waddr),
      .wdata   (mb_wdata),
      .re      (mb_re),
      .raddr   (mb_raddr),
      .rdata   (mb_rdata),
      .retain  (retain),
      .power_en(1'b1)
  );

  // ---------------------------------------------------------------------------------------
  // Fill queue and fill data chain
  // ---------------------------------------------------------------------------------------
  logic [ FqW-1:0] fq_in;
  logic [ FqW-1:0] fq_out;
  logic            fq_in_ready;
  logic [IdxW-1:0] fq_e;

  assign fq_in = {fill_e, fill_i.flit.resp, now - t_issue_q[fill_e], fill_i.flit.data};

  logic [$clog2(4+1)-1:0] fill_q_count;
  logic                   fill_q_full;
  logic                   fill_q_empty;
  gib_fifo #(
      .WIDTH       (FqW),
      .DEPTH       (4),
      .FALL_THROUGH(0)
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

  assign fq_overflow                      = fill_take && !fq_in_ready;
  assign {fq_e, fq_resp, fq_lat, fq_data} = fq_out;
  always_comb begin
    fq_idx           = '0;
    fq_idx[IdxW-1:0] = fq_e;
  end
  assign fq_line = line_q[fq_e];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fv2_q <= 1'b0;
      fv3_q <= 1'b0;
    end else begin
      fv2_q <= fq_pop;
      fv3_q <= fv2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (fq_pop) fd2_q <= fq_data;
    if (fv2_q) fd3_q <= fd2_q;
    if (fv3_q) fd4_q <= fd3_q;
  end

  // Fill fields at T4
  assign mf_line    = line_q[mf_e];
  assign mf_set     = set_q[mf_e];
  assign mf_way     = way_q[mf_e];
  assign mf_install = install_q[mf_e];
  assign mf_dirty   = |mask_q[mf_e];
  assign mf_pf      = pf_q[mf_e];
  assign mf_insert  = insert_q[mf_e];
  assign mf_pc      = pc_q[mf_e];
  assign mf_part    = part_q[mf_e];
  assign mf_t_alloc = t_alloc_q[mf_e];
  assign mf_no_pf   = np_q[mf_e];
  assign mf_ntgt    = ntgt_q[mf_e];
  assign mf_slot    = 6'(slot_q[mf_e]);
  always_comb begin
    mf_tgts = '0;
    for (int unsigned t = 0; t < NTgt; t++) begin
      mf_tgts[t] = tgt_q[mf_e][t];
    end
  end

  // ---------------------------------------------------------------------------------------
  // Miss request issue, in allocation order
  // ---------------------------------------------------------------------------------------
  logic [       IdxW-1:0] iq_out;

  logic                   issue_q_in_ready;
  logic [$clog2(N+1)-1:0] issue_q_count;
  logic                   issue_q_full;
  logic                   issue_q_empty;
  gib_fifo #(
      .WIDTH       (IdxW),
      .DEPTH       (N),
      .FALL_THROUGH(0)
  ) u_issue_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ma_en),
      .in_ready (issue_q_in_ready),
      .in_data  (alloc_idx),
      .out_valid(miss_o.valid),
      .out_ready(miss_o.ready),
      .out_data (iq_out),
      .count    (issue_q_count),
      .full     (issue_q_full),
      .empty    (issue_q_empty)
  );

  assign miss_o.flit.mshr_id   = BankBase | MID_W'(iq_out);
  assign miss_o.flit.line_addr = line_q[iq_out];

  always_comb begin
    valid_vec   = '0;
    release_vec = '0;
    for (int unsigned e = 0; e < N; e++) begin
      valid_vec[e] = valid_q[e];
    end
    if (mf_en) release_vec[mf_idx] = 1'b1;
  end

  logic unused;
  assign unused = ^{alloc_oh, fill_i.flit.mshr_id, t4_req, dr_slot, sl_free_idx, mb_rd_mshr, mm_idx,
                    mf_idx};

  // Status outputs of common cells that this module does not need
  logic unused_cell_outputs;
  assign unused_cell_outputs = ^{match_onehot, alloc_found, slot_onehot, fill_q_count,
      fill_q_full, fill_q_empty, issue_q_in_ready, issue_q_count, issue_q_full, issue_q_empty};

endmodule
