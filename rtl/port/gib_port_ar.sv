// gib_port_ar: AR acceptance, decode and the read splitter of one slave port.
//
// Function: decodes an AR (unsupported cases, exclusive, AxUSER, AxCACHE), claims the read
//   ordering table entry of its ID and queues it (two-entry FIFO). The splitter walks the burst
//   at the FIFO head line by line and offers one line candidate a cycle: a read line request,
//   or for an unsupported burst one slot answered SLVERR with no request.
// Latency: AR handshake in cycle 0, candidate valid in cycle 1 from the FIFO head registers, so
//   the port's request register holds the first line request in cycle 2.
// Handshakes: ARREADY is low while pwr hold is high, the FIFO is full or the ordering table
//   refuses the ID (also while an atomic of that ID, or, for an AR that needs a free entry, an
//   atomic with read data is offered on AW), and under the tracking read acceptance rules.
//   cand_take: the candidate was granted (slot allocated, request loaded).
// Coherence: ACE decode (coh_on: coherent port with coherence enabled) or the channel's kind
//   (nc_on: a port that is not coherent while some port is enabled); kinds outside the subset
//   and transaction constraint violations are answered SLVERR like an unsupported burst.
module gib_port_ar #(
    parameter string         CONFIG     = "datacenter_nvme",
    parameter gib_pkg::cfg_t CFG        = gib_pkg::cfg_by_name(CONFIG),
    parameter int unsigned   PORT_INDEX = 0
) (
    // Clock and reset
    input  logic                                                   clk,
    input  logic                                                   rst_n,
    // AXI read address channel
    input  logic                                                   s_arvalid,
    output logic                                                   s_arready,
    input  logic                     [         gib_pkg::SID_W-1:0] s_arid,
    input  logic                     [        gib_pkg::ADDR_W-1:0] s_araddr,
    input  logic                     [     gib_pkg::AXI_LEN_W-1:0] s_arlen,
    input  logic                     [    gib_pkg::AXI_SIZE_W-1:0] s_arsize,
    input  logic                     [   gib_pkg::AXI_BURST_W-1:0] s_arburst,
    input  logic                                                   s_arlock,
    input  logic                     [   gib_pkg::AXI_CACHE_W-1:0] s_arcache,
    input  logic                     [        gib_pkg::USER_W-1:0] s_aruser,
    // ACE extras of the read address channel
    input  logic                     [     gib_pkg::ARSNOOP_W-1:0] s_arsnoop,
    input  logic                     [      gib_pkg::DOMAIN_W-1:0] s_ardomain,
    input  logic                     [         gib_pkg::BAR_W-1:0] s_arbar,
    // Coherence mode: ACE decode (coherent port, enabled) or the channel's kind (other ports)
    input  logic                                                   coh_on,
    input  logic                                                   nc_on,
    // Tracking read acceptance: ARID has reads outstanding, tracking table state, multi-line
    // reads outstanding; the claim of a table entry
    input  logic                                                   id_busy,
    input  logic                                                   trk_free,
    input  logic                     [gib_port_pkg::TRK_IDX_W-1:0] trk_free_idx,
    input  logic                                                   trk_any,
    input  logic                                                   multi_any,
    output logic                                                   trk_alloc,
    output logic                     [   gib_pkg::LINE_ADDR_W-1:0] trk_line,
    output logic                                                   multi_inc,
    output logic                                                   cviol,
    // Acceptance hold (power and quiesce controller)
    input  logic                                                   hold,
    // Read ordering table claim
    output logic                     [         gib_pkg::SID_W-1:0] claim_id,
    input  logic                                                   claim_ok,
    input  logic                     [    gib_port_pkg::ENT_W-1:0] claim_ent,
    output logic                                                   claim_fire,
    // Line candidate toward the port's request arbiter
    output logic                                                   cand_valid,
    output logic                                                   cand_noflit,
    output gib_pkg::line_req_t                                     cand_flit,
    output gib_port_pkg::slot_meta_t                               cand_meta,
    output logic                     [    gib_port_pkg::ENT_W-1:0] cand_ent,
    input  logic                                                   cand_take,
    // Status
    output logic                                                   busy,
    output logic                     [     gib_pkg::MAX_BANKS-1:0] wake
);

  import gib_pkg::*;
  import gib_port_pkg::*;

  localparam int unsigned NB_W = $clog2(CFG.port_data_w / 8);  // log2 bytes per beat

  generate
    if (!cfg_check(CFG)) begin : g_cfg_bad
      $error("gib_port_ar: illegal configuration");
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Decode (combinational from the AR inputs)
  // ---------------------------------------------------------------------------------------
  rd_desc_t               dec;
  logic     [       15:0] total_bytes;
  logic     [LINES_W-1:0] lines;
  geom_t                  geom;
  logic                   burst_err;
  logic                   excl_ok;

  gib_port_burst_dec #(
      .NB_W(NB_W)
  ) u_dec (
      .addr       (s_araddr[11:0]),
      .len        (s_arlen),
      .size       (s_arsize),
      .burst      (s_arburst),
      .total_bytes(total_bytes),
      .lines      (lines),
      .geom       (geom),
      .err        (burst_err),
      .excl_ok    (excl_ok)
  );

  // Coherence kind. On a coherent port with coherence enabled: the ACE table, a shareable
  // exclusive performed as the same read without AxLOCK; kinds outside the subset and reads
  // that break the transaction constraints (a tracking read not one whole line, INCR aligned
  // or WRAP; a ReadOnce crossing a line) are answered SLVERR without a line request. Other
  // ports while any port is enabled: ReadOnce, exclusives included. Otherwise COH_NONE.
  coh_dec_t ace;
  coh_e     coh;
  logic     lock_eff;
  logic     trk;
  logic     whole_line;
  logic     unsup;
  logic     multi;
  logic     accept_ok;

  assign ace = ar_coh_dec(s_arsnoop, s_ardomain, s_arbar);
  assign whole_line = !burst_err && (total_bytes == 16'(LINE_BYTES)) &&
      ((s_arburst == BURST_WRAP) ||
       ((s_arburst == BURST_INCR) && (s_araddr[LINE_OFF_W-1:0] == '0)));

  always_comb begin
    coh      = COH_NONE;
    lock_eff = s_arlock;
    unsup    = 1'b0;
    cviol    = 1'b0;
    if (coh_on) begin
      coh      = ace.coh;
      lock_eff = s_arlock && !ace.shareable;
      unsup    = ace.unsup;
      if (coh_is_tracking(ace.coh)) cviol = !whole_line;
      if (ace.coh == COH_READ_ONCE) cviol = !burst_err && (lines != LINES_W'(1'b1));
    end else if (nc_on) begin
      // An exclusive read fetches a unique holder's dirty data as a ReadOnce does, then arms
      coh = COH_READ_ONCE;
    end
  end

  // A tracking read the port performs: a tracking kind of one whole line (its decode does not
  // wait for the line count, which only ReadOnce's constraint uses)
  assign trk = coh_on && coh_is_tracking(ace.coh) && !ace.unsup && whole_line;
  // More than one line request (the deadlock rule keeps these apart from tracking reads): an
  // INCR burst crossing a line, a WRAP container above a line, a FIXED burst of several beats.
  // Timing: ARREADY depends on it, so it is taken from a 7-bit sum of the aligned line offset
  // and the burst's bytes rather than from the burst decode's line count; it is conservative
  // (an unsupported burst or a FIXED exclusive may count too), which only delays tracking reads
  // while such a read is outstanding. The count it feeds follows the same value to RLAST.
  logic [LINE_OFF_W-1:0] al_off;
  logic [  LINE_OFF_W:0] end_off;

  assign al_off = s_araddr[LINE_OFF_W-1:0] & ~LINE_OFF_W'((7'd1 << s_arsize) - 7'd1);
  assign end_off = {1'b0, al_off} + total_bytes[LINE_OFF_W:0];
  assign multi   = ((s_arburst == BURST_INCR) &&
      ((total_bytes > 16'(LINE_BYTES)) || (end_off > (LINE_OFF_W + 1)'(LINE_BYTES)))) ||
      ((s_arburst == BURST_WRAP) && (total_bytes > 16'(LINE_BYTES))) ||
      ((s_arburst == BURST_FIXED) && (s_arlen != '0));
  assign accept_ok = (!trk || (!id_busy && !multi_any && trk_free)) && (!multi || !trk_any);

  always_comb begin
    dec = '0;
    dec.addr = s_araddr;
    dec.len = s_arlen;
    dec.geom = geom;
    dec.id = s_arid;
    dec.ent = claim_ent;
    dec.err = burst_err || unsup || cviol;
    dec.coh = (unsup || cviol) ? COH_NONE : coh;
    dec.multi = multi;
    dec.trk_idx = trk_free_idx;
    // An exclusive read that cannot succeed (wider than one line, or outside the AXI exclusive
    // rules) becomes a plain read answering OKAY.
    dec.excl = lock_eff && excl_ok;
    dec.pc = CFG.pc_port_mask[PORT_INDEX] ? s_aruser[USER_PC_LSB+:PC_W] :
        pc_context(PORT_IDX_W'(PORT_INDEX), s_arid);
    dec.partition = fold_partition(CFG, s_aruser[USER_PART_LSB+:PART_FIELD_W]);
    dec.no_prefetch = s_aruser[USER_NOPF_BIT];
    // AMBA AXI and ACE Protocol Specification, section A4.4 "Memory types", table A4-5: for
    // reads ARCACHE[2] is the Allocate (read-allocate) bit and ARCACHE[3] is Other Allocate.
    dec.read_alloc = s_arcache[2];
  end

  // ---------------------------------------------------------------------------------------
  // Acceptance and the AR FIFO
  // ---------------------------------------------------------------------------------------
  logic                     fifo_in_ready;
  logic                     fifo_out_valid;
  logic                     fifo_pop;
  rd_desc_t                 head;
  logic     [$clog2(3)-1:0] fifo_count;
  logic                     fifo_full;
  logic                     fifo_empty;

  assign claim_id   = s_arid;
  assign s_arready  = !hold && fifo_in_ready && claim_ok && accept_ok;
  assign claim_fire = s_arvalid && s_arready;
  assign trk_alloc  = claim_fire && trk;
  assign trk_line   = s_araddr[ADDR_W-1:LINE_OFF_W];
  assign multi_inc  = claim_fire && multi;

  gib_fifo #(
      .WIDTH       ($bits(rd_desc_t)),
      .DEPTH       (2),
      .FALL_THROUGH(1'b0)
  ) u_ar_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (claim_fire),
      .in_ready (fifo_in_ready),
      .in_data  (dec),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_pop),
      .out_data (head),
      .count    (fifo_count),
      .full     (fifo_full),
      .empty    (fifo_empty)
  );

  // ---------------------------------------------------------------------------------------
  // Read splitter: one line of the head burst a cycle
  // ---------------------------------------------------------------------------------------
  logic                  started_q;
  logic [PAGE_OFF_W-1:0] off_q;
  logic [    PAGE_W-1:0] page_q;
  logic [   BEATS_W-1:0] left_q;
  logic [PAGE_OFF_W-1:0] cur_off;
  logic [    PAGE_W-1:0] cur_page;
  logic                  page_carry;
  logic [   BEATS_W-1:0] cur_left;
  logic [   BEATS_W-1:0] nbeats;
  logic [   BEATS_W-1:0] calc_nbeats;
  logic                  calc_last;
  logic                  excl_fixed;
  logic [LINE_OFF_W-1:0] byte_first;
  logic [LINE_OFF_W-1:0] byte_last;
  logic [LINE_OFF_W-1:0] start_off;
  logic [LINE_OFF_W-1:0] inline_mask;
  logic                  last_line;
  logic [PAGE_OFF_W-1:0] next_off;
  logic                  dataless;
  logic [LINE_OFF_W-1:0] beat_mask;
  logic [LINE_OFF_W-1:0] flit_first;
  logic [LINE_OFF_W-1:0] flit_last;

  assign cur_off    = started_q ? off_q : head.addr[PAGE_OFF_W-1:0];
  assign cur_page   = started_q ? page_q : head.addr[ADDR_W-1:PAGE_OFF_W];
  // An INCR burst continues into the next 4 KiB page (modulo 2^40) after the page's last line.
  assign page_carry = !head.geom.fixed && !head.geom.wrap && (&cur_off[PAGE_OFF_W-1:LINE_OFF_W]);
  assign cur_left   = started_q ? left_q : BEATS_W'(head.len) + BEATS_W'(1'b1);

  gib_port_line_calc u_calc (
      .off12      (cur_off),
      .beats_left (cur_left),
      .geom       (head.geom),
      .nbeats     (calc_nbeats),
      .byte_first (byte_first),
      .byte_last  (byte_last),
      .start_off  (start_off),
      .inline_mask(inline_mask),
      .last_line  (calc_last),
      .next_off12 (next_off)
  );

  // A FIXED exclusive read is one OP_EXCL_READ line request for all its beats: one read of the
  // line arms the monitor once, and every R beat repeats the same bytes of that read.
  assign excl_fixed = head.excl && head.geom.fixed;
  // A dataless read (CleanUnique, MakeUnique) is one line request for its first beat's bytes
  // (so one half returns) and one R beat with RLAST and zero data, whatever ARLEN says.
  assign dataless   = (head.coh == COH_CLEAN_UNIQUE);
  assign beat_mask  = LINE_OFF_W'((7'd1 << head.geom.size) - 7'd1);
  assign flit_first = dataless ? (head.addr[LINE_OFF_W-1:0] & ~beat_mask) : byte_first;
  assign flit_last  = dataless ? (flit_first | beat_mask) : byte_last;
  assign nbeats     = dataless ? BEATS_W'(1'b1) : (excl_fixed ? cur_left : calc_nbeats);
  assign last_line  = dataless || excl_fixed || calc_last;

  always_comb begin
    cand_meta             = '0;
    cand_meta.start_off   = start_off;
    cand_meta.size        = head.geom.size;
    cand_meta.fixed       = head.geom.fixed;
    cand_meta.inline_mask = inline_mask;
    cand_meta.nbeats_m1   = 8'(nbeats - BEATS_W'(1'b1));
    cand_meta.last        = last_line;
    cand_meta.shared      = (head.coh == COH_READ_SHARED);
    cand_meta.zero        = dataless;
    cand_meta.multi       = head.multi;
    cand_meta.trk         = coh_is_tracking(head.coh);
    cand_meta.trk_idx     = head.trk_idx;
    if (head.err) begin
      // One slot carries every beat of an unsupported burst, answered SLVERR.
      cand_meta.fixed     = 1'b1;
      cand_meta.nbeats_m1 = head.len;
      cand_meta.last      = 1'b1;
      cand_meta.err       = 1'b1;
      cand_meta.shared    = 1'b0;
      cand_meta.zero      = 1'b0;
      cand_meta.trk       = 1'b0;
    end
  end

  always_comb begin
    cand_flit             = '0;
    cand_flit.op          = head.excl ? OP_EXCL_READ : OP_READ;
    cand_flit.line_addr   = {cur_page, cur_off[PAGE_OFF_W-1:LINE_OFF_W]};
    cand_flit.port        = PORT_IDX_W'(PORT_INDEX);
    cand_flit.axi_id      = head.id;
    cand_flit.byte_first  = flit_first;
    cand_flit.byte_last   = flit_last;
    cand_flit.first_half  = start_off[LINE_OFF_W-1];
    cand_flit.size        = head.geom.size;
    cand_flit.pc          = head.pc;
    cand_flit.partition   = head.partition;
    cand_flit.no_prefetch = head.no_prefetch;
    cand_flit.read_alloc  = head.read_alloc;
    cand_flit.insert      = INSERT_MRU;
    cand_flit.coh         = head.coh;
  end

  assign cand_valid  = fifo_out_valid;
  assign cand_noflit = head.err;
  assign cand_ent    = head.ent;
  assign fifo_pop    = cand_take && (last_line || head.err);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started_q <= 1'b0;
    end else if (cand_take) begin
      started_q <= !fifo_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (cand_take) begin
      off_q  <= next_off;
      page_q <= cur_page + PAGE_W'(page_carry);
      left_q <= cur_left - nbeats;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Status: early wake and busy
  // ---------------------------------------------------------------------------------------
  // Early wake (Interfaces, gib_pwr_port_if: wake timing) from the cycle after the handshake:
  // the bank of the line the splitter offers, and of the first line of the AR waiting behind
  // the FIFO head (with two entries, the last AR taken). Wake is driven from registers only,
  // so no path runs from the AR inputs through the ordering tables to wake.
  logic [LINE_ADDR_W-1:0] tail_line_q;
  logic                   tail_err_q;

  always_ff @(posedge clk) begin
    if (claim_fire) begin
      tail_line_q <= s_araddr[ADDR_W-1:LINE_OFF_W];
      tail_err_q  <= burst_err;
    end
  end

  always_comb begin
    wake = '0;
    if (cand_valid && !cand_noflit) wake[bank_of(CFG, cand_flit.line_addr)] = 1'b1;
    if (fifo_full && !tail_err_q) wake[bank_of(CFG, tail_line_q)] = 1'b1;
  end

  assign busy = !fifo_empty;

  logic unused_signals;
  assign unused_signals = ^{s_arcache[3], s_arcache[1:0], fifo_count};

endmodule
