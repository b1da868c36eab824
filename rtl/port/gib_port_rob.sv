// gib_port_rob: read ordering table, read reorder buffer and the R channel of one slave port.
//
// Function: the ordering table (CFG.ids_tracked entries, associative over the IDs in flight)
//   counts each ID's outstanding bursts and links its read slots in allocation order (head,
//   tail, next pointers in flops). Slots (CFG.rslots_per_port lines) are filled out of order by
//   the halves of each return its beats use; the R scheduler drains one beat a cycle from the
//   head slot of one ID, keeps that ID until RLAST (no interleaving inside a burst), then picks
//   the next ID
//   whose first half is held, round robin (or, if none, one whose first half arrives in this
//   cycle), so bursts follow each other without a bubble.
// Latency: the scheduler reads the half of each beat from the slot RAM one cycle ahead into the
//   beat register; a return in cycle k whose half holds the next beat is taken straight into
//   the beat register (bypass), so s_rvalid is high in cycle k+1. The beat register drives R
//   while the two-entry R output FIFO behind it is empty and fills the FIFO otherwise.
// Handshakes: rd_ret_i.ready is high at all times (the slot was allocated before the request
//   left). A slot is freed once drained and every half it expects has arrived, so a late half
//   never lands in a reused slot.
// Storage: slot data in one gib_ram_1r1w of 2 x rslots_per_port words of 256 bits (a half
//   line), addressed {slot, half}: one return written a cycle (from a register, a cycle after
//   it arrived; a read of that word forwarded), one half read a cycle. Main: 64 x 256 bits.
module gib_port_rob #(
    parameter  string         CONFIG = "datacenter_nvme",
    parameter  gib_pkg::cfg_t CFG    = gib_pkg::cfg_by_name(CONFIG),
    localparam int unsigned   DW     = CFG.port_data_w,
    localparam int unsigned   SLOT_W = (CFG.rslots_per_port > 1) ? $clog2(CFG.rslots_per_port) : 1
) (
    // Clock and reset
    input logic clk,
    input logic rst_n,
    // Ordering table claim from the AR stage
    input logic [gib_pkg::SID_W-1:0] ar_claim_id,
    output logic ar_claim_ok,
    output logic ar_id_hit,  // ARID has an entry (reads or an atomic outstanding)
    output logic [gib_port_pkg::ENT_W-1:0] ar_claim_ent,
    input logic ar_claim_fire,
    input logic ar_id_atom,  // an atomic holds ARID on the write channel
    // AWID lookup and ordering table claim from the AW stage (atomic with read data)
    input logic at_offer,  // an atomic is offered: no AR claim of its ID
    input logic at_offer_rd,  // one with read data: no AR claim of a free entry
    input logic [gib_pkg::SID_W-1:0] at_claim_id,
    output logic at_id_busy,  // AWID has an entry (reads or an atomic outstanding)
    output logic at_id_atom,  // AWID's entry is held by an atomic
    output logic at_free,  // a free entry for an atomic with read data
    output logic [gib_port_pkg::ENT_W-1:0] at_claim_ent,
    input logic at_claim_fire,
    // Slot allocation (one a cycle, from the port's request arbiter)
    output logic slot_avail,
    output logic [SLOT_W-1:0] slot_free,
    output logic slot_avail2,  // at least two free slots
    input logic alloc_fire,
    input logic [gib_port_pkg::ENT_W-1:0] alloc_ent,
    input gib_port_pkg::slot_meta_t alloc_meta,
    input logic [1:0] alloc_halves,  // halves its line request returns (rd_ret_halves)
    // Read returns from the response crossbar
    gib_rd_ret_if.dst rd_ret_i,
    // AXI read data channel
    output logic s_rvalid,
    input logic s_rready,
    output logic [gib_pkg::SID_W-1:0] s_rid,
    output logic [DW-1:0] s_rdata,
    output logic [gib_pkg::AXI_RESP_W-1:0] s_rresp,
    output logic s_rlast,
    output logic [gib_pkg::RRESP_COH_W-1:0] s_rresp_coh,  // ACE RRESP[3:2]
    // Read completion (RLAST of a read taken; an atomic's is not one): tracking entry and
    // multi-line mark of the burst
    output logic rdone_valid,
    output logic rdone_multi,
    output logic rdone_trk,
    output logic [gib_port_pkg::TRK_IDX_W-1:0] rdone_trk_idx,
    // A new burst may start on R (room for its read acknowledge)
    input logic start_ok,
    // Status
    output logic busy
);

  import gib_pkg::*;
  import gib_port_pkg::*;

  localparam int unsigned RS = CFG.rslots_per_port;
  localparam int unsigned IDT = CFG.ids_tracked;
  localparam int unsigned IDX_W = (IDT > 1) ? $clog2(IDT) : 1;
  localparam int unsigned CNT_W = $clog2(RS + 8) + 1;  // bursts of one ID: slots + queued
  localparam int unsigned NB_W = $clog2(DW / 8);
  localparam int unsigned LANES_HALF = HALF_BITS / DW;
  localparam int unsigned LH_W = (LANES_HALF > 1) ? $clog2(LANES_HALF) : 1;
  localparam int unsigned RF_W = SID_W + DW + AXI_RESP_W + 2;
  localparam int unsigned RF_DEPTH = 2;  // R output FIFO behind the beat register
  localparam int unsigned RAM_DEPTH = 2 * RS;  // slot RAM words: {slot, half}
  localparam int unsigned RAM_ADDR_W = $clog2(RAM_DEPTH);

  generate
    if (!cfg_check(CFG)) begin : g_cfg_bad
      $error("gib_port_rob: illegal configuration");
    end
    if (IDT > MAX_IDS) begin : g_ids_bad
      $error("gib_port_rob: ids_tracked above %0d", MAX_IDS);
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------------------
  // Ordering table
  logic       [       IDT-1:0]                             ent_valid_q;
  logic       [       IDT-1:0][ SID_W-1:0]                 ent_id_q;
  logic       [       IDT-1:0][ CNT_W-1:0]                 ent_cnt_q;
  logic       [       IDT-1:0]                             ent_atom_q;  // held by an atomic
  logic       [       IDT-1:0]                             ent_ne_q;  // slot chain not empty
  logic       [       IDT-1:0][SLOT_W-1:0]                 ent_head_q;
  logic       [       IDT-1:0][SLOT_W-1:0]                 ent_tail_q;
  // Slots
  logic       [        RS-1:0]                             slot_busy_q;
  logic       [        RS-1:0][       1:0]                 slot_fill_q;  // halves arrived
  logic       [        RS-1:0]                             slot_drained_q;
  logic       [        RS-1:0][GRAN_N-1:0][AXI_RESP_W-1:0] slot_resp_q;
  slot_meta_t [        RS-1:0]                             slot_meta_q;
  logic       [        RS-1:0][SLOT_W-1:0]                 slot_next_q;
  // R scheduler
  logic                                                    lock_q;  // inside a burst of lock_ent_q
  logic       [     IDX_W-1:0]                             lock_ent_q;
  logic                                                    mid_q;  // inside the head slot
  logic       [LINE_OFF_W-1:0]                             off_q;
  logic       [           7:0]                             left_q;

  // Return flit fields
  logic                                                    ret_valid;
  logic       [    SLOT_W-1:0]                             ret_slot;
  logic                                                    ret_half;

  assign rd_ret_i.ready = 1'b1;
  assign ret_valid      = rd_ret_i.valid;
  assign ret_slot       = rd_ret_i.flit.rslot[SLOT_W-1:0];
  assign ret_half       = rd_ret_i.flit.half;

  // ---------------------------------------------------------------------------------------
  // Ordering table lookup (CAM over the flop entries)
  // ---------------------------------------------------------------------------------------
  logic [  IDT-1:0] ar_match;
  logic [  IDT-1:0] at_match;
  logic [  IDT-1:0] ar_match_oh;
  logic [  IDT-1:0] at_match_oh;
  logic [  IDT-1:0] free_oh;
  logic [IDX_W-1:0] ar_match_idx;
  logic [IDX_W-1:0] at_match_idx;
  logic [IDX_W-1:0] free_idx;
  logic             ar_hit;
  logic             at_hit;
  logic             free_any;
  logic             ar_at_hold;

  always_comb begin
    for (int unsigned e = 0; e < IDT; e++) begin
      ar_match[e] = ent_valid_q[e] && (ent_id_q[e] == ar_claim_id);
      at_match[e] = ent_valid_q[e] && (ent_id_q[e] == at_claim_id);
    end
  end

  gib_prio_enc #(
      .N(IDT)
  ) u_ar_match_enc (
      .in    (ar_match),
      .found (ar_hit),
      .idx   (ar_match_idx),
      .onehot(ar_match_oh)
  );

  gib_prio_enc #(
      .N(IDT)
  ) u_at_match_enc (
      .in    (at_match),
      .found (at_hit),
      .idx   (at_match_idx),
      .onehot(at_match_oh)
  );

  gib_prio_enc #(
      .N(IDT)
  ) u_free_enc (
      .in    (~ent_valid_q),
      .found (free_any),
      .idx   (free_idx),
      .onehot(free_oh)
  );

  // An atomic takes a fresh entry (its ID must not be in use); a read joins its ID's entry
  // unless an atomic holds it (on either channel), else takes a free one. While an atomic is
  // offered on AW (taken or not) no AR of its ID is taken, and while one with read data is
  // offered no AR that needs a free entry: an AR cannot pass the atomic's lookup before the
  // atomic's entry is visible, and two claims in one cycle always name different entries (the
  // AR's valid entry, the atomic's free one). The hold is decided from AWVALID, AWATOP and an
  // ID compare, not from the atomic's acceptance, which depends on the AWID lookups. An entry
  // stays in use until the RLAST of its last burst has been taken on R (see the release FIFO).
  assign at_id_busy = at_hit;
  assign at_id_atom = at_hit && ent_atom_q[at_match_idx];
  assign at_free = free_any;
  assign at_claim_ent = ENT_W'(free_idx);
  assign ar_at_hold = (at_offer && (ar_claim_id == at_claim_id)) || (at_offer_rd && !ar_hit);
  assign ar_claim_ok  = !ar_at_hold && !ar_id_atom &&
      (ar_hit ? !ent_atom_q[ar_match_idx] : free_any);
  assign ar_claim_ent = ENT_W'(ar_hit ? ar_match_idx : free_idx);
  assign ar_id_hit = ar_hit;

  // ---------------------------------------------------------------------------------------
  // Slot allocation: lowest free slot
  // ---------------------------------------------------------------------------------------
  logic [RS-1:0] slot_free_oh;

  gib_prio_enc #(
      .N(RS)
  ) u_slot_enc (
      .in    (~slot_busy_q),
      .found (slot_avail),
      .idx   (slot_free),
      .onehot(slot_free_oh)
  );

  // ---------------------------------------------------------------------------------------
  // R scheduler
  // ---------------------------------------------------------------------------------------
  logic       [       IDT-1:0]             ent_rdy;
  logic       [       IDT-1:0]             ent_byp;
  logic       [       IDT-1:0]             arb_grant;
  logic       [     IDX_W-1:0]             arb_idx;
  logic                                    arb_valid;
  logic                                    arb_advance;
  logic                                    byp_any;
  logic       [     IDX_W-1:0]             byp_idx;
  logic       [       IDT-1:0]             byp_oh;
  logic                                    use_byp;
  logic       [     IDX_W-1:0]             reg_ent;
  logic       [    SLOT_W-1:0]             reg_slot;
  slot_meta_t                              reg_meta;
  logic       [LINE_OFF_W-1:0]             reg_off;
  logic       [     IDX_W-1:0]             sel_ent;
  logic       [    SLOT_W-1:0]             sel_slot;
  slot_meta_t                              sel_meta;
  logic       [LINE_OFF_W-1:0]             beat_off;
  logic       [           7:0]             beat_left;
  logic                                    beat_half;
  logic                                    ret_hit;
  logic                                    data_ok;
  logic                                    emit;
  logic                                    last_in_slot;
  logic                                    beat_last;
  logic       [        DW-1:0]             beat_byp_data;
  logic       [AXI_RESP_W-1:0]             beat_resp;
  logic       [      LH_W-1:0]             beat_lane;
  logic                                    beat_from_ram;
  logic                                    out_room;

  // Head pointers and slot descriptors have no reset: they hold a value only while their ID's
  // chain is not empty and while their slot is allocated. The scheduler reads them through
  // ent_head (slot 0 for an empty chain) and slot_meta (zero for a free slot), so every
  // select below is defined from reset on, also in a netlist started from unknown values,
  // where an unknown select would otherwise reach s_rvalid past the gating by ent_ne_q. The
  // RTL never acts on a value that this masks.
  logic       [       IDT-1:0][SLOT_W-1:0] ent_head;
  slot_meta_t [        RS-1:0]             slot_meta;

  always_comb begin
    for (int unsigned e = 0; e < IDT; e++) begin
      ent_head[e] = ent_ne_q[e] ? ent_head_q[e] : '0;
    end
    for (int unsigned s = 0; s < RS; s++) begin
      slot_meta[s] = slot_busy_q[s] ? slot_meta_q[s] : '0;
    end
  end

  // An ID is ready to start a burst when its head slot holds the half of its first beat
  // (ent_rdy, from registers only), or when that half arrives in this cycle (ent_byp). Timing:
  // the round-robin choice is made among the ready IDs only, so it does not wait for the
  // return; an ID whose first half arrives now starts at once (bypass) when no ID is ready,
  // its head slot being the return's slot. One return a cycle heads at most one chain, so at
  // most one ID is in ent_byp; an ID passed over waits a cycle and is then ready.
  always_comb begin
    for (int unsigned e = 0; e < IDT; e++) begin
      logic [SLOT_W-1:0] hs;
      logic              fh;
      logic              can;
      hs         = ent_head[e];
      fh         = slot_meta[hs].start_off[LINE_OFF_W-1];
      can        = !lock_q && start_ok && ent_valid_q[e] && ent_ne_q[e];
      ent_rdy[e] = can && slot_fill_q[hs][fh];
      ent_byp[e] = can && ret_valid && (ret_slot == hs) && (ret_half == fh);
    end
  end

  gib_rr_arbiter #(
      .N(IDT)
  ) u_id_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (ent_rdy),
      .advance    (arb_advance),
      .grant      (arb_grant),
      .grant_idx  (arb_idx),
      .grant_valid(arb_valid)
  );

  gib_prio_enc #(
      .N(IDT)
  ) u_byp_enc (
      .in    (ent_byp),
      .found (byp_any),
      .idx   (byp_idx),
      .onehot(byp_oh)
  );

  // The beat chosen from registers only (the locked ID, or the arbiter's choice): its half is
  // read from the slot RAM in this cycle whatever the return does, so the RAM address has no
  // path from rd_ret_i. A bypass beat never needs the RAM: its half is the arriving one.
  assign reg_ent = lock_q ? lock_ent_q : arb_idx;
  assign reg_slot = ent_head[reg_ent];
  assign reg_meta = slot_meta[reg_slot];
  assign reg_off = mid_q ? off_q : reg_meta.start_off;

  assign use_byp = !lock_q && !arb_valid && byp_any;
  assign sel_ent = use_byp ? byp_idx : reg_ent;
  // The bypassed ID's head slot is the return's slot: taken from the flit, not through the
  // ID's head pointer, to keep the return-to-R path short.
  assign sel_slot = use_byp ? ret_slot : reg_slot;
  assign sel_meta = use_byp ? slot_meta[ret_slot] : reg_meta;
  assign beat_off = mid_q ? off_q : sel_meta.start_off;
  assign beat_left = mid_q ? left_q : sel_meta.nbeats_m1;
  assign beat_half = beat_off[LINE_OFF_W-1];
  assign ret_hit = ret_valid && (ret_slot == sel_slot) && (ret_half == beat_half);
  assign data_ok = slot_fill_q[sel_slot][beat_half] || ret_hit;

  // Inside a burst the locked ID waits for its next slot (a long burst streams as slots free);
  // between bursts the arbiter's or the bypass's choice is ready by construction. A beat is
  // emitted only while the output FIFO can take the beat register's current beat even if R
  // does not take it in this cycle (out_room, from registers only: no path from s_rready).
  assign emit = out_room && (lock_q ? (ent_ne_q[lock_ent_q] && data_ok) : (arb_valid || byp_any));
  assign arb_advance = emit && !lock_q && arb_valid;
  assign last_in_slot = (beat_left == 8'd0);
  assign beat_last = last_in_slot && sel_meta.last;

  // Beat source: the arriving half (bypass, its lanes taken now), the slot RAM (read in this
  // cycle, lanes selected from the RAM output in the next) or, for an error answer, zero data
  // (the slot may hold an earlier transaction's line).
  always_comb begin
    logic [1:0] gran;
    beat_lane     = LH_W'(beat_off[LINE_OFF_W-2:0] >> NB_W);
    gran          = beat_off[LINE_OFF_W-1:LINE_OFF_W-2];
    beat_from_ram = !ret_hit && !sel_meta.err && !sel_meta.zero;
    beat_byp_data = rd_ret_i.flit.data[32'(beat_lane)*DW+:DW];
    // A dataless read's beat carries zero data with the response of its returned half
    if (sel_meta.zero) beat_byp_data = '0;
    beat_resp = ret_hit ? rd_ret_i.flit.resp[gran[0]] : slot_resp_q[sel_slot][gran];
    if (sel_meta.err) begin
      beat_byp_data = '0;
      beat_resp     = RESP_SLVERR;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lock_q     <= 1'b0;
      lock_ent_q <= '0;
      mid_q      <= 1'b0;
    end else if (emit) begin
      lock_q     <= !beat_last;
      lock_ent_q <= sel_ent;
      mid_q      <= !last_in_slot;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      off_q  <= next_beat_off(beat_off, sel_meta.size, sel_meta.fixed, sel_meta.inline_mask);
      left_q <= beat_left - 8'd1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Slot RAM: one half line a word, at {slot, half}
  // ---------------------------------------------------------------------------------------
  // Write: every return, one cycle after it arrived. Read: the half of the register-chosen
  // beat. A beat read in the cycle its half arrives would see the old word; that beat is the
  // bypass one (ret_hit), which takes the return's lanes instead. A half arriving in cycle k is
  // read from cycle k+1 on, when its fill bit is set (in k+1 from the write register).
  logic                  ram_re;
  logic [RAM_ADDR_W-1:0] ram_raddr;
  logic [RAM_ADDR_W-1:0] ram_waddr;
  logic [ HALF_BITS-1:0] ram_rdata;
  logic                  w_valid_q;  // the return of the last cycle, written in this one
  logic [RAM_ADDR_W-1:0] w_addr_q;
  logic [ HALF_BITS-1:0] w_data_q;
  logic                  w_fwd;  // this cycle's read is of the word written in this cycle
  logic                  fwd_q;  // the last read was forwarded
  logic [ HALF_BITS-1:0] fwd_data_q;
  logic [ HALF_BITS-1:0] rd_word;  // the word of the last read

  assign ram_re    = out_room && (lock_q ? ent_ne_q[lock_ent_q] : arb_valid);
  assign ram_raddr = {reg_slot, reg_off[LINE_OFF_W-1]};
  assign ram_waddr = {ret_slot, ret_half};

  // Timing: the RAM is written from a register holding the last cycle's return, not from the
  // response crossbar's output, so no path runs from a bank's output queue through the
  // crossbar's arbitration into the RAM's pins. A half is readable from the cycle after its
  // return (its fill bit), when the RAM write is still under way and a read of that word would
  // return the old one: such a read takes the word from the write register instead.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
      fwd_q     <= 1'b0;
    end else begin
      w_valid_q <= ret_valid;
      if (ram_re) fwd_q <= w_fwd;
    end
  end

  always_ff @(posedge clk) begin
    if (ret_valid) begin
      w_addr_q <= ram_waddr;
      w_data_q <= rd_ret_i.flit.data;
    end
    if (ram_re && w_fwd) fwd_data_q <= w_data_q;
  end

  assign w_fwd   = w_valid_q && (w_addr_q == ram_raddr);
  assign rd_word = fwd_q ? fwd_data_q : ram_rdata;

  gib_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(HALF_BITS)
  ) u_slot_ram (
      .clk     (clk),
      .we      (w_valid_q),
      .waddr   (w_addr_q),
      .wdata   (w_data_q),
      .re      (ram_re),
      .raddr   (ram_raddr),
      .rdata   (ram_rdata),
      .retain  (1'b0),
      .power_en(1'b1)
  );

  // ---------------------------------------------------------------------------------------
  // Beat register and R output FIFO
  // ---------------------------------------------------------------------------------------
  // The beat register holds the beat emitted in the last cycle: ID, response, RLAST, and
  // either its bypass data or the lane of the RAM word read for it. It drives R directly while
  // the FIFO is empty (so a bypass beat of cycle k is valid on R in cycle k+1) and otherwise
  // moves into the FIFO in the cycle after its emission, so RAM data is used only in the cycle
  // after its read. out_room keeps FIFO entries plus the beat register within the FIFO depth:
  // the beat register always finds room, and bursts stream one beat a cycle while R is ready.
  logic                  bq_valid_q;
  logic [     SID_W-1:0] bq_id_q;
  logic [AXI_RESP_W-1:0] bq_resp_q;
  logic                  bq_last_q;
  logic                  bq_shared_q;
  logic                  bq_ram_q;  // data from the RAM word read in the last cycle
  logic [      LH_W-1:0] bq_lane_q;
  logic [        DW-1:0] bq_byp_q;
  logic [        DW-1:0] bq_data;
  logic [      RF_W-1:0] bq_beat;
  logic                  bq_direct;  // the beat register drives R in this cycle
  logic                  rf_push;
  logic                  rf_in_ready;
  logic [      RF_W-1:0] rf_out;
  logic                  rf_valid;
  logic                  rf_empty;
  logic                  rf_full;
  logic [           1:0] rf_count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bq_valid_q <= 1'b0;
    end else begin
      bq_valid_q <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      bq_id_q     <= ent_id_q[sel_ent];
      bq_resp_q   <= beat_resp;
      bq_last_q   <= beat_last;
      bq_shared_q <= sel_meta.shared;
      bq_ram_q    <= beat_from_ram;
      bq_lane_q   <= beat_lane;
      bq_byp_q    <= beat_byp_data;
    end
  end

  assign bq_data   = bq_ram_q ? rd_word[32'(bq_lane_q)*DW+:DW] : bq_byp_q;
  assign bq_beat   = {bq_id_q, bq_data, bq_resp_q, bq_last_q, bq_shared_q};
  assign bq_direct = rf_empty;
  assign rf_push   = bq_valid_q && !(bq_direct && s_rready);
  assign out_room  = (32'(rf_count) + 32'(bq_valid_q)) < RF_DEPTH;

  gib_fifo #(
      .WIDTH       (RF_W),
      .DEPTH       (RF_DEPTH),
      .FALL_THROUGH(1'b0)
  ) u_r_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rf_push),
      .in_ready (rf_in_ready),
      .in_data  (bq_beat),
      .out_valid(rf_valid),
      .out_ready(s_rready),
      .out_data (rf_out),
      .count    (rf_count),
      .full     (rf_full),
      .empty    (rf_empty)
  );

  assign s_rvalid = rf_valid || bq_valid_q;
  logic r_shared;

  assign {s_rid, s_rdata, s_rresp, s_rlast, r_shared} = bq_direct ? bq_beat : rf_out;
  // RRESP[3:2] = {IsShared, PassDirty}: PassDirty is always 0 (the cache keeps dirty data)
  assign s_rresp_coh                                  = {r_shared, 1'b0};

  // Release FIFO: the ordering table entry of each RLAST beat in the beat register or the R
  // output FIFO. The burst leaves its entry's count when RLAST is taken on R, not when it is
  // emitted, so an atomic cannot start while a read of its ID still has a beat to send (and a
  // read or write waits until an atomic's last R beat has been taken). Never full: it holds at
  // most as many entries as the beat register and the R FIFO hold beats (out_room).
  logic                 rel_push;
  logic                 rel_in_ready;
  logic                 rel_valid;
  logic                 rel_pop;
  logic [    IDX_W-1:0] rel_ent;
  logic [TRK_IDX_W+1:0] rel_mark;
  logic [          1:0] rel_count;
  logic                 rel_full;
  logic                 rel_empty;

  assign rel_push = emit && beat_last;
  assign rel_pop  = s_rvalid && s_rready && s_rlast;

  gib_fifo #(
      .WIDTH       (IDX_W + TRK_IDX_W + 2),
      .DEPTH       (RF_DEPTH),
      .FALL_THROUGH(1'b0)
  ) u_rel_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rel_push),
      .in_ready (rel_in_ready),
      .in_data  ({sel_ent, sel_meta.multi, sel_meta.trk, sel_meta.trk_idx}),
      .out_valid(rel_valid),
      .out_ready(rel_pop),
      .out_data ({rel_ent, rel_mark}),
      .count    (rel_count),
      .full     (rel_full),
      .empty    (rel_empty)
  );
  // The read acknowledge bookkeeping sees each read burst leave in R completion order. An
  // atomic's R data belongs to a write transaction, which RACK does not acknowledge: its
  // ordering table entry is its own (no read joins an entry held by an atomic) and stays held
  // by it until this RLAST, so the entry's atomic flag tells the two apart.
  assign rdone_valid                             = rel_pop && !ent_atom_q[rel_ent];
  assign {rdone_multi, rdone_trk, rdone_trk_idx} = rel_mark;

  // ---------------------------------------------------------------------------------------
  // Ordering table update
  // ---------------------------------------------------------------------------------------
  logic pop;  // the head slot of sel_ent is drained
  logic pop_empty;  // and it was the chain's tail
  logic link;  // the allocated slot is appended behind a tail

  // Timing: the link write does not wait for this cycle's beat (which depends on a return in
  // the bypass case). When the allocation's ID empties its chain in the same cycle, the write
  // goes into the next pointer of the slot just drained, which is dead: a slot's next pointer
  // is read only on a pop that leaves a slot behind it, and a later link writes it first.
  assign pop       = emit && last_in_slot;
  assign pop_empty = pop && (ent_tail_q[sel_ent] == sel_slot);
  assign link      = alloc_fire && ent_ne_q[IDX_W'(alloc_ent)];

  // Next state of the ordering table: a claim adds a burst, RLAST removes one; an allocation
  // appends a slot at the tail (or starts the chain), a drained head slot leaves at the head.
  logic [IDT-1:0]             ent_valid_d;
  logic [IDT-1:0][ CNT_W-1:0] ent_cnt_d;
  logic [IDT-1:0]             ent_atom_d;
  logic [IDT-1:0]             ent_ne_d;
  logic [IDT-1:0][ SID_W-1:0] ent_id_d;
  logic [IDT-1:0][SLOT_W-1:0] ent_head_d;
  logic [IDT-1:0][SLOT_W-1:0] ent_tail_d;

  always_comb begin
    ent_cnt_d  = ent_cnt_q;
    ent_atom_d = ent_atom_q;
    ent_id_d   = ent_id_q;
    for (int unsigned e = 0; e < IDT; e++) begin
      logic ar_claim_e;
      logic at_claim_e;
      logic rel_e;
      ar_claim_e   = ar_claim_fire && (ar_claim_ent == ENT_W'(e));
      at_claim_e   = at_claim_fire && (at_claim_ent == ENT_W'(e));
      rel_e        = rel_pop && (rel_ent == IDX_W'(e));
      ent_cnt_d[e] = ent_cnt_q[e] + CNT_W'(ar_claim_e || at_claim_e) - CNT_W'(rel_e);
      if ((ar_claim_e || at_claim_e) && !ent_valid_q[e]) begin
        ent_atom_d[e] = at_claim_e;
        ent_id_d[e]   = at_claim_e ? at_claim_id : ar_claim_id;
      end
      ent_valid_d[e] = (ent_cnt_d[e] != '0);
    end
  end

  always_comb begin
    ent_ne_d   = ent_ne_q;
    ent_head_d = ent_head_q;
    ent_tail_d = ent_tail_q;
    for (int unsigned e = 0; e < IDT; e++) begin
      logic pop_e;
      logic alloc_e;
      pop_e   = pop && (sel_ent == IDX_W'(e));
      alloc_e = alloc_fire && (alloc_ent == ENT_W'(e));
      if (alloc_e && (!ent_ne_q[e] || (pop_e && pop_empty))) begin
        ent_ne_d[e]   = 1'b1;
        ent_head_d[e] = slot_free;
        ent_tail_d[e] = slot_free;
      end else begin
        if (alloc_e) ent_tail_d[e] = slot_free;
        if (pop_e) begin
          ent_head_d[e] = slot_next_q[sel_slot];
          ent_ne_d[e]   = !pop_empty;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ent_valid_q <= '0;
      ent_cnt_q   <= '0;
      ent_atom_q  <= '0;
      ent_ne_q    <= '0;
    end else begin
      ent_valid_q <= ent_valid_d;
      ent_cnt_q   <= ent_cnt_d;
      ent_atom_q  <= ent_atom_d;
      ent_ne_q    <= ent_ne_d;
    end
  end

  // Pointers and IDs are meaningful only while their entry is valid: no reset.
  always_ff @(posedge clk) begin
    ent_id_q   <= ent_id_d;
    ent_head_q <= ent_head_d;
    ent_tail_q <= ent_tail_d;
  end

  // ---------------------------------------------------------------------------------------
  // Slot update
  // ---------------------------------------------------------------------------------------
  // A slot is taken by an allocation (an error answer arrives with both halves; a line
  // request has only the halves its beats use returned, the others count as arrived), gains
  // a half per return, is drained when its last beat leaves, and is freed once drained with
  // both halves in.
  logic [RS-1:0]      slot_busy_d;
  logic [RS-1:0][1:0] slot_fill_d;
  logic [RS-1:0]      slot_drained_d;

  always_comb begin
    for (int unsigned s = 0; s < RS; s++) begin
      logic       alloc_s;
      logic [1:0] fill_n;
      logic       drained_n;
      alloc_s = alloc_fire && (slot_free == SLOT_W'(s));
      fill_n  = slot_fill_q[s];
      if (ret_valid && ret_slot == SLOT_W'(s)) fill_n[ret_half] = 1'b1;
      drained_n         = slot_drained_q[s] || (pop && sel_slot == SLOT_W'(s));
      slot_busy_d[s]    = slot_busy_q[s];
      slot_fill_d[s]    = fill_n;
      slot_drained_d[s] = drained_n;
      if (alloc_s) begin
        slot_busy_d[s]    = 1'b1;
        // A half that the request does not use is never returned: it counts as arrived
        slot_fill_d[s]    = alloc_meta.err ? 2'b11 : ~alloc_halves;
        slot_drained_d[s] = 1'b0;
      end else if (slot_busy_q[s] && drained_n && fill_n == 2'b11) begin
        slot_busy_d[s]    = 1'b0;
        slot_fill_d[s]    = 2'b00;
        slot_drained_d[s] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_busy_q    <= '0;
      slot_fill_q    <= '0;
      slot_drained_q <= '0;
    end else begin
      slot_busy_q    <= slot_busy_d;
      slot_fill_q    <= slot_fill_d;
      slot_drained_q <= slot_drained_d;
    end
  end

  // Slot metadata, responses and chain links: datapath flops with enables
  always_ff @(posedge clk) begin
    if (alloc_fire) begin
      slot_meta_q[slot_free] <= alloc_meta;
      if (alloc_meta.err) slot_resp_q[slot_free] <= '{default: RESP_SLVERR};
    end
    if (link) slot_next_q[ent_tail_q[alloc_ent]] <= slot_free;
    if (ret_valid) begin
      slot_resp_q[ret_slot][32'(ret_half)*HALF_RESP_N+:HALF_RESP_N] <= rd_ret_i.flit.resp;
    end
  end

  assign busy        = (|ent_valid_q) || (|slot_busy_q) || bq_valid_q || !rf_empty;

  // Two free slots: the lowest free one and another
  assign slot_avail2 = |(~slot_busy_q & ~slot_free_oh);

  logic unused_signals;
  assign unused_signals = ^{ar_match_oh, at_match_oh, free_oh, arb_grant, byp_oh, rf_full,
                            rf_in_ready, rel_in_ready, rel_valid, rel_count, rel_full, rel_empty};

endmodule
