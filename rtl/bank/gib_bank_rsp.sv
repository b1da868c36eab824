// gib_bank_rsp: response buffers of one bank and their line RAM, before rd_ret_o, wr_done_o.
//
// Function: one gib_ram_1r1w (the output line RAM), written at D2 (one line a pass at most),
//   holds HIT_DEPTH hit read lines, FR_DEPTH fill response lines and the victim buffer's
//   lines with their poison bits. Hit read buffer: lines and a header queue (port, slot, a
//   response per 128 bits); a hit pushed into an empty buffer also loads half 0 into a bypass
//   register, so half 0 leaves the cycle after D2 while the RAM is read for half 1. Hit write
//   buffer: HIT_DEPTH write responses. Fill response buffer: a descriptor (targets, memory
//   response) per fill pushed at T4 (head target decoded into registers), its merged line
//   written at D2; T1 takes a fill only with an entry free. rd_ret_o alternates whole lines
//   between the hit and fill buffers; the RAM output holds the line returned and the next
//   line is read in the cycle the current half 1 is taken (read address precomputed for each
//   outcome of the cycle's handshakes). The victim buffer's read goes first unless a half is
//   offered and not taken. wr_done_o alternates between the hit write buffer and the fill
//   buffer's write targets; an exclusive fill target is EXOKAY when the memory answered OKAY.
// Latency: a read hit pushed in cycle j offers half 0 in j+1, half 1 in j+2 (empty buffer);
//   a fill written in cycle j offers a read target in j+2; a granted victim read in cycle j
//   has its line on vb_rd_data in j+1.
// Handshakes: rd_ret_o, wr_done_o valid/ready, an offer held until taken; pushes without
//   backpressure (room reserved).
module gib_bank_rsp #(
    parameter string         CONFIG    = "datacenter_nvme",
    parameter gib_pkg::cfg_t CFG       = gib_pkg::cfg_by_name(CONFIG),
    parameter int unsigned   HIT_DEPTH = 4,
    parameter int unsigned   FR_DEPTH  = 4
) (
    // Clock and reset
    input logic clk,
    input logic rst_n,
    // Hit read buffer (D2)
    input logic hr_push,
    input logic [gib_pkg::PORT_IDX_W-1:0] hr_port,
    input logic [gib_pkg::RSLOT_W-1:0] hr_slot,
    input logic [3:0][gib_pkg::AXI_RESP_W-1:0] hr_resp,
    input logic [gib_pkg::LINE_BITS-1:0] hr_data,
    output logic [$clog2(HIT_DEPTH+1)-1:0] hr_count,
    // Hit write buffer (D2)
    input logic hw_push,
    input logic [gib_pkg::PORT_IDX_W-1:0] hw_port,
    input logic [gib_pkg::WSLOT_W-1:0] hw_slot,
    input gib_pkg::axi_resp_e hw_resp,
    output logic [$clog2(HIT_DEPTH+1)-1:0] hw_count,
    // Fill response buffer: descriptor at the fill's T4, line at its D2
    input logic fd_push,
    input logic [gib_bank_pkg::TGT_CNT_W-1:0] fd_ntgt,
    input gib_bank_pkg::mshr_tgt_t [gib_bank_pkg::MAX_TGTS-1:0] fd_tgts,
    input gib_pkg::axi_resp_e fd_resp,
    input logic fl_wr,
    input logic [gib_pkg::LINE_BITS-1:0] fl_data,
    output logic [$clog2(FR_DEPTH+1)-1:0] fr_free,
    // Victim lines: written at D2, read for the victim buffer's writeback
    input logic vd_en,
    input logic [gib_pkg::VB_IDX_W-1:0] vd_idx,
    input logic [gib_pkg::LINE_BITS-1:0] vd_data,
    input logic [gib_pkg::WORDS_PER_LINE-1:0] vd_poison,
    input logic vb_rd_req,
    input logic [gib_pkg::VB_IDX_W-1:0] vb_rd_idx,
    output logic vb_rd_gnt,
    output logic [gib_pkg::LINE_BITS+gib_pkg::WORDS_PER_LINE-1:0] vb_rd_data,
    // Power control of the RAM
    input logic retain,
    // Outputs
    gib_rd_ret_if.src rd_ret_o,
    gib_wr_done_if.src wr_done_o,
    // Status
    output logic busy
);

  import gib_pkg::*;
  import gib_bank_pkg::*;

  localparam int unsigned HdrW = PORT_IDX_W + RSLOT_W + 4 * AXI_RESP_W;
  localparam int unsigned HwW = PORT_IDX_W + WSLOT_W + AXI_RESP_W;
  localparam int unsigned HPtrW = $clog2(HIT_DEPTH);
  localparam int unsigned FPtrW = $clog2(FR_DEPTH);
  localparam int unsigned FCntW = $clog2(FR_DEPTH + 1);

  if (!cfg_check(
          CFG
      ) || (HIT_DEPTH < 2) || (FR_DEPTH < 2) || ((HIT_DEPTH & (HIT_DEPTH - 1)) != 0) ||
          ((FR_DEPTH & (FR_DEPTH - 1)) != 0)) begin : g_cfg_check
    $error("gib_bank_rsp: illegal configuration");
  end

  localparam int unsigned NV = CFG.victims_per_bank;
  localparam int unsigned Depth = HIT_DEPTH + FR_DEPTH + NV;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned RamW = LINE_BITS + WORDS_PER_LINE;
  localparam int unsigned FrBase = HIT_DEPTH;  // first fill line
  localparam int unsigned VbBase = HIT_DEPTH + FR_DEPTH;  // first victim line

  // What the RAM output holds: the line of the last read
  typedef enum logic [1:0] {
    OUT_NONE = 2'd0,
    OUT_HIT  = 2'd1,
    OUT_FILL = 2'd2,
    OUT_VICT = 2'd3
  } out_e;

  // ---------------------------------------------------------------------------------------
  // Hit read buffer: header queue and RAM entries, half-line bypass
  // ---------------------------------------------------------------------------------------
  logic                                  hq_valid;
  logic                                  hq_pop;
  logic [      HdrW-1:0]                 hq_out;
  logic [PORT_IDX_W-1:0]                 hq_port;
  logic [   RSLOT_W-1:0]                 hq_slot;
  logic [           3:0][AXI_RESP_W-1:0] hq_resp;
  logic [     HPtrW-1:0]                 hwp_q;  // entry of the next push
  logic [     HPtrW-1:0]                 hrp_q;  // entry of the head
  logic                                  h_byp_q;  // bypass register holds the head's half 0
  logic [ HALF_BITS-1:0]                 byp_q;
  logic                                  byp_load;

  logic                                  hit_rd_q_in_ready;
  logic                                  hit_rd_q_full;
  logic                                  hit_rd_q_empty;
  gib_fifo #(
      .WIDTH       (HdrW),
      .DEPTH       (HIT_DEPTH),
      .FALL_THROUGH(0)
  ) u_hit_rd_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hr_push),
      .in_ready (hit_rd_q_in_ready),
      .in_data  ({hr_port, hr_slot, hr_resp}),
      .out_valid(hq_valid),
      .out_ready(hq_pop),
      .out_data (hq_out),
      .count    (hr_count),
      .full     (hit_rd_q_full),
      .empty    (hit_rd_q_empty)
  );

  assign {hq_port, hq_slot, hq_resp} = hq_out;

  // The pushed line becomes the head in the next cycle: its half 0 takes the bypass
  assign byp_load                    = hr_push && ((hr_count == '0) || ((hr_count == 1) && hq_pop));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hwp_q   <= '0;
      hrp_q   <= '0;
      h_byp_q <= 1'b0;
    end else begin
      if (hr_push) hwp_q <= hwp_q + HPtrW'(1'b1);
      if (hq_pop) hrp_q <= hrp_q + HPtrW'(1'b1);
      if (byp_load) h_byp_q <= 1'b1;
      else if (hq_pop) h_byp_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (byp_load) byp_q <= hr_data[HALF_BITS-1:0];
  end

  // ---------------------------------------------------------------------------------------
  // Hit write buffer
  // ---------------------------------------------------------------------------------------
  logic           wq_valid;
  logic           wq_pop;
  logic [HwW-1:0] wq_out;

  logic           hit_wr_q_in_ready;
  logic           hit_wr_q_full;
  logic           hit_wr_q_empty;
  gib_fifo #(
      .WIDTH       (HwW),
      .DEPTH       (HIT_DEPTH),
      .FALL_THROUGH(0)
  ) u_hit_wr_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hw_push),
      .in_ready (hit_wr_q_in_ready),
      .in_data  ({hw_port, hw_slot, hw_resp}),
      .out_valid(wq_valid),
      .out_ready(wq_pop),
      .out_data (wq_out),
      .count    (hw_count),
      .full     (hit_wr_q_full),
      .empty    (hit_wr_q_empty)
  );

  // ---------------------------------------------------------------------------------------
  // Fill response buffer: descriptors in flops, lines in the RAM, answered in order
  // ---------------------------------------------------------------------------------------
  localparam int unsigned TgtSpan = 2 ** TGT_CNT_W;  // target indices k_q + 2 stays below

  logic      [ FR_DEPTH-1:0][TGT_CNT_W-1:0] fr_ntgt_q;
  mshr_tgt_t [ FR_DEPTH-1:0][ MAX_TGTS-1:0] fr_tgts_q;
  axi_resp_e [ FR_DEPTH-1:0]                fr_resp_q;
  mshr_tgt_t [ FR_DEPTH-1:0][  TgtSpan-1:0] fr_tgt;  // targets, zero past MAX_TGTS
  logic      [      FPtrW:0]                fdp_q;  // descriptor write pointer
  logic      [      FPtrW:0]                flp_q;  // line write pointer (lags to D2)
  logic      [      FPtrW:0]                frp_q;  // head pointer (descriptor decode)
  logic      [      FPtrW:0]                frp_s_q;  // copy of frp_q (read schedule)
  logic      [TGT_CNT_W-1:0]                k_q;  // target being answered
  logic      [TGT_CNT_W-1:0]                k_adv;  // the target after it
  logic      [TGT_CNT_W-1:0]                k_adv2;
  logic      [    FPtrW-1:0]                f_head;
  logic      [    FPtrW-1:0]                f_next;
  logic      [    FPtrW-1:0]                f_next2;
  logic      [    FPtrW-1:0]                s_head;  // f_head and f_next from the copy
  logic      [    FPtrW-1:0]                s_next;
  // Head decode registers
  mshr_tgt_t                                ftgt_q;  // target k_q of the head fill
  logic                                     f_last_q;  // k_q is the head fill's last target
  axi_resp_e                                f_resp_q;  // the head fill's memory response
  logic                                     fa_wr_q;  // its target k_q + 1 is a write
  logic                                     fp_wr_q;  // target 0 of the next fill is a write
  // Head decode candidates: no answer in this cycle (stay), the head target answered and
  // not its fill's last (adv), the head fill's last target answered (pop)
  mshr_tgt_t                                c_stay;
  mshr_tgt_t                                c_adv;
  mshr_tgt_t                                c_pop;
  logic                                     l_stay;
  logic                                     l_adv;
  logic                                     l_pop;
  axi_resp_e                                r_stay;
  axi_resp_e                                r_pop;
  logic                                     wa_stay;
  logic                                     wa_adv;
  logic                                     wa_pop;
  logic                                     wp_stay;
  logic                                     wp_pop;
  axi_resp_e                                f_rd_resp;
  logic                                     f_head_ok;  // head line written
  logic                                     f_next_ok;  // the line after the head written
  logic                                     f_rd_avail;  // head target is a read
  logic                                     f_rd_valid;
  logic                                     f_wr_valid;
  logic                                     f_rd_done;  // read target: half 1 taken
  logic                                     f_wr_done;
  logic                                     f_adv;  // the head target is answered
  logic                                     f_pop;
  logic      [      FPtrW:0]                f_used;

  assign f_head    = frp_q[FPtrW-1:0];
  assign f_next    = f_head + FPtrW'(1'b1);
  assign f_next2   = f_next + FPtrW'(1'b1);
  assign s_head    = frp_s_q[FPtrW-1:0];
  assign s_next    = s_head + FPtrW'(1'b1);
  assign k_adv     = k_q + TGT_CNT_W'(1'b1);
  assign k_adv2    = k_q + TGT_CNT_W'(2'd2);
  assign f_head_ok = (frp_s_q != flp_q);
  assign f_next_ok = ((frp_s_q + (FPtrW + 1)'(1'b1)) != flp_q);
  assign f_used    = fdp_q - frp_q;
  assign fr_free   = FCntW'(FR_DEPTH) - f_used;

  always_ff @(posedge clk) begin
    if (fd_push) begin
      fr_ntgt_q[fdp_q[FPtrW-1:0]] <= fd_ntgt;
      fr_tgts_q[fdp_q[FPtrW-1:0]] <= fd_tgts;
      fr_resp_q[fdp_q[FPtrW-1:0]] <= fd_resp;
    end
  end

  always_comb begin
    fr_tgt = '0;
    for (int unsigned e = 0; e < FR_DEPTH; e++) begin
      for (int unsigned k = 0; k < MAX_TGTS; k++) fr_tgt[e][k] = fr_tgts_q[e][k];
    end
  end

  // Timing: the head decode is registered, loaded every cycle from the descriptors at the
  // head pointers of the next cycle. Its candidates depend on registers only, so the head
  // pointer's fan-out into the descriptors stays off the read schedule below, and the
  // answer of this cycle only selects among them. A descriptor is written at fdp_q, never at
  // an entry between frp_q and flp_q (fr_free reserves its entry), so the decode equals the
  // descriptors' whenever f_head_ok (fa_wr_q: whenever target k_q + 1 exists; fp_wr_q:
  // whenever f_next_ok too).
  assign c_stay  = fr_tgt[f_head][k_q];
  assign c_adv   = fr_tgt[f_head][k_adv];
  assign c_pop   = fr_tgt[f_next][0];
  assign l_stay  = k_adv == fr_ntgt_q[f_head];
  assign l_adv   = k_adv2 == fr_ntgt_q[f_head];
  assign l_pop   = fr_ntgt_q[f_next] == TGT_CNT_W'(1'b1);
  assign r_stay  = fr_resp_q[f_head];
  assign r_pop   = fr_resp_q[f_next];
  assign wa_stay = fr_tgt[f_head][k_adv].wr;
  assign wa_adv  = fr_tgt[f_head][k_adv2].wr;
  assign wa_pop  = fr_tgt[f_next][1].wr;
  assign wp_stay = fr_tgt[f_next][0].wr;
  assign wp_pop  = fr_tgt[f_next2][0].wr;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ftgt_q   <= '0;
      f_last_q <= 1'b0;
      f_resp_q <= RESP_OKAY;
      fa_wr_q  <= 1'b0;
      fp_wr_q  <= 1'b0;
    end else if (f_pop) begin
      ftgt_q   <= c_pop;
      f_last_q <= l_pop;
      f_resp_q <= r_pop;
      fa_wr_q  <= wa_pop;
      fp_wr_q  <= wp_pop;
    end else if (f_adv) begin
      ftgt_q   <= c_adv;
      f_last_q <= l_adv;
      f_resp_q <= r_stay;
      fa_wr_q  <= wa_adv;
      fp_wr_q  <= wp_stay;
    end else begin
      ftgt_q   <= c_stay;
      f_last_q <= l_stay;
      f_resp_q <= r_stay;
      fa_wr_q  <= wa_stay;
      fp_wr_q  <= wp_stay;
    end
  end

  // An exclusive target (exclusive read, armed exclusive write) is answered EXOKAY unless the
  // memory answered an error
  assign f_rd_resp  = (f_resp_q == RESP_OKAY && ftgt_q.excl) ? RESP_EXOKAY : f_resp_q;
  assign f_rd_avail = f_head_ok && !ftgt_q.wr;
  assign f_wr_valid = f_head_ok && ftgt_q.wr;
  assign f_adv      = f_rd_done || f_wr_done;
  assign f_pop      = f_adv && f_last_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fdp_q   <= '0;
      flp_q   <= '0;
      frp_q   <= '0;
      frp_s_q <= '0;
      k_q     <= '0;
    end else begin
      if (fd_push) fdp_q <= fdp_q + (FPtrW + 1)'(1'b1);
      if (fl_wr) flp_q <= flp_q + (FPtrW + 1)'(1'b1);
      if (f_pop) begin
        frp_q   <= frp_q + (FPtrW + 1)'(1'b1);
        frp_s_q <= frp_s_q + (FPtrW + 1)'(1'b1);
        k_q     <= '0;
      end else if (f_adv) begin
        k_q <= k_adv;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Output line RAM: one write (D2) and one read a cycle
  // ---------------------------------------------------------------------------------------
  logic             ram_we;
  logic [AddrW-1:0] ram_waddr;
  logic [ RamW-1:0] ram_wdata;
  logic             ram_re;
  logic [AddrW-1:0] ram_raddr;
  logic [ RamW-1:0] ram_rdata;
  out_e             out_kind_q;  // line at the RAM output
  logic [AddrW-1:0] out_addr_q;
  logic             h_loaded;  // the RAM output holds the hit head's line
  logic             f_loaded;  // the RAM output holds the fill head's line

  // A pass pushes at most one line at D2 (a read hit, a fill with targets or a dirty victim)
  always_comb begin
    ram_we    = hr_push || fl_wr || vd_en;
    ram_waddr = AddrW'(hwp_q);
    ram_wdata = {{WORDS_PER_LINE{1'b0}}, hr_data};
    if (fl_wr) begin
      ram_waddr = AddrW'(FrBase + 32'(flp_q[FPtrW-1:0]));
      ram_wdata = {{WORDS_PER_LINE{1'b0}}, fl_data};
    end else if (vd_en) begin
      ram_waddr = AddrW'(VbBase + 32'(vd_idx));
      ram_wdata = {vd_poison, vd_data};
    end
  end

  // The four lines that the read schedule may ask for, and whether the RAM output holds each
  logic [AddrW-1:0] a_h0;  // hit head
  logic [AddrW-1:0] a_h1;  // the hit entry after the head
  logic [AddrW-1:0] a_f0;  // fill head
  logic [AddrW-1:0] a_f1;  // the fill entry after the head
  logic             e_h0;
  logic             e_h1;
  logic             e_f0;
  logic             e_f1;

  assign a_h0     = AddrW'(hrp_q);
  assign a_h1     = AddrW'(hrp_q + HPtrW'(1'b1));
  assign a_f0     = AddrW'(FrBase + 32'(s_head));
  assign a_f1     = AddrW'(FrBase + 32'(s_next));
  assign e_h0     = (out_kind_q == OUT_HIT) && (out_addr_q == a_h0);
  assign e_h1     = (out_kind_q == OUT_HIT) && (out_addr_q == a_h1);
  assign e_f0     = (out_kind_q == OUT_FILL) && (out_addr_q == a_f0);
  assign e_f1     = (out_kind_q == OUT_FILL) && (out_addr_q == a_f1);
  assign h_loaded = hq_valid && e_h0;
  assign f_loaded = f_head_ok && e_f0;

  // ---------------------------------------------------------------------------------------
  // Read return: whole lines, alternating between hit buffer and fill buffer
  // ---------------------------------------------------------------------------------------
  logic rd_busy_q;  // half 0 taken, half 1 pending
  logic rd_hold_q;  // half 0 offered, not taken
  logic rd_src_q;  // 0: hit buffer, 1: fill buffer
  logic rd_pri_q;  // source preferred at the next choice
  logic rd_src;
  logic rd_take;
  logic h_valid;
  logic f_valid;

  // A source is chosen from what is waiting, not from what is loaded, so that the read
  // issued for the choice (below) is the line returned next
  always_comb begin
    if (rd_busy_q || rd_hold_q) rd_src = rd_src_q;
    else if (hq_valid && f_rd_avail) rd_src = rd_pri_q;
    else rd_src = f_rd_avail;
  end

  assign h_valid        = hq_valid && (h_loaded || (!rd_busy_q && h_byp_q));
  assign f_rd_valid     = f_rd_avail && f_loaded;
  assign f_valid        = f_rd_valid;
  assign rd_ret_o.valid = rd_src ? f_valid : h_valid;
  assign rd_take        = rd_ret_o.valid && rd_ret_o.ready;

  always_comb begin
    rd_ret_o.flit      = '0;
    rd_ret_o.flit.half = rd_busy_q;
    if (rd_src) begin
      rd_ret_o.flit.port = ftgt_q.port;
      rd_ret_o.flit.rslot = ftgt_q.slot;
      rd_ret_o.flit.resp[0] = f_rd_resp;
      rd_ret_o.flit.resp[1] = f_rd_resp;
      rd_ret_o.flit.data = rd_busy_q ? ram_rdata[HALF_BITS+:HALF_BITS] : ram_rdata[HALF_BITS-1:0];
    end else begin
      rd_ret_o.flit.port    = hq_port;
      rd_ret_o.flit.rslot   = hq_slot;
      rd_ret_o.flit.resp[0] = rd_busy_q ? hq_resp[2] : hq_resp[0];
      rd_ret_o.flit.resp[1] = rd_busy_q ? hq_resp[3] : hq_resp[1];
      if (rd_busy_q) rd_ret_o.flit.data = ram_rdata[HALF_BITS+:HALF_BITS];
      else if (h_loaded) rd_ret_o.flit.data = ram_rdata[HALF_BITS-1:0];
      else rd_ret_o.flit.data = byp_q;
    end
  end

  assign hq_pop    = rd_take && rd_busy_q && !rd_src;
  assign f_rd_done = rd_take && rd_busy_q && rd_src;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_busy_q <= 1'b0;
      rd_hold_q <= 1'b0;
      rd_src_q  <= 1'b0;
      rd_pri_q  <= 1'b0;
    end else begin
      if (rd_take) begin
        rd_busy_q <= !rd_busy_q;
        rd_hold_q <= 1'b0;
        rd_src_q  <= rd_src;
        if (rd_busy_q) rd_pri_q <= !rd_src;
      end else if (rd_ret_o.valid && !rd_busy_q) begin
        rd_hold_q <= 1'b1;
        rd_src_q  <= rd_src;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Read scheduling: the line rd_ret_o returns in the next cycle, read now unless the RAM
  // output already holds it; the victim buffer's read goes first
  // ---------------------------------------------------------------------------------------
  // Timing: the choice depends on this cycle's answers (rd_ret_o taken, a fill write target
  // answered on wr_done_o), which arrive late through the response crossbar's arbitration.
  // The choice is therefore worked out from registered terms for each of the four outcomes
  // (rd_plan), and the outcomes only select one of the four plans, its read address among
  // four precomputed ones and whether the RAM output already holds that line.
  typedef struct packed {
    logic busy;         // rd_busy_q
    logic valid;        // rd_ret_o.valid
    logic src;          // rd_src
    logic pri;          // rd_pri_q
    logic h_avail;      // a hit line is waiting
    logic h_more;       // a second hit line is waiting
    logic f_avail;      // the fill head target is a read with its line written
    logic f_last;       // the fill head target is its fill's last
    logic f_adv_avail;  // the head fill's next target is a read
    logic f_pop_avail;  // the next fill's first target is a read with its line written
  } rd_terms_t;

  typedef struct packed {
    logic want;  // a line is returned in the next cycle
    logic fill;  // from the fill response buffer (else the hit read buffer)
    logic next;  // the entry after the head (else the head)
  } rd_plan_t;

  function automatic rd_plan_t rd_plan(input rd_terms_t t, input logic take, input logic wdone);
    rd_plan_t p;
    logic     lock;  // the next cycle continues this cycle's line
    logic     pri;
    logic     h_pop;
    logic     h_avail;
    logic     f_ans;
    logic     f_done;
    logic     f_avail;
    lock    = (t.busy && !take) || (!t.busy && t.valid);
    pri     = (take && t.busy) ? !t.src : t.pri;
    // Hit head after this cycle's pop
    h_pop   = take && t.busy && !t.src;
    h_avail = h_pop ? t.h_more : t.h_avail;
    // Fill head and target after this cycle's answer
    f_ans   = (take && t.busy && t.src) || wdone;
    f_done  = f_ans && t.f_last;
    f_avail = f_ans ? (t.f_last ? t.f_pop_avail : t.f_adv_avail) : t.f_avail;
    p       = '0;
    if (lock) begin
      p.want = 1'b1;
      p.fill = t.src;
    end else if (h_avail && f_avail) begin
      p.want = 1'b1;
      p.fill = pri;
      p.next = pri ? f_done : h_pop;
    end else if (h_avail || f_avail) begin
      p.want = 1'b1;
      p.fill = f_avail;
      p.next = f_avail ? f_done : h_pop;
    end else begin
      p.next = h_pop;
    end
    return p;
  endfunction

  rd_terms_t rt;
  rd_plan_t [3:0] plans;  // by {rd_take, f_wr_done}
  logic [3:0] plan_re;  // the plan's line must be read (the output does not hold it)
  logic [3:0] plan_fill;
  logic [3:0][AddrW-1:0] plan_addr;
  logic [1:0] plan_sel;

  assign rt.busy        = rd_busy_q;
  assign rt.valid       = rd_ret_o.valid;
  assign rt.src         = rd_src;
  assign rt.pri         = rd_pri_q;
  assign rt.h_avail     = hq_valid;
  assign rt.h_more      = hr_count > 1;
  assign rt.f_avail     = f_rd_avail;
  assign rt.f_last      = f_last_q;
  assign rt.f_adv_avail = f_head_ok && !fa_wr_q;
  assign rt.f_pop_avail = f_next_ok && !fp_wr_q;

  always_comb begin
    for (int unsigned i = 0; i < 4; i++) begin
      plans[i]     = rd_plan(rt, i[1], i[0]);
      plan_fill[i] = plans[i].fill;
      if (plans[i].fill) begin
        plan_addr[i] = plans[i].next ? a_f1 : a_f0;
        plan_re[i]   = plans[i].want && !(plans[i].next ? e_f1 : e_f0);
      end else begin
        plan_addr[i] = plans[i].next ? a_h1 : a_h0;
        plan_re[i]   = plans[i].want && !(plans[i].next ? e_h1 : e_h0);
      end
    end
  end

  assign plan_sel  = {rd_take, f_wr_done};

  // The victim buffer reads unless a line is offered on rd_ret_o and not taken (its data must
  // stay at the RAM output)
  assign vb_rd_gnt = vb_rd_req && !(rd_ret_o.valid && !rd_take);

  always_comb begin
    ram_re    = 1'b0;
    ram_raddr = plan_addr[plan_sel];
    if (vb_rd_gnt) begin
      ram_re    = 1'b1;
      ram_raddr = AddrW'(VbBase + 32'(vb_rd_idx));
    end else if (plan_re[plan_sel]) begin
      ram_re = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_kind_q <= OUT_NONE;
    end else if (ram_re) begin
      out_kind_q <= vb_rd_gnt ? OUT_VICT : (plan_fill[plan_sel] ? OUT_FILL : OUT_HIT);
    end else if (ram_we && ram_waddr == out_addr_q) begin
      // The entry at the output was written again (a new line in a reused entry): the
      // output no longer holds it
      out_kind_q <= OUT_NONE;
    end
  end

  always_ff @(posedge clk) begin
    if (ram_re) out_addr_q <= ram_raddr;
  end

  gib_ram_1r1w #(
      .DEPTH(Depth),
      .WIDTH(RamW)
  ) u_ram (
      .clk     (clk),
      .we      (ram_we),
      .waddr   (ram_waddr),
      .wdata   (ram_wdata),
      .re      (ram_re),
      .raddr   (ram_raddr),
      .rdata   (ram_rdata),
      .retain  (retain),
      .power_en(1'b1)
  );

  assign vb_rd_data = ram_rdata;

  // ---------------------------------------------------------------------------------------
  // Write done: alternating between hit write buffer and fill drain
  // ---------------------------------------------------------------------------------------
  logic wr_hold_q;
  logic wr_src_q;
  logic wr_pri_q;
  logic wr_src;
  logic wr_take;

  always_comb begin
    if (wr_hold_q) wr_src = wr_src_q;
    else if (wq_valid && f_wr_valid) wr_src = wr_pri_q;
    else wr_src = f_wr_valid;
  end

  assign wr_done_o.valid = wr_src ? f_wr_valid : wq_valid;
  assign wr_take         = wr_done_o.valid && wr_done_o.ready;

  always_comb begin
    if (wr_src) begin
      wr_done_o.flit.port = ftgt_q.port;
      wr_done_o.flit.wslot = WSLOT_W'(ftgt_q.slot);
      wr_done_o.flit.resp  = (f_resp_q != RESP_OKAY) ? RESP_SLVERR :
          ftgt_q.excl ? RESP_EXOKAY : RESP_OKAY;
    end else begin
      wr_done_o.flit = wq_out;
    end
  end

  assign wq_pop    = wr_take && !wr_src;
  assign f_wr_done = wr_take && wr_src;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_hold_q <= 1'b0;
      wr_src_q  <= 1'b0;
      wr_pri_q  <= 1'b0;
    end else begin
      if (wr_take) begin
        wr_hold_q <= 1'b0;
        wr_pri_q  <= !wr_src;
      end else if (wr_done_o.valid) begin
        wr_hold_q <= 1'b1;
        wr_src_q  <= wr_src;
      end
    end
  end

  assign busy = hq_valid || wq_valid || (fdp_q != frp_q);

  // Status outputs of common cells that this module does not need
  logic unused_cell_outputs;
  assign unused_cell_outputs = ^{hit_wr_q_in_ready, hit_wr_q_full, hit_wr_q_empty,
      hit_rd_q_in_ready, hit_rd_q_full, hit_rd_q_empty};

endmodule
