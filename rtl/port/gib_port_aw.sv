// gib_port_aw: AW acceptance and decode of one slave port (writes, exclusives, atomics).
//
// Function: decodes an AW (unsupported cases, exclusive, AXI5 AWATOP legality, AxUSER), claims a
//   write transaction and the write ordering table entry of its ID (and, for an atomic with read
//   data, a read ordering table entry under the same ID) and queues it (two-entry FIFO) for the
//   W collector. Cases answered without a line request (W beats still consumed): unsupported
//   bursts and illegal atomics (SLVERR on B, and on R for those with read data), and an
//   exclusive write wider than one line (OKAY, not performed).
// Latency: AW handshake in cycle 0, FIFO head valid in cycle 1.
// Handshakes: AWREADY is low while pwr hold is high, the FIFO is full, no write transaction is
//   free or an ordering table refuses the ID.
// Coherence: ACE decode (coh_on: coherent port with coherence enabled) or the channel's kind
//   (nc_on: a port that is not coherent while some port is enabled). Kinds outside the subset
//   and transaction constraint violations: W beats taken, SLVERR on B, no line request. An
//   Evict takes no W beats (nodata).
module gib_port_aw #(
    parameter string         CONFIG     = "datacenter_nvme",
    parameter gib_pkg::cfg_t CFG        = gib_pkg::cfg_by_name(CONFIG),
    parameter int unsigned   PORT_INDEX = 0
) (
    // Clock and reset
    input  logic                                              clk,
    input  logic                                              rst_n,
    // AXI write address channel
    input  logic                                              s_awvalid,
    output logic                                              s_awready,
    input  logic                   [      gib_pkg::SID_W-1:0] s_awid,
    input  logic                   [     gib_pkg::ADDR_W-1:0] s_awaddr,
    input  logic                   [  gib_pkg::AXI_LEN_W-1:0] s_awlen,
    input  logic                   [ gib_pkg::AXI_SIZE_W-1:0] s_awsize,
    input  logic                   [gib_pkg::AXI_BURST_W-1:0] s_awburst,
    input  logic                                              s_awlock,
    input  logic                   [     gib_pkg::USER_W-1:0] s_awuser,
    input  logic                   [ gib_pkg::AXI_ATOP_W-1:0] s_awatop,
    // ACE extras of the write address channel
    input  logic                   [  gib_pkg::AWSNOOP_W-1:0] s_awsnoop,
    input  logic                   [   gib_pkg::DOMAIN_W-1:0] s_awdomain,
    input  logic                   [      gib_pkg::BAR_W-1:0] s_awbar,
    // Coherence mode: ACE decode (coherent port, enabled) or the channel's kind (other ports)
    input  logic                                              coh_on,
    input  logic                                              nc_on,
    // Transaction constraint violation offered on AW (for the bound checker)
    output logic                                              cviol,
    // Acceptance hold (power and quiesce controller)
    input  logic                                              hold,
    // Write transaction and write ordering table claim
    output logic                                              wclaim_atomic,
    input  logic                                              wclaim_ok,
    input  logic                   [    gib_pkg::WSLOT_W-1:0] wclaim_wt,
    output logic                                              wclaim_fire,
    output gib_pkg::axi_resp_e                                wclaim_resp,
    // Read ordering table: AWID lookup, and the claim of an atomic with read data
    output logic                                              rclaim_offer,     // atomic offered
    output logic                                              rclaim_offer_rd,  // ...with R data
    input  logic                                              rclaim_busy,      // AWID has reads
    input  logic                                              rclaim_atom,      // held by an atomic
    input  logic                                              rclaim_free,      // an entry is free
    input  logic                   [ gib_port_pkg::ENT_W-1:0] rclaim_ent,
    output logic                                              rclaim_fire,
    // Accepted bursts toward the W collector
    output logic                                              desc_valid,
    output gib_port_pkg::wr_desc_t                            desc,
    input  logic                                              desc_pop,
    // Status
    output logic                                              busy,
    output logic                   [  gib_pkg::MAX_BANKS-1:0] wake
);

  import gib_pkg::*;
  import gib_port_pkg::*;

  localparam int unsigned NB_W = $clog2(CFG.port_data_w / 8);

  generate
    if (!cfg_check(CFG)) begin : g_cfg_bad
      $error("gib_port_aw: illegal configuration");
    end
  endgenerate

  // ---------------------------------------------------------------------------------------
  // Burst decode
  // ---------------------------------------------------------------------------------------
  logic  [       15:0] total_bytes;
  logic  [LINES_W-1:0] lines;
  geom_t               geom;
  logic                burst_err;
  logic                excl_ok;

  gib_port_burst_dec #(
      .NB_W(NB_W)
  ) u_dec (
      .addr       (s_awaddr[11:0]),
      .len        (s_awlen),
      .size       (s_awsize),
      .burst      (s_awburst),
      .total_bytes(total_bytes),
      .lines      (lines),
      .geom       (geom),
      .err        (burst_err),
      .excl_ok    (excl_ok)
  );

  // ---------------------------------------------------------------------------------------
  // Atomic decode (Interfaces, decision: legal atomics). AtomicStore, AtomicLoad and AtomicSwap
  // carry 1, 2, 4 or 8 bytes in one INCR beat aligned to the size. AtomicCompare carries 2 to 32
  // bytes (compare and swap values) aligned to half that size (one value): one INCR beat when it
  // fits the bus (the upper half's address is then unaligned to AWSIZE), else full-width beats,
  // INCR from the container start and WRAP from its upper half. Its inbound data is half the
  // outbound size. AWLOCK must be low. The atomic's ID is in use on both channels until it
  // completes (Ordering: atomics use their ID on both channels): see the claims.
  // ---------------------------------------------------------------------------------------
  logic                      is_atomic;
  logic                      is_store;
  logic                      is_load;
  logic                      is_swap;
  logic                      is_cmp;
  logic                      has_rdata;
  logic                      atom_ok;
  logic     [           5:0] tb6;  // total bytes (at most 32 when legal)
  logic     [           5:0] vb6;  // bytes of one value
  logic     [AXI_SIZE_W-1:0] atom_size;
  logic     [           1:0] len_log2;
  logic                      len_ok;
  logic     [           8:0] rbeats;
  logic     [LINE_OFF_W-1:0] aoff;
  logic                      cmp_wrap;
  coh_dec_t                  ace;
  coh_e                      coh;
  logic                      lock_eff;
  logic                      unsup;
  logic                      evict;
  logic                      whole_line;

  // Coherence kind. On a coherent port with coherence enabled: the ACE table, a shareable
  // exclusive performed as the same write without AxLOCK; WriteLineUnique and Evict must be one
  // whole line (INCR aligned or WRAP), WriteUnique must not cross a line. Other ports while any
  // port is enabled: WriteUnique for every write, exclusives and atomics included.
  assign ace = aw_coh_dec(s_awsnoop, s_awdomain, s_awbar, is_atomic);
  assign whole_line = !burst_err && (total_bytes == 16'(LINE_BYTES)) &&
      ((s_awburst == BURST_WRAP) || ((s_awburst == BURST_INCR) && (aoff == '0)));
  // An Evict never has W beats, also when it is answered SLVERR
  assign evict = coh_on && ace.shareable && !is_atomic && (s_awsnoop == AWSNOOP_EVICT);

  always_comb begin
    coh      = COH_NONE;
    lock_eff = s_awlock;
    unsup    = 1'b0;
    cviol    = 1'b0;
    if (coh_on) begin
      coh      = ace.coh;
      lock_eff = s_awlock && !ace.shareable;
      unsup    = ace.unsup;
      if (!is_atomic && ace.shareable && !ace.unsup) begin
        if (s_awsnoop == AWSNOOP_WRITE_LINE_UNIQUE || s_awsnoop == AWSNOOP_EVICT) begin
          cviol = !whole_line;
        end
        if (s_awsnoop == AWSNOOP_WRITE_UNIQUE) cviol = !burst_err && (lines != LINES_W'(1'b1));
      end
    end else if (nc_on) begin
      // An exclusive write invalidates the L1 copies as a WriteUnique does; the bank checks
      // the monitor before it decides on a snoop, so one that fails snoops nothing
      coh = COH_WRITE_UNIQUE;
    end
  end

  assign aoff      = s_awaddr[LINE_OFF_W-1:0];
  assign is_atomic = (s_awatop != '0);
  assign is_store  = (s_awatop[5:4] == ATOP_TYPE_STORE);
  assign is_load   = (s_awatop[5:4] == ATOP_TYPE_LOAD);
  assign is_swap   = (s_awatop == ATOP_SWAP);
  assign is_cmp    = (s_awatop == ATOP_COMPARE);
  // Read data for every atomic of type 1x: AtomicLoad, AtomicSwap, AtomicCompare and the reserved
  // encodings of type 11, whose master expects R beats as for a swap (answered SLVERR).
  assign has_rdata = s_awatop[5];
  assign tb6       = 6'(total_bytes);
  assign vb6       = is_cmp ? (tb6 >> 1) : tb6;
  // Interfaces, decision (legal atomics): a one-beat AtomicCompare is INCR; one of several
  // full-width beats is WRAP when AWADDR is the upper half's address.
  assign cmp_wrap  = (s_awlen != 8'd0) && ((aoff & (tb6 - 6'd1)) != 6'd0);

  always_comb begin
    len_ok   = 1'b1;
    len_log2 = 2'd0;
    case (s_awlen)
      8'd0:    len_log2 = 2'd0;
      8'd1:    len_log2 = 2'd1;
      8'd3:    len_log2 = 2'd2;
      default: len_ok = 1'b0;
    endcase
  end

  assign atom_size = s_awsize + AXI_SIZE_W'(len_log2);

  always_comb begin
    atom_ok = !lock_eff && len_ok && (s_awsize <= AXI_SIZE_W'(NB_W));
    if (is_store || is_load || is_swap) begin
      atom_ok = atom_ok && !burst_err && (s_awburst == BURST_INCR) && (s_awlen == 8'd0) &&
          (s_awsize <= 3'd3) && ((aoff & (tb6 - 6'd1)) == 6'd0);
    end else if (is_cmp) begin
      // The general WRAP rules (length, alignment) do not apply, so burst_err is not used.
      atom_ok = atom_ok && (total_bytes >= 16'd2) && (total_bytes <= 16'd32) &&
          ((aoff & (vb6 - 6'd1)) == 6'd0) &&
          ((s_awlen == 8'd0) || (s_awsize == AXI_SIZE_W'(NB_W))) &&
          (s_awburst == AXI_BURST_W'(cmp_wrap ? BURST_WRAP : BURST_INCR));
    end else begin
      atom_ok = 1'b0;  // reserved AWATOP encoding
    end
  end

  // R beats of an atomic with read data: one, or half the W beats of a multi-beat compare
  assign rbeats = (is_cmp && s_awlen != 8'd0) ? ((9'(s_awlen) + 9'd1) >> 1) : (9'(s_awlen) + 9'd1);

  // ---------------------------------------------------------------------------------------
  // Descriptor
  // ---------------------------------------------------------------------------------------
  wr_desc_t dec;
  logic     excl_fail;
  logic     drop;

  // An exclusive write that cannot succeed (wider than one line, or outside the AXI exclusive
  // rules) is not performed and answers OKAY.
  assign excl_fail = !is_atomic && lock_eff && !burst_err && !excl_ok;
  assign drop      = (is_atomic ? !atom_ok : (burst_err || excl_fail)) || unsup || cviol;

  always_comb begin
    dec = '0;
    dec.addr = s_awaddr;
    dec.len = s_awlen;
    dec.geom = geom;
    dec.id = s_awid;
    dec.wt = wclaim_wt;
    dec.op = is_atomic ? OP_ATOMIC : (lock_eff ? OP_EXCL_WRITE : OP_WRITE);
    dec.drop = drop;
    dec.nodata = evict;
    dec.coh = (unsup || cviol) ? COH_NONE : coh;
    dec.atop = s_awatop;
    dec.atom_size = atom_size;
    dec.atom_first = aoff;
    dec.atom_last = aoff + vb6 - 6'd1;
    dec.rdata = is_atomic && has_rdata;
    dec.rd_ent = rclaim_ent;
    dec.pc = CFG.pc_port_mask[PORT_INDEX] ? s_awuser[USER_PC_LSB+:PC_W] :
        pc_context(PORT_IDX_W'(PORT_INDEX), s_awid);
    dec.partition = fold_partition(CFG, s_awuser[USER_PART_LSB+:PART_FIELD_W]);
    dec.no_prefetch = s_awuser[USER_NOPF_BIT];
    // R beats of an atomic: bus-wide lanes from AWADDR, wrapping inside the inbound value
    dec.rmeta.start_off = aoff & ~LINE_OFF_W'((7'd1 << NB_W) - 7'd1);
    dec.rmeta.size = AXI_SIZE_W'(NB_W);
    dec.rmeta.fixed = 1'b0;
    dec.rmeta.inline_mask = LINE_OFF_W'((rbeats << NB_W) - 9'd1);
    dec.rmeta.nbeats_m1 = 8'(rbeats - 9'd1);
    dec.rmeta.last = 1'b1;
    dec.rmeta.err = drop;
  end

  // ---------------------------------------------------------------------------------------
  // Acceptance and the AW FIFO
  // ---------------------------------------------------------------------------------------
  logic       fifo_in_ready;
  logic       fifo_empty;
  logic       fifo_full;
  logic [1:0] fifo_count;
  logic       rd_ok;

  // An atomic starts only when no read of its ID is outstanding (and takes a read ordering
  // table entry if it returns data); any other write waits while an atomic holds its ID on the
  // read channel. The write ordering table applies the same rules on the write channel.
  assign rd_ok = is_atomic ? (!rclaim_busy && (!dec.rdata || rclaim_free)) : !rclaim_atom;
  assign wclaim_atomic = is_atomic;
  assign wclaim_resp   = ((is_atomic ? !atom_ok : burst_err) || unsup || cviol) ? RESP_SLVERR :
      (excl_fail ? RESP_OKAY : (lock_eff && !is_atomic ? RESP_EXOKAY : RESP_OKAY));
  assign s_awready = !hold && fifo_in_ready && wclaim_ok && rd_ok;
  assign wclaim_fire = s_awvalid && s_awready;
  assign rclaim_fire = wclaim_fire && dec.rdata;
  // While an atomic is offered the read ordering table holds an AR of the same ID, and while
  // one with read data is offered also an AR that needs a free entry, whether the atomic is
  // taken or not: an AR cannot slip past the atomic's lookup of its ID, and the two claims of
  // a cycle never name the same entry. Decided from AWVALID and AWATOP alone, not from the
  // acceptance, so that no path runs from the AW lookups to s_arready.
  assign rclaim_offer = s_awvalid && is_atomic;
  assign rclaim_offer_rd = s_awvalid && dec.rdata;

  gib_fifo #(
      .WIDTH       ($bits(wr_desc_t)),
      .DEPTH       (2),
      .FALL_THROUGH(1'b0)
  ) u_aw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wclaim_fire),
      .in_ready (fifo_in_ready),
      .in_data  (dec),
      .out_valid(desc_valid),
      .out_ready(desc_pop),
      .out_data (desc),
      .count    (fifo_count),
      .full     (fifo_full),
      .empty    (fifo_empty)
  );

  // Early wake (Interfaces, gib_pwr_port_if: wake timing) from the cycle after the handshake:
  // the W collector wakes the line it collects for the FIFO head, this stage the first line of
  // the AW waiting behind the head (with two entries, the last AW taken). Wake is driven from
  // registers only, so no path runs from the AW inputs through the ordering tables to wake.
  logic [LINE_ADDR_W-1:0] tail_line_q;
  logic                   tail_drop_q;

  always_ff @(posedge clk) begin
    if (wclaim_fire) begin
      tail_line_q <= s_awaddr[ADDR_W-1:LINE_OFF_W];
      tail_drop_q <= drop;
    end
  end

  always_comb begin
    wake = '0;
    if (fifo_full && !tail_drop_q) wake[bank_of(CFG, tail_line_q)] = 1'b1;
  end

  assign busy = !fifo_empty;

  logic unused_signals;
  assign unused_signals = ^{lines, fifo_count};

endmodule
