// gib_mut_rob_miter: equivalence miter of the read reorder buffer gib_port_rob and its mutant
//   gib_port_rob_mut (built from a mutant table row by dv/mutants/equiv.sh), smallest shipped
//   configuration (8 slots, 4 ordering-table entries, 64-bit R data).
//
// Function: free inputs play the port (claims, slot allocations, read returns, R ready); both
//   copies see the same inputs and start in the same state (reset, and equal values in the
//   registers and RAM words that have no reset). Assumed, the port's rule: an allocation takes
//   a free slot; one with a line request has a descriptor of the port's forms (beats of at most
//   the bus width, aligned, inside a power-of-two container or the line) and expects only the
//   halves its beats use (rd_ret_halves of the flit's byte range). Asserted: the outputs agree
//   in every cycle (R payload while RVALID, a read completion's marks while it is reported)
//   and the state stays equal (drained flags of free slots apart: an allocation clears the
//   flag before any use). Strengthening, which makes the assertions inductive in one step: no
//   allocated slot is marked drained, the slot being drained is allocated with its offset
//   aligned, and each allocated slot's missing halves lie in the halves of its remaining beats
//   (every beat waits for its half, so the last one leaves with every half in and the slot is
//   freed at once).
// Latency, handshakes: as gib_port_rob.
module gib_mut_rob_miter #(
    parameter  string         CONFIG = "dramless_client",
    parameter  gib_pkg::cfg_t CFG    = gib_pkg::cfg_by_name(CONFIG),
    localparam int unsigned   DW     = CFG.port_data_w,
    localparam int unsigned   RS     = CFG.rslots_per_port,
    localparam int unsigned   IDT    = CFG.ids_tracked,
    localparam int unsigned   SLOT_W = (RS > 1) ? $clog2(RS) : 1
) (
    // Clock and reset
    input logic                                               clk,
    input logic                                               rst_n,
    // Ordering table claims
    input logic                     [     gib_pkg::SID_W-1:0] ar_claim_id,
    input logic                                               ar_claim_fire,
    input logic                                               ar_id_atom,
    input logic                                               at_offer,
    input logic                                               at_offer_rd,
    input logic                     [     gib_pkg::SID_W-1:0] at_claim_id,
    input logic                                               at_claim_fire,
    // Slot allocation
    input logic                                               alloc_fire,
    input logic                     [gib_port_pkg::ENT_W-1:0] alloc_ent,
    input gib_port_pkg::slot_meta_t                           alloc_meta,
    input logic                     [                    1:0] alloc_halves,
    // Read returns and R ready
    input logic                                               ret_valid,
    input gib_pkg::rd_ret_t                                   ret_flit,
    input logic                                               s_rready,
    // A new burst may start on R (the port's read acknowledge room), shared by both copies
    input logic                                               start_ok
);

  import gib_pkg::*;
  import gib_port_pkg::*;

  localparam int unsigned RAM_DEPTH = 2 * RS;

  localparam int unsigned NB_W = $clog2(DW / 8);

  // The port's slot descriptors (read splitter, atomics): beats of at most the bus width from an
  // offset aligned to their size, stepping inside an aligned power-of-two container (inline_mask
  // 2^k - 1) or over the line (63), or FIXED
  function automatic logic desc_ok(slot_meta_t m);
    logic [LINE_OFF_W-1:0] smask;
    smask = LINE_OFF_W'((7'd1 << m.size) - 7'd1);
    return (32'(m.size) <= NB_W) && ((m.start_off & smask) == '0) &&
        (((m.inline_mask + 1'b1) & m.inline_mask) == '0);
  endfunction

  // Halves that the beats use: n_m1 + 1 beats from the aligned offset off, stepped as the
  // scheduler does (next_beat_off). The offset bits above the container do not change, so a
  // container of half a line or less keeps one half; over the line (mask 63) the beats run from
  // off to off + n * step - 1, both halves once they pass the line's end (a wrap).
  function automatic logic [1:0] beat_halves(logic [LINE_OFF_W-1:0] off,
                                             logic [AXI_SIZE_W-1:0] size, logic fixed,
                                             logic [LINE_OFF_W-1:0] inline_mask, logic [7:0] n_m1);
    logic [ 1:0] h;
    logic [15:0] end_b;  // one past the last byte
    logic [15:0] last_b;
    h                    = '0;
    end_b                = 16'(off) + ((16'(n_m1) + 16'd1) << size);
    last_b               = end_b - 16'd1;
    h[off[LINE_OFF_W-1]] = 1'b1;
    if (!fixed && inline_mask[LINE_OFF_W-1]) begin
      if (end_b > 16'(LINE_BYTES)) h = 2'b11;
      else h[last_b[LINE_OFF_W-1]] = 1'b1;
    end
    return h;
  endfunction

  // Two copies, each with its own return interface carrying the same flit
  gib_rd_ret_if ret_if[2] ();
  logic [1:0]                  ar_claim_ok;
  logic [1:0][      ENT_W-1:0] ar_claim_ent;
  logic [1:0]                  at_id_busy;
  logic [1:0]                  at_id_atom;
  logic [1:0]                  at_free;
  logic [1:0][      ENT_W-1:0] at_claim_ent;
  logic [1:0]                  slot_avail;
  logic [1:0][     SLOT_W-1:0] slot_free;
  logic [1:0]                  slot_avail2;
  logic [1:0]                  s_rvalid;
  logic [1:0][      SID_W-1:0] s_rid;
  logic [1:0][         DW-1:0] s_rdata;
  logic [1:0][ AXI_RESP_W-1:0] s_rresp;
  logic [1:0]                  s_rlast;
  logic [1:0][RRESP_COH_W-1:0] s_rresp_coh;
  logic [1:0]                  rdone_valid;
  logic [1:0]                  rdone_multi;
  logic [1:0]                  rdone_trk;
  logic [1:0][  TRK_IDX_W-1:0] rdone_trk_idx;
  logic [1:0]                  busy;

  for (genvar c = 0; c < 2; c++) begin : g_ret
    assign ret_if[c].valid = ret_valid;
    assign ret_if[c].flit  = ret_flit;
  end

  gib_port_rob #(
      .CONFIG(CONFIG)
  ) u_gold (
      .clk          (clk),
      .rst_n        (rst_n),
      .ar_claim_id  (ar_claim_id),
      .ar_claim_ok  (ar_claim_ok[0]),
      .ar_claim_ent (ar_claim_ent[0]),
      .ar_claim_fire(ar_claim_fire),
      .ar_id_atom   (ar_id_atom),
      .at_offer     (at_offer),
      .at_offer_rd  (at_offer_rd),
      .at_claim_id  (at_claim_id),
      .at_id_busy   (at_id_busy[0]),
      .at_id_atom   (at_id_atom[0]),
      .at_free      (at_free[0]),
      .at_claim_ent (at_claim_ent[0]),
      .at_claim_fire(at_claim_fire),
      .slot_avail   (slot_avail[0]),
      .slot_free    (slot_free[0]),
      .slot_avail2  (slot_avail2[0]),
      .alloc_fire   (alloc_fire),
      .alloc_ent    (alloc_ent),
      .alloc_meta   (alloc_meta),
      .alloc_halves (alloc_halves),
      .rd_ret_i     (ret_if[0]),
      .s_rvalid     (s_rvalid[0]),
      .s_rready     (s_rready),
      .start_ok     (start_ok),
      .s_rid        (s_rid[0]),
      .s_rdata      (s_rdata[0]),
      .s_rresp      (s_rresp[0]),
      .s_rlast      (s_rlast[0]),
      .s_rresp_coh  (s_rresp_coh[0]),
      .rdone_valid  (rdone_valid[0]),
      .rdone_multi  (rdone_multi[0]),
      .rdone_trk    (rdone_trk[0]),
      .rdone_trk_idx(rdone_trk_idx[0]),
      .busy         (busy[0])
  );

  gib_port_rob_mut #(
      .CONFIG(CONFIG)
  ) u_mut (
      .clk          (clk),
      .rst_n        (rst_n),
      .ar_claim_id  (ar_claim_id),
      .ar_claim_ok  (ar_claim_ok[1]),
      .ar_claim_ent (ar_claim_ent[1]),
      .ar_claim_fire(ar_claim_fire),
      .ar_id_atom   (ar_id_atom),
      .at_offer     (at_offer),
      .at_offer_rd  (at_offer_rd),
      .at_claim_id  (at_claim_id),
      .at_id_busy   (at_id_busy[1]),
      .at_id_atom   (at_id_atom[1]),
      .at_free      (at_free[1]),
      .at_claim_ent (at_claim_ent[1]),
      .at_claim_fire(at_claim_fire),
      .slot_avail   (slot_avail[1]),
      .slot_free    (slot_free[1]),
      .slot_avail2  (slot_avail2[1]),
      .alloc_fire   (alloc_fire),
      .alloc_ent    (alloc_ent),
      .alloc_meta   (alloc_meta),
      .alloc_halves (alloc_halves),
      .rd_ret_i     (ret_if[1]),
      .s_rvalid     (s_rvalid[1]),
      .s_rready     (s_rready),
      .start_ok     (start_ok),
      .s_rid        (s_rid[1]),
      .s_rdata      (s_rdata[1]),
      .s_rresp      (s_rresp[1]),
      .s_rlast      (s_rlast[1]),
      .s_rresp_coh  (s_rresp_coh[1]),
      .rdone_valid  (rdone_valid[1]),
      .rdone_multi  (rdone_multi[1]),
      .rdone_trk    (rdone_trk[1]),
      .rdone_trk_idx(rdone_trk_idx[1]),
      .busy         (busy[1])
  );

  // The solver starts in reset
  logic init_q = 1'b1;
  always_ff @(posedge clk) init_q <= 1'b0;
  always_comb if (init_q) assume (!rst_n);

  // The port's rule: an allocation takes a free slot for an ordering-table entry; a slot with
  // a line request has a descriptor of the port's forms and expects only halves that its beats
  // use (an error answer expects none)
  logic [1:0] alloc_use;
  assign alloc_use = beat_halves(
      alloc_meta.start_off,
      alloc_meta.size,
      alloc_meta.fixed,
      alloc_meta.inline_mask,
      alloc_meta.nbeats_m1
  );
  always_comb begin
    if (alloc_fire) begin
      assume (slot_avail[0] && (alloc_ent < ENT_W'(IDT)));
      assume (alloc_meta.err || (desc_ok(alloc_meta) && ((alloc_halves & ~alloc_use) == '0)));
    end
  end

  // State of the two copies (the drained flags apart)
  logic same_state;
  logic same_ram;
  always_comb begin
    same_ram = (u_gold.u_slot_ram.rdata_q == u_mut.u_slot_ram.rdata_q) &&
        (u_gold.u_slot_ram.power_en_q == u_mut.u_slot_ram.power_en_q);
    for (int unsigned i = 0; i < RAM_DEPTH; i++)
    same_ram = same_ram && (u_gold.u_slot_ram.mem_q[i] == u_mut.u_slot_ram.mem_q[i]);
    same_state = same_ram && (u_gold.ent_valid_q == u_mut.ent_valid_q) &&
        (u_gold.ent_id_q == u_mut.ent_id_q) && (u_gold.ent_cnt_q == u_mut.ent_cnt_q) &&
        (u_gold.ent_atom_q == u_mut.ent_atom_q) && (u_gold.ent_ne_q == u_mut.ent_ne_q) &&
        (u_gold.ent_head_q == u_mut.ent_head_q) && (u_gold.ent_tail_q == u_mut.ent_tail_q) &&
        (u_gold.slot_busy_q == u_mut.slot_busy_q) && (u_gold.slot_fill_q == u_mut.slot_fill_q) &&
        (u_gold.slot_resp_q == u_mut.slot_resp_q) && (u_gold.slot_meta_q == u_mut.slot_meta_q) &&
        (u_gold.slot_next_q == u_mut.slot_next_q) && (u_gold.lock_q == u_mut.lock_q) &&
        (u_gold.lock_ent_q == u_mut.lock_ent_q) && (u_gold.mid_q == u_mut.mid_q) &&
        (u_gold.off_q == u_mut.off_q) && (u_gold.left_q == u_mut.left_q) &&
        (u_gold.w_valid_q == u_mut.w_valid_q) && (u_gold.w_addr_q == u_mut.w_addr_q) &&
        (u_gold.w_data_q == u_mut.w_data_q) && (u_gold.fwd_q == u_mut.fwd_q) &&
        (u_gold.fwd_data_q == u_mut.fwd_data_q) && (u_gold.bq_valid_q == u_mut.bq_valid_q) &&
        (u_gold.bq_id_q == u_mut.bq_id_q) && (u_gold.bq_resp_q == u_mut.bq_resp_q) &&
        (u_gold.bq_last_q == u_mut.bq_last_q) && (u_gold.bq_ram_q == u_mut.bq_ram_q) &&
        (u_gold.bq_shared_q == u_mut.bq_shared_q) &&
        (u_gold.bq_lane_q == u_mut.bq_lane_q) && (u_gold.bq_byp_q == u_mut.bq_byp_q) &&
        (u_gold.u_r_fifo.mem_q == u_mut.u_r_fifo.mem_q) &&
        (u_gold.u_r_fifo.wr_ptr_q == u_mut.u_r_fifo.wr_ptr_q) &&
        (u_gold.u_r_fifo.rd_ptr_q == u_mut.u_r_fifo.rd_ptr_q) &&
        (u_gold.u_r_fifo.count_q == u_mut.u_r_fifo.count_q) &&
        (u_gold.u_rel_fifo.mem_q == u_mut.u_rel_fifo.mem_q) &&
        (u_gold.u_rel_fifo.wr_ptr_q == u_mut.u_rel_fifo.wr_ptr_q) &&
        (u_gold.u_rel_fifo.rd_ptr_q == u_mut.u_rel_fifo.rd_ptr_q) &&
        (u_gold.u_rel_fifo.count_q == u_mut.u_rel_fifo.count_q) &&
        (u_gold.u_id_arb.ptr_q == u_mut.u_id_arb.ptr_q) &&
        ((u_gold.slot_drained_q & u_gold.slot_busy_q) ==
         (u_mut.slot_drained_q & u_mut.slot_busy_q));
  end

  // Both copies start from the same state
  always_comb if (init_q) assume (same_state);

  // Strengthening: the slot being drained (its offset aligned to its beat size), and for every
  // busy slot with a line request its descriptor and the halves still missing, which lie in
  // the halves of its remaining beats; no busy slot is marked drained
  logic                    cur_valid;
  logic       [SLOT_W-1:0] cur_slot;
  slot_meta_t              cur_meta;
  logic       [    RS-1:0] halves_ok;
  assign cur_valid = u_gold.lock_q && u_gold.mid_q;
  assign cur_slot  = u_gold.ent_head_q[u_gold.lock_ent_q];
  assign cur_meta  = u_gold.slot_meta_q[cur_slot];

  always_comb begin
    for (int unsigned s = 0; s < RS; s++) begin
      slot_meta_t       m;
      logic       [1:0] rest;
      m = u_gold.slot_meta_q[s];
      if (cur_valid && cur_slot == SLOT_W'(s)) begin
        rest = beat_halves(u_gold.off_q, m.size, m.fixed, m.inline_mask, u_gold.left_q);
      end else begin
        rest = beat_halves(m.start_off, m.size, m.fixed, m.inline_mask, m.nbeats_m1);
      end
      halves_ok[s] = !u_gold.slot_busy_q[s] || (!u_gold.slot_drained_q[s] &&
          (m.err ? (u_gold.slot_fill_q[s] == 2'b11) :
                   (desc_ok(m) && ((~u_gold.slot_fill_q[s] & ~rest) == '0))));
    end
  end

  // Immediate assertions: each holds in every step of the induction, not only after an edge
  logic same_outputs;
  assign same_outputs = (ar_claim_ok[0] == ar_claim_ok[1]) &&
      (ar_claim_ent[0] == ar_claim_ent[1]) && (at_id_busy[0] == at_id_busy[1]) &&
      (at_id_atom[0] == at_id_atom[1]) && (at_free[0] == at_free[1]) &&
      (at_claim_ent[0] == at_claim_ent[1]) && (slot_avail[0] == slot_avail[1]) &&
      (slot_free[0] == slot_free[1]) && (slot_avail2[0] == slot_avail2[1]) &&
      (ret_if[0].ready == ret_if[1].ready) && (s_rvalid[0] == s_rvalid[1]) &&
      (busy[0] == busy[1]) && (!s_rvalid[0] || ((s_rid[0] == s_rid[1]) &&
      (s_rdata[0] == s_rdata[1]) && (s_rresp[0] == s_rresp[1]) && (s_rlast[0] == s_rlast[1]) &&
      (s_rresp_coh[0] == s_rresp_coh[1]))) && (rdone_valid[0] == rdone_valid[1]) &&
      (!rdone_valid[0] || ((rdone_multi[0] == rdone_multi[1]) &&
      (rdone_trk[0] == rdone_trk[1]) && (rdone_trk_idx[0] == rdone_trk_idx[1])));

  always_comb begin
    if (!init_q) begin
      a_same_outputs : assert (!rst_n || same_outputs);
      a_same_state : assert (same_state);
      a_cur_slot :
      assert (!u_gold.mid_q || (u_gold.lock_q && u_gold.ent_ne_q[u_gold.lock_ent_q] &&
          u_gold.slot_busy_q[cur_slot] && (cur_meta.err ||
          ((u_gold.off_q & LINE_OFF_W'((7'd1 << cur_meta.size) - 7'd1)) == '0))));
      a_halves : assert (&halves_ok);
    end
  end

  // Not vacuous: a burst's last beat leaves after a slot was drained
  c_rlast :
  cover property (@(posedge clk) rst_n && s_rvalid[0] && s_rready && s_rlast[0]);

endmodule
