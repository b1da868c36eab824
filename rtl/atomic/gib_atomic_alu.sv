// gib_atomic_alu: computation of one AXI5 atomic on its line (atomics and exclusives unit).
//
// Function: the new line of an atomic from the corrected original line and the write data line,
//   by the rules of the atomics chapter: AtomicStore and AtomicLoad (ADD, CLR, EOR, SET, SMAX,
//   SMIN, UMAX, UMIN, little or big endian, 1 to 8 bytes) on the 64-bit word that holds the
//   target, with a segmented adder whose segments are the operand size; AtomicSwap and
//   AtomicCompare (2 to 32 bytes outbound) on the 32-byte half line that holds the container.
//   Big-endian operands are byte-reversed inside each segment before and after the adder. Only
//   the target bytes change; any other atomic type leaves the line unchanged (the unit sends
//   only legal ones).
// Latency: in_valid in cycle t (the atomic's D2) captures the inputs into the line register;
//   A1 (t+1) adds bytes 0-3 of the word, A2 (t+2) bytes 4-7, selects the result and writes the
//   new line into the same line register; out_valid, out_line and out_cmp_fail in t+3 (A3). The
//   line register holds one atomic from t to t+3, so in_valid comes at least three cycles apart
//   (the unit's lock schedule ensures it).
// Handshakes: none (fixed latency, never stalls).
module gib_atomic_alu (
    // Clock and reset
    input  logic                           clk,
    input  logic                           rst_n,
    // Atomic in its D2 cycle: header fields, corrected line, write data line
    input  logic                           in_valid,
    input  logic [gib_pkg::AXI_ATOP_W-1:0] in_atop,
    input  logic [gib_pkg::AXI_SIZE_W-1:0] in_size,
    input  logic [gib_pkg::LINE_OFF_W-1:0] in_first,
    input  logic [ gib_pkg::LINE_BITS-1:0] in_line,
    input  logic [ gib_pkg::LINE_BITS-1:0] in_wdata,
    // New line, three cycles later; out_cmp_fail: an AtomicCompare whose compare failed (the
    // line is unchanged)
    output logic                           out_valid,
    output logic                           out_cmp_fail,
    output logic [ gib_pkg::LINE_BITS-1:0] out_line
);

  import gib_pkg::*;

  localparam int unsigned WordBytes = WORD_BITS / 8;  // 8
  localparam int unsigned HalfBytes = LINE_BYTES / 2;  // 32
  localparam int unsigned HalfBits = LINE_BITS / 2;  // 256
  localparam int unsigned GrpBytes = WordBytes / 2;  // bytes per adder stage
  localparam int unsigned GrpBits = GrpBytes * 8;  // 32
  localparam int unsigned SpW = GrpBytes * 9;  // a stage's bytes with carry spacers, 36

  // ---------------------------------------------------------------------------------------
  // Helpers on one 64-bit word with segments of 2^sz bytes
  // ---------------------------------------------------------------------------------------
  // Byte k of each segment moves to byte k XOR (2^sz - 1): reverses the byte order inside
  // every aligned segment (its own inverse)
  function automatic logic [WORD_BITS-1:0] seg_reverse(logic [WORD_BITS-1:0] w, logic [1:0] seg_sz);
    logic [WORD_BITS-1:0] r;
    logic [          2:0] m;
    m = 3'((4'd1 << seg_sz) - 4'd1);
    for (int unsigned k = 0; k < WordBytes; k++) begin
      logic [2:0] src;
      src       = 3'(k) ^ m;
      r[k*8+:8] = w[{src, 3'd0}+:8];
    end
    return r;
  endfunction

  // Byte k starts a segment
  function automatic logic [WordBytes-1:0] seg_start(logic [1:0] seg_sz);
    logic [WordBytes-1:0] s;
    logic [          2:0] m;
    m = 3'((4'd1 << seg_sz) - 4'd1);
    for (int unsigned k = 0; k < WordBytes; k++) s[k] = (3'(k) & m) == 3'd0;
    return s;
  endfunction

  // Sign bit of every segment (bit 7 of its top byte)
  function automatic logic [WORD_BITS-1:0] seg_sign(logic [1:0] seg_sz);
    logic [WORD_BITS-1:0] f;
    logic [          2:0] m;
    m = 3'((4'd1 << seg_sz) - 4'd1);
    f = '0;
    for (int unsigned k = 0; k < WordBytes; k++) f[k*8+7] = (3'(k) & m) == m;
    return f;
  endfunction

  // Four bytes with one spacer bit before bytes 1 to 3. A spacer pair (1, 0) passes the carry
  // on; a pair (c, c) ends the segment and starts the next with carry-in c. The sum bit of a
  // spacer is the carry out of the byte below it, inverted for a passing pair.
  function automatic logic [SpW-2:0] spaced(logic [GrpBits-1:0] v, logic [GrpBytes-1:0] sp);
    logic [SpW-2:0] r;
    r = '0;
    for (int unsigned k = 0; k < GrpBytes; k++) begin
      r[k*9+:8] = v[k*8+:8];
      if (k != 0) r[k*9-1] = sp[k];
    end
    return r;
  endfunction

  // ---------------------------------------------------------------------------------------
  // A1 register: captured in the atomic's D2 cycle, held for A1 and A2; the line register
  // takes the new line at the end of A2 and is the A3 output
  // ---------------------------------------------------------------------------------------
  logic                  r1_v;
  logic [AXI_ATOP_W-1:0] r1_atop;
  logic [AXI_SIZE_W-1:0] r1_size;
  logic [LINE_OFF_W-1:0] r1_first;
  logic [ LINE_BITS-1:0] r1_line;
  logic [  HalfBits-1:0] r1_opd;  // the write data half line that holds the container

  always_ff @(posedge clk) begin
    if (!rst_n) r1_v <= 1'b0;
    else r1_v <= in_valid;
  end

  logic [LINE_BITS-1:0] new_line;
  logic                 r2_v;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      r1_atop  <= in_atop;
      r1_size  <= in_size;
      r1_first <= in_first;
      r1_opd   <= in_first[LINE_OFF_W-1] ? in_wdata[HalfBits+:HalfBits] : in_wdata[HalfBits-1:0];
    end
  end

  // Capture at D2, new line at the end of A2 (never in one cycle: in_valid is three apart)
  always_ff @(posedge clk) begin
    if (in_valid) r1_line <= in_line;
    else if (r2_v) r1_line <= new_line;
  end

  // ---------------------------------------------------------------------------------------
  // Decode (from the A1 register, used in A1 and A2)
  // ---------------------------------------------------------------------------------------
  atop_op_e       opc;
  logic           is_amo;  // AtomicStore or AtomicLoad: arithmetic or logic on the word
  logic           is_swap;
  logic           is_cmp;
  logic           arith;  // ADD, SMAX, SMIN, UMAX, UMIN: byte order matters
  logic           be;  // big-endian arithmetic
  logic           sub;  // comparison: subtract (a + NOT b + 1)
  logic           sgn;  // signed comparison
  logic     [1:0] sz;  // word path: log2 of the operand size (0 to 3)
  logic     [2:0] inb_log;  // log2 of the inbound (target) size

  assign opc = atop_op_e'(r1_atop[2:0]);
  assign is_amo = (r1_atop[5:4] == ATOP_TYPE_STORE) || (r1_atop[5:4] == ATOP_TYPE_LOAD);
  assign is_swap = (r1_atop == ATOP_SWAP);
  assign is_cmp = (r1_atop == ATOP_COMPARE);
  assign arith   = is_amo && (opc == ATOP_OP_ADD || opc == ATOP_OP_SMAX || opc == ATOP_OP_SMIN ||
                              opc == ATOP_OP_UMAX || opc == ATOP_OP_UMIN);
  assign be = arith && r1_atop[ATOP_ENDIAN_BIT];
  assign sub = arith && (opc != ATOP_OP_ADD);
  assign sgn = is_amo && (opc == ATOP_OP_SMAX || opc == ATOP_OP_SMIN);
  assign sz = r1_size[1:0];
  assign inb_log = (is_cmp && r1_size != '0) ? (r1_size - 3'd1) : r1_size;

  logic [WordBytes-1:0] start;  // segment starts
  logic [WORD_BITS-1:0] flip;  // sign bits inverted for a signed comparison

  assign start = seg_start(sz);
  assign flip  = sgn ? seg_sign(sz) : '0;

  // ---------------------------------------------------------------------------------------
  // A1: word operands, byte order, bytes 0-3 of the segmented add or subtract
  // ---------------------------------------------------------------------------------------
  logic [WORD_BITS-1:0] a_w;  // target word of the line
  logic [WORD_BITS-1:0] b_w;  // target word of the write data
  logic [WORD_BITS-1:0] ar;  // little-endian segments
  logic [WORD_BITS-1:0] br;
  logic [  GrpBits-1:0] xl;  // adder inputs, bytes 0-3
  logic [  GrpBits-1:0] yl;
  logic [ GrpBytes-1:0] spx_l;  // spacer bits before bytes 1-3
  logic [ GrpBytes-1:0] spy_l;
  logic [      SpW-1:0] suml;
  logic [ GrpBytes-1:0] cout_l;  // carry out of bytes 0-3
  logic [  GrpBits-1:0] sum_lo;

  assign a_w = r1_line[{r1_first[5:3], 6'd0}+:WORD_BITS];
  assign b_w = r1_opd[{r1_first[4:3], 6'd0}+:WORD_BITS];
  assign ar  = be ? seg_reverse(a_w, sz) : a_w;
  assign br  = be ? seg_reverse(b_w, sz) : b_w;
  assign xl  = ar[GrpBits-1:0] ^ flip[GrpBits-1:0];
  assign yl  = sub ? ~(br[GrpBits-1:0] ^ flip[GrpBits-1:0]) : br[GrpBits-1:0];

  always_comb begin
    for (int unsigned k = 0; k < GrpBytes; k++) begin
      spx_l[k] = start[k] ? sub : 1'b1;
      spy_l[k] = start[k] ? sub : 1'b0;
    end
  end

  // Byte 0 always starts a segment: its carry-in is the subtract's
  assign suml = {1'b0, spaced(xl, spx_l)} + {1'b0, spaced(yl, spy_l)} + SpW'(sub);

  always_comb begin
    for (int unsigned k = 0; k < GrpBytes; k++) begin
      sum_lo[k*8+:8] = suml[k*9+:8];
      if (k + 1 < GrpBytes) cout_l[k] = suml[k*9+8] ^ !start[k+1];
      else cout_l[k] = suml[SpW-1];
    end
  end

  // A2 register: word operands and the low half of the sum
  logic [WORD_BITS-1:0] r2_ar;
  logic [WORD_BITS-1:0] r2_br;
  logic [  GrpBits-1:0] r2_sum_lo;
  logic [ GrpBytes-1:0] r2_cout_lo;

  always_ff @(posedge clk) begin
    if (!rst_n) r2_v <= 1'b0;
    else r2_v <= r1_v;
  end

  always_ff @(posedge clk) begin
    if (r1_v) begin
      r2_ar      <= ar;
      r2_br      <= br;
      r2_sum_lo  <= sum_lo;
      r2_cout_lo <= cout_l;
    end
  end

  // ---------------------------------------------------------------------------------------
  // A2: bytes 4-7, comparison, selection, byte order back
  // ---------------------------------------------------------------------------------------
  logic [  GrpBits-1:0] xh;
  logic [  GrpBits-1:0] yh;
  logic [ GrpBytes-1:0] spx_h;
  logic [ GrpBytes-1:0] spy_h;
  logic                 cin_h;
  logic [      SpW-1:0] sumh;
  logic [ GrpBytes-1:0] cout_h;
  logic [WORD_BITS-1:0] sum;
  logic [WordBytes-1:0] cout;
  logic [          2:0] top;  // top byte of the target segment
  logic                 ge;  // a >= b (signed for SMAX, SMIN)
  logic [WORD_BITS-1:0] res;
  logic [WORD_BITS-1:0] res_w;  // result in the word's byte order

  assign xh = r2_ar[WORD_BITS-1:GrpBits] ^ flip[WORD_BITS-1:GrpBits];
  assign yh    = sub ? ~(r2_br[WORD_BITS-1:GrpBits] ^ flip[WORD_BITS-1:GrpBits]) :
      r2_br[WORD_BITS-1:GrpBits];
  // Byte 4 starts a segment for operands of at most four bytes
  assign cin_h = start[GrpBytes] ? sub : r2_cout_lo[GrpBytes-1];

  always_comb begin
    for (int unsigned k = 0; k < GrpBytes; k++) begin
      spx_h[k] = start[GrpBytes+k] ? sub : 1'b1;
      spy_h[k] = start[GrpBytes+k] ? sub : 1'b0;
    end
  end

  assign sumh = {1'b0, spaced(xh, spx_h)} + {1'b0, spaced(yh, spy_h)} + SpW'(cin_h);

  always_comb begin
    for (int unsigned k = 0; k < GrpBytes; k++) begin
      sum[GrpBits+k*8+:8] = sumh[k*9+:8];
      if (k + 1 < GrpBytes) cout_h[k] = sumh[k*9+8] ^ !start[GrpBytes+k+1];
      else cout_h[k] = sumh[SpW-1];
    end
    sum[GrpBits-1:0] = r2_sum_lo;
  end

  assign cout = {cout_h, r2_cout_lo};
  assign top  = r1_first[2:0] | 3'((4'd1 << sz) - 4'd1);
  assign ge   = cout[top];

  always_comb begin
    unique case (opc)
      ATOP_OP_ADD:                res = sum;
      ATOP_OP_CLR:                res = r2_ar & ~r2_br;
      ATOP_OP_EOR:                res = r2_ar ^ r2_br;
      ATOP_OP_SET:                res = r2_ar | r2_br;
      ATOP_OP_SMAX, ATOP_OP_UMAX: res = ge ? r2_ar : r2_br;
      ATOP_OP_SMIN, ATOP_OP_UMIN: res = ge ? r2_br : r2_ar;
    endcase
  end

  assign res_w = be ? seg_reverse(res, sz) : res;

  // ---------------------------------------------------------------------------------------
  // A2: compare and swap on the half line (from the A1 register)
  // ---------------------------------------------------------------------------------------
  logic [ HalfBytes-1:0] tmask_h;  // target bytes of the half line
  logic [  HalfBits-1:0] old_h;
  logic [ HalfBytes-1:0] eq;
  logic                  match;
  logic [  HalfBits-1:0] new_h;
  logic [LINE_OFF_W-1:0] inb_m;  // inbound size - 1

  assign inb_m = LINE_OFF_W'((7'd1 << inb_log) - 7'd1);

  always_comb begin
    for (int unsigned k = 0; k < HalfBytes; k++) begin
      tmask_h[k] = ((5'(k) ^ r1_first[4:0]) & ~inb_m[4:0]) == '0;
    end
  end
  assign old_h = r1_first[LINE_OFF_W-1] ? r1_line[HalfBits+:HalfBits] : r1_line[HalfBits-1:0];

  always_comb begin
    for (int unsigned k = 0; k < HalfBytes; k++) eq[k] = old_h[k*8+:8] == r1_opd[k*8+:8];
  end

  assign match = &(eq | ~tmask_h);

  // Compare: the swap value sits at bytes k XOR inbound size of the container
  always_comb begin
    for (int unsigned k = 0; k < HalfBytes; k++) begin
      logic [4:0] src;
      src = 5'(k) ^ 5'(inb_m + 1'b1);
      if (is_swap) new_h[k*8+:8] = r1_opd[k*8+:8];
      else if (match) new_h[k*8+:8] = r1_opd[{src, 3'd0}+:8];
      else new_h[k*8+:8] = old_h[k*8+:8];
    end
  end

  // Placement: the target bytes take the result, every other byte keeps the line's
  always_comb begin
    for (int unsigned b = 0; b < LINE_BYTES; b++) begin
      new_line[b*8+:8] = r1_line[b*8+:8];
      if (tmask_h[b%HalfBytes] && r1_first[LINE_OFF_W-1] == (b >= HalfBytes)) begin
        if (is_amo) new_line[b*8+:8] = res_w[(b%WordBytes)*8+:8];
        else if (is_swap || is_cmp) new_line[b*8+:8] = new_h[(b%HalfBytes)*8+:8];
      end
    end
  end

  // A3: the new line in the line register, and the outcome of a compare
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid    <= 1'b0;
      out_cmp_fail <= 1'b0;
    end else begin
      out_valid    <= r2_v;
      out_cmp_fail <= r2_v && is_cmp && !match;
    end
  end

  assign out_line = r1_line;

endmodule
