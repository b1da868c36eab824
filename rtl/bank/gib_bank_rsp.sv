// gib_bank_rsp: response buffers of one bank, their line RAM and output queues.
//
// Function: one gib_ram_1r1w (the line RAM), written at D2 (one line a pass at most), holds
//   HIT_DEPTH hit read lines, FR_DEPTH fill response lines and the victim lines with their
//   poison bits. Hit read buffer: lines and a header queue (port, slot, a response per 128
//   bits, halves returned; or a victim entry whose line answers a read, SLVERR where poisoned,
//   vs_rd_* when read). Fill response buffer: a descriptor per fill pushed at T4 (head
//   target decoded into registers), its merged line written at D2. Read output queue: four half
//   lines in flops; at most one line a cycle is loaded as the halves its request uses, the half
//   of its first beat first, chosen from registered state only: the hit head or a fill read
//   target read from the RAM one line ahead, or a read hit at D2 with no older hit waiting
//   straight in. Hits and fills alternate by line. rd_ret_o offers the head from registers.
//   Write done output queue (two entries): hit write responses and fill write targets
//   alternate into it. The victim buffer reads the RAM in cycles without a queue load.
// Latency: a read hit pushed in cycle j (queue empty) offers its first half in j+1, a second
//   in j+2; a line read from the RAM in j is offered from j+2; single-half returns leave one a
//   cycle; a fill written in j is read from j+1; a write done queued in j is offered from
//   j+1; a granted victim read in j has its line in j+1.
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
    input logic [1:0] hr_halves,
    input logic hr_first,  // half of the first beat, returned first
    input logic [gib_pkg::LINE_BITS-1:0] hr_data,
    input logic hr_vb,  // answered from victim entry hr_vb_idx's line, not from hr_data
    input logic [gib_pkg::VB_IDX_W-1:0] hr_vb_idx,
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
    // Reads answered from a victim entry: that entry's line is read out of the RAM in this cycle
    output logic vs_rd_en,
    output logic [gib_pkg::VB_IDX_W-1:0] vs_rd_idx,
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

  localparam int unsigned HdrW = PORT_IDX_W + RSLOT_W + 4 * AXI_RESP_W + 3;
  localparam int unsigned HqW = HdrW + 1 + VB_IDX_W;  // hit header: oq_hdr_t, victim entry
  localparam int unsigned HwW = PORT_IDX_W + WSLOT_W + AXI_RESP_W;
  localparam int unsigned HPtrW = $clog2(HIT_DEPTH);
  localparam int unsigned FPtrW = $clog2(FR_DEPTH);
  localparam int unsigned FCntW = $clog2(FR_DEPTH + 1);
  localparam int unsigned OqDepth = 4;  // read output queue, half lines
  localparam int unsigned OqPtrW = 2;
  localparam int unsigned OqCntW = $clog2(OqDepth + 1);
  localparam int unsigned WoDepth = 2;  // write done output queue, entries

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

  // Line loaded into the read output queue in this cycle
  typedef enum logic [1:0] {
    LD_NONE   = 2'd0,
    LD_DIRECT = 2'd1,  // the read hit at D2, straight into the queue
    LD_HIT    = 2'd2,  // the hit head, read from the RAM
    LD_FILL   = 2'd3   // the fill head's read target, read from the RAM
  } load_e;

  // Header of a line for the read output queue (and of a hit read buffer entry)
  typedef struct packed {
    logic [PORT_IDX_W-1:0]      port;
    logic [RSLOT_W-1:0]         slot;
    logic [3:0][AXI_RESP_W-1:0] resp;    // one per 128 bits
    logic [1:0]                 halves;  // halves returned (gib_pkg::rd_ret_halves)
    logic                       first;   // half of the first beat, returned first
  } oq_hdr_t;

  // Header of a half-line entry of the read output queue (one read return transfer)
  typedef struct packed {
    logic [PORT_IDX_W-1:0]                  port;
    logic [RSLOT_W-1:0]                     slot;
    logic                                   half;
    logic                                   last;  // the line's last transfer
    logic [HALF_RESP_N-1:0][AXI_RESP_W-1:0] resp;
  } oq_ent_t;

  // Transfers of a line with the returned halves h
  function automatic logic [1:0] half_count(logic [1:0] h);
    return (h == 2'b11) ? 2'd2 : 2'd1;
  endfunction

  // ---------------------------------------------------------------------------------------
  // Hit read buffer: header queue and RAM entries (hits that did not go straight to the
  // output queue)
  // ---------------------------------------------------------------------------------------
  logic                hq_valid;
  logic                hq_pop;
  logic [     HqW-1:0] hq_out;
  logic [    HdrW-1:0] hq_hdr;  // header of the head
  logic                hq_vb;  // the head is answered from a victim entry's line
  logic [VB_IDX_W-1:0] hq_vb_idx;
  logic [   HPtrW-1:0] hwp_q;  // entry of the next push
  logic [   HPtrW-1:0] hrp_q;  // entry of the head
  logic                hq_push;  // the D2 hit goes into the RAM
  logic                hit_rd_q_in_ready;
  logic                hit_rd_q_full;
  logic                hit_rd_q_empty;

  gib_fifo #(
      .WIDTH       (HqW),
      .DEPTH       (HIT_DEPTH),
      .FALL_THROUGH(0)
  ) u_hit_rd_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hq_push),
      .in_ready (hit_rd_q_in_ready),
      .in_data  ({hr_vb, hr_vb_idx, hr_port, hr_slot, hr_resp, hr_halves, hr_first}),
      .out_valid(hq_valid),
      .out_ready(hq_pop),
      .out_data (hq_out),
      .count    (hr_count),
      .full     (hit_rd_q_full),
      .empty    (hit_rd_q_empty)
  );

  assign {hq_vb, hq_vb_idx, hq_hdr} = hq_out;

  // An entry answered from a victim entry's line keeps its hit line unused (the pointers move
  // with the header queue), so room is counted as for a read hit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hwp_q <= '0;
      hrp_q <= '0;
    end else begin
      if (hq_push) hwp_q <= hwp_q + HPtrW'(1'b1);
      if (hq_pop) hrp_q <= hrp_q + HPtrW'(1'b1);
    end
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
  logic      [      FPtrW:0]                frp_q;  // head pointer
  logic      [TGT_CNT_W-1:0]                k_q;  // target being answered
  logic      [TGT_CNT_W-1:0]                k_adv;  // the target after it
  logic      [TGT_CNT_W-1:0]                k_adv2;
  logic      [    FPtrW-1:0]                f_head;
  logic      [    FPtrW-1:0]                f_next;
  // Head decode registers
  mshr_tgt_t                                ftgt_q;  // target k_q of the head fill
  logic                                     f_last_q;  // k_q is the head fill's last target
  axi_resp_e                                f_resp_q;  // the head fill's memory response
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
  axi_resp_e                                f_rd_resp;
  logic                                     f_head_ok;  // head line written
  logic                                     f_rd_avail;  // head target is a read
  logic                                     f_wr_valid;
  logic                                     f_rd_done;  // read target loaded into the queue
  logic                                     f_wr_done;  // write target queued on wr_done_o
  logic                                     f_adv;  // the head target is answered
  logic                                     f_pop;
  logic      [      FPtrW:0]                f_used;

  assign f_head    = frp_q[FPtrW-1:0];
  assign f_next    = f_head + FPtrW'(1'b1);
  assign k_adv     = k_q + TGT_CNT_W'(1'b1);
  assign k_adv2    = k_q + TGT_CNT_W'(2'd2);
  assign f_head_ok = (frp_q != flp_q);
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

  // The head decode is registered, loaded every cycle from the descriptors at the head
  // pointers of the next cycle; the answer of this cycle only selects among the candidates. A
  // descriptor is written at fdp_q, never at an entry between frp_q and flp_q (fr_free
  // reserves its entry), so the decode equals the descriptors' whenever f_head_ok.
  assign c_stay = fr_tgt[f_head][k_q];
  assign c_adv  = fr_tgt[f_head][k_adv];
  assign c_pop  = fr_tgt[f_next][0];
  assign l_stay = k_adv == fr_ntgt_q[f_head];
  assign l_adv  = k_adv2 == fr_ntgt_q[f_head];
  assign l_pop  = fr_ntgt_q[f_next] == TGT_CNT_W'(1'b1);
  assign r_stay = fr_resp_q[f_head];
  assign r_pop  = fr_resp_q[f_next];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ftgt_q   <= '0;
      f_last_q <= 1'b0;
      f_resp_q <= RESP_OKAY;
    end else if (f_pop) begin
      ftgt_q   <= c_pop;
      f_last_q <= l_pop;
      f_resp_q <= r_pop;
    end else if (f_adv) begin
      ftgt_q   <= c_adv;
      f_last_q <= l_adv;
      f_resp_q <= r_stay;
    end else begin
      ftgt_q   <= c_stay;
      f_last_q <= l_stay;
      f_resp_q <= r_stay;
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
      fdp_q <= '0;
      flp_q <= '0;
      frp_q <= '0;
      k_q   <= '0;
    end else begin
      if (fd_push) fdp_q <= fdp_q + (FPtrW + 1)'(1'b1);
      if (fl_wr) flp_q <= flp_q + (FPtrW + 1)'(1'b1);
      if (f_pop) begin
        frp_q <= frp_q + (FPtrW + 1)'(1'b1);
        k_q   <= '0;
      end else if (f_adv) begin
        k_q <= k_adv;
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Read output queue: load choice
  // ---------------------------------------------------------------------------------------
  // Timing: the choice depends on registers and on this cycle's D2 push only, never on
  // rd_ret_o.ready, so no path runs from the response crossbar into the RAM's read address.
  // The queue holds half lines (OqDepth of them); a line loads the halves its request uses
  // (one or two). Room counts the halves held and the halves of the line read in the last
  // cycle (landing in this one), not this cycle's pop: with at most OqDepth - 2 counted, a
  // line of two halves always fits when it lands, and one half leaves a cycle without a gap
  // (single-half lines stream at one a cycle, whole lines at one every two cycles). A D2 hit
  // goes straight into the queue only when no older hit waits in the RAM and no read lands in
  // this cycle (one queue write a cycle); otherwise it is pushed into the RAM.
  logic  [OqCntW-1:0] oq_cnt_q;  // halves held
  logic  [       1:0] fly_n_q;  // halves of the line read from the RAM in the last cycle
  logic               ld_fly_q;  // a line read from the RAM in the last cycle lands now
  logic               ld_room;
  logic               vb_first;  // the victim buffer's read takes the RAM in this cycle
  logic               ld_pri_q;  // source preferred when both wait: 0 hits, 1 fill
  logic               h_want;  // a hit line waits (RAM head or D2)
  logic               d_ok;  // the D2 hit may go straight into the queue
  logic               ld_fill;  // the fill buffer's line is chosen
  load_e              ld;

  // The victim buffer's writeback read goes first in a cycle after a queue line was read from
  // the RAM: single-half lines may be read from the RAM every cycle, so without this a stream
  // of them would keep the writeback from the RAM (fills never wait for it, misses would).
  assign vb_first = vb_rd_req && ld_fly_q;
  assign ld_room  = ((32'(oq_cnt_q) + 32'(fly_n_q)) <= OqDepth - 2) && !vb_first;
  // A read answered from a victim entry has no line at D2: its line is read from the RAM
  assign d_ok     = hr_push && !hr_vb && !hq_valid && !ld_fly_q;
  assign h_want   = hq_valid || d_ok;

  always_comb begin
    ld_fill = 1'b0;
    if (h_want && f_rd_avail) ld_fill = ld_pri_q;
    else ld_fill = f_rd_avail;
    ld = LD_NONE;
    if (ld_room) begin
      if (ld_fill) ld = LD_FILL;
      else if (hq_valid) ld = LD_HIT;
      else if (d_ok) ld = LD_DIRECT;
    end
  end

  assign hq_pop    = (ld == LD_HIT);
  assign vs_rd_en  = (ld == LD_HIT) && hq_vb;
  assign vs_rd_idx = hq_vb_idx;
  assign hq_push   = hr_push && (ld != LD_DIRECT);
  assign f_rd_done = (ld == LD_FILL);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ld_pri_q <= 1'b0;
    end else if (ld != LD_NONE) begin
      ld_pri_q <= (ld != LD_FILL);
    end
  end

  // ---------------------------------------------------------------------------------------
  // Line RAM: one write (D2) and one read a cycle
  // ---------------------------------------------------------------------------------------
  logic             ram_we;
  logic [AddrW-1:0] ram_waddr;
  logic [ RamW-1:0] ram_wdata;
  logic             ram_re;
  logic [AddrW-1:0] ram_raddr;
  logic [ RamW-1:0] ram_rdata;
  logic             ld_ram;  // a queue line is read from the RAM in this cycle

  // A pass pushes at most one line at D2 (a read hit, a fill with targets or a dirty victim);
  // a read answered from a victim entry writes none
  always_comb begin
    ram_we    = (hq_push && !hr_vb) || fl_wr || vd_en;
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

  // Timing: the RAM's read pins depend on registers only, not on this cycle's D2 push (late,
  // behind the SECDED correction): while a queue line may be read (room, and a hit or fill
  // line waiting in the RAM) the read port is the queue's, at the address of the line the
  // choice above takes unless a D2 hit goes straight into the queue instead; that read is
  // then made and not used. The victim buffer reads in the other cycles, and goes first in a
  // cycle after a queue read (vb_first), so neither starves.
  logic ram_cand;  // the read port is the queue's in this cycle
  logic rd_fill;  // its address is the fill head's line

  assign ram_cand  = ld_room && (hq_valid || f_rd_avail);
  assign rd_fill   = f_rd_avail && (!hq_valid || ld_pri_q);
  assign ld_ram    = (ld == LD_HIT) || (ld == LD_FILL);
  assign vb_rd_gnt = vb_rd_req && !ram_cand;
  assign ram_re    = ram_cand || vb_rd_gnt;

  always_comb begin
    ram_raddr = AddrW'(VbBase + 32'(vb_rd_idx));
    if (ram_cand) begin
      if (rd_fill) ram_raddr = AddrW'(FrBase + 32'(f_head));
      else if (hq_vb) ram_raddr = AddrW'(VbBase + 32'(hq_vb_idx));
      else ram_raddr = AddrW'(hrp_q);
    end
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
  // Read output queue: entries, load landing, offer on rd_ret_o
  // ---------------------------------------------------------------------------------------
  oq_hdr_t                                fly_hdr_q;  // header of the line read last cycle
  logic                                   fly_vb_q;  // that line is a victim entry's
  oq_hdr_t                                ld_hdr;  // header chosen in this cycle
  oq_ent_t [  OqDepth-1:0]                oq_ent_q;  // half-line entries: header
  logic    [  OqDepth-1:0][HALF_BITS-1:0] oq_data_q;  // half-line entries: data
  logic    [   OqPtrW-1:0]                oq_wp_q;
  logic    [   OqPtrW-1:0]                oq_rp_q;
  logic                                   oq_wr;  // a line lands in the queue in this cycle
  oq_hdr_t                                oq_wr_hdr;
  logic    [LINE_BITS-1:0]                oq_wr_data;
  logic    [          1:0]                oq_wr_n;  // halves it brings (one or two)
  oq_ent_t                                w0_ent;  // its first half entry
  oq_ent_t                                w1_ent;  // its second (the other half of a whole line)
  logic                                   w0_h;  // half index of the first entry
  logic                                   w1_h;  // half index of the second entry
  logic                                   rd_take;
  // Head register: valid and header of the head entry, kept apart from the entries so that
  // rd_ret_o's valid and port (the crossbar's requests) come straight from flops of low
  // fan-out, not through the read pointer's select of the entries
  logic                                   hd_valid_q;
  oq_ent_t                                hd_q;
  logic    [   OqCntW-1:0]                oq_cnt_d;

  always_comb begin
    ld_hdr = '0;
    if (ld == LD_FILL) begin
      ld_hdr.port   = ftgt_q.port;
      ld_hdr.slot   = ftgt_q.slot;
      ld_hdr.halves = ftgt_q.halves;
      ld_hdr.first  = ftgt_q.first;
      for (int unsigned k = 0; k < 4; k++) ld_hdr.resp[k] = f_rd_resp;
    end else if (ld == LD_HIT) begin
      ld_hdr = oq_hdr_t'(hq_hdr);
    end else begin
      ld_hdr.port   = hr_port;
      ld_hdr.slot   = hr_slot;
      ld_hdr.resp   = hr_resp;
      ld_hdr.halves = hr_halves;
      ld_hdr.first  = hr_first;
    end
  end

  always_ff @(posedge clk) begin
    if (ld_ram) fly_hdr_q <= ld_hdr;
  end

  // A line read in the last cycle lands from the RAM output; else a D2 hit lands directly. A
  // victim entry's line lands with its poison bits: SLVERR on each 128-bit granule that holds
  // a poisoned word (the victim is written back with them), as for a dirty line's uncorrectable
  // word; the other granules keep the response given at D2 (OKAY, or EXOKAY)
  assign oq_wr = ld_fly_q || (ld == LD_DIRECT);
  always_comb begin
    oq_wr_hdr = ld_fly_q ? fly_hdr_q : ld_hdr;
    if (ld_fly_q && fly_vb_q) begin
      for (int unsigned g = 0; g < 4; g++) begin
        if (|ram_rdata[LINE_BITS+2*g+:2]) oq_wr_hdr.resp[g] = AXI_RESP_W'(RESP_SLVERR);
      end
    end
  end
  assign oq_wr_data = ld_fly_q ? ram_rdata[LINE_BITS-1:0] : hr_data;
  assign oq_wr_n    = oq_wr ? half_count(oq_wr_hdr.halves) : 2'd0;

  // The landing line as one or two half entries: the half that holds the request's first beat
  // first (a burst that wraps inside the line may start in half 1), so the port's first beat
  // is never a cycle behind the line; the other half follows as the line's last transfer
  always_comb begin
    w0_h           = !oq_wr_hdr.halves[0] || (oq_wr_hdr.halves[1] && oq_wr_hdr.first);
    w1_h           = !w0_h;
    w0_ent.port    = oq_wr_hdr.port;
    w0_ent.slot    = oq_wr_hdr.slot;
    w0_ent.half    = w0_h;
    w0_ent.last    = (oq_wr_n == 2'd1);
    w0_ent.resp[0] = w0_h ? oq_wr_hdr.resp[2] : oq_wr_hdr.resp[0];
    w0_ent.resp[1] = w0_h ? oq_wr_hdr.resp[3] : oq_wr_hdr.resp[1];
    w1_ent.port    = oq_wr_hdr.port;
    w1_ent.slot    = oq_wr_hdr.slot;
    w1_ent.half    = w1_h;
    w1_ent.last    = 1'b1;
    w1_ent.resp[0] = w1_h ? oq_wr_hdr.resp[2] : oq_wr_hdr.resp[0];
    w1_ent.resp[1] = w1_h ? oq_wr_hdr.resp[3] : oq_wr_hdr.resp[1];
  end

  always_ff @(posedge clk) begin
    if (oq_wr) begin
      oq_ent_q[oq_wp_q]  <= w0_ent;
      oq_data_q[oq_wp_q] <= oq_wr_data[32'(w0_h)*HALF_BITS+:HALF_BITS];
      if (oq_wr_n == 2'd2) begin
        oq_ent_q[oq_wp_q+1'b1]  <= w1_ent;
        oq_data_q[oq_wp_q+1'b1] <= oq_wr_data[32'(w1_h)*HALF_BITS+:HALF_BITS];
      end
    end
  end

  assign rd_ret_o.valid = hd_valid_q;
  assign rd_take        = rd_ret_o.valid && rd_ret_o.ready;
  assign oq_cnt_d       = oq_cnt_q + OqCntW'(oq_wr_n) - OqCntW'(rd_take);

  always_comb begin
    rd_ret_o.flit       = '0;
    rd_ret_o.flit.port  = hd_q.port;
    rd_ret_o.flit.rslot = hd_q.slot;
    rd_ret_o.flit.half  = hd_q.half;
    rd_ret_o.flit.last  = hd_q.last;
    rd_ret_o.flit.resp  = hd_q.resp;
    rd_ret_o.flit.data  = oq_data_q[oq_rp_q];
  end

  // The next head: after a pop, the entry behind the head (two or more held) or the first
  // half landing now (one held); into an empty queue, the first half landing now
  always_ff @(posedge clk) begin
    if (rd_take) begin
      if (oq_cnt_q >= OqCntW'(2'd2)) hd_q <= oq_ent_q[oq_rp_q+1'b1];
      else if (oq_wr) hd_q <= w0_ent;
    end else if (oq_cnt_q == '0 && oq_wr) begin
      hd_q <= w0_ent;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      oq_cnt_q   <= '0;
      hd_valid_q <= 1'b0;
      oq_wp_q    <= '0;
      oq_rp_q    <= '0;
      ld_fly_q   <= 1'b0;
      fly_vb_q   <= 1'b0;
      fly_n_q    <= '0;
    end else begin
      ld_fly_q   <= ld_ram;
      fly_vb_q   <= vs_rd_en;
      fly_n_q    <= ld_ram ? half_count(ld_hdr.halves) : 2'd0;
      oq_cnt_q   <= oq_cnt_d;
      hd_valid_q <= (oq_cnt_d != '0);
      oq_wp_q    <= oq_wp_q + oq_wr_n;
      if (rd_take) oq_rp_q <= oq_rp_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Write done: hit write buffer and fill write targets alternate into the output queue
  // ---------------------------------------------------------------------------------------
  logic                             wr_pri_q;  // source preferred when both wait: 0 hits, 1 fill
  logic                             wr_fill;
  logic                             wo_push;
  wr_done_t                         wo_in;
  logic                             wo_in_ready;
  logic     [$clog2(WoDepth+1)-1:0] wo_count;
  logic                             wo_full;
  logic                             wo_empty;

  always_comb begin
    if (wq_valid && f_wr_valid) wr_fill = wr_pri_q;
    else wr_fill = f_wr_valid;
  end

  // Room from the queue's registered count: a push never depends on wr_done_o.ready
  assign wo_push   = !wo_full && (wq_valid || f_wr_valid);
  assign wq_pop    = wo_push && !wr_fill;
  assign f_wr_done = wo_push && wr_fill;

  always_comb begin
    if (wr_fill) begin
      wo_in.port  = ftgt_q.port;
      wo_in.wslot = WSLOT_W'(ftgt_q.slot);
      wo_in.resp  = (f_resp_q != RESP_OKAY) ? RESP_SLVERR : ftgt_q.excl ? RESP_EXOKAY : RESP_OKAY;
    end else begin
      wo_in = wq_out;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wr_pri_q <= 1'b0;
    end else if (wo_push) begin
      wr_pri_q <= !wr_fill;
    end
  end

  gib_fifo #(
      .WIDTH       ($bits(wr_done_t)),
      .DEPTH       (WoDepth),
      .FALL_THROUGH(0)
  ) u_wr_out_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wo_push),
      .in_ready (wo_in_ready),
      .in_data  (wo_in),
      .out_valid(wr_done_o.valid),
      .out_ready(wr_done_o.ready),
      .out_data (wr_done_o.flit),
      .count    (wo_count),
      .full     (wo_full),
      .empty    (wo_empty)
  );

  assign busy = hq_valid || wq_valid || (fdp_q != frp_q) || (oq_cnt_q != '0) || ld_fly_q ||
      !wo_empty;

  // Status outputs of common cells that this module does not need
  logic unused_cell_outputs;
  assign unused_cell_outputs = ^{hit_wr_q_in_ready, hit_wr_q_full, hit_wr_q_empty,
      hit_rd_q_in_ready, hit_rd_q_full, hit_rd_q_empty, wo_in_ready, wo_count};

endmodule
