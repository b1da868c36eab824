// gib_bank_post: stages D1 and D2 of one bank, after the tag pipeline.
//
// Function: D1 waits for the data RAM output and syndrome (in gib_data_array). D2 takes the
//   corrected line: read hits push their response (SLVERR on each 128-bit granule holding an
//   uncorrectable word); write hits (SLVERR for a partial write into an uncorrectable word),
//   full-line writes, exclusive writes and atomics push their write response; dirty victims go
//   to the victim buffer with their poison bits; the D3 data write is staged (merged by strobe
//   for a partial write or a scrub). One ECC event per line: the first uncorrectable word, else
//   the first corrected word (not again for the scrub). A read hit with a correctable word, or
//   an uncorrectable word in a dirty line, leaves a scrub (rewrite) in the scrub queue; an
//   uncorrectable word in a clean line leaves a refetch there instead of a response (the read
//   re-enters, invalidates the way and misses). Each read hit in flight has a scrub queue
//   entry reserved at T3 (SC_DEPTH entries), so neither is ever skipped.
// Latency: T4 in cycle k, D1 in k+1, D2 in k+2 (responses registered in the buffers at k+2).
// Handshakes: none; response buffer room was reserved at T3.
module gib_bank_post #(
    parameter string         CONFIG     = "datacenter_nvme",
    parameter gib_pkg::cfg_t CFG        = gib_pkg::cfg_by_name(CONFIG),
    parameter int unsigned   BANK_INDEX = 0,
    parameter int unsigned   SC_DEPTH   = 4
) (
    // Clock and reset
    input logic clk,
    input logic rst_n,
    // From T4
    input gib_bank_pkg::op_t d1_op,
    // Data array: corrected read line (D2) and write staging
    input logic [gib_pkg::LINE_BITS-1:0] da_data,
    input logic [gib_pkg::WORDS_PER_LINE-1:0] da_single,
    input logic [gib_pkg::WORDS_PER_LINE-1:0] da_double,
    input logic [gib_pkg::WORDS_PER_LINE-1:0][gib_pkg::ECC_CHECK_W-1:0] da_syndrome,
    output logic st_en,
    output logic [CFG.num_ways-1:0] st_way_oh,
    output logic [gib_pkg::cfg_set_w(CFG)-1:0] st_set,
    output logic st_merge,
    output logic [gib_pkg::LINE_BITS-1:0] st_data,
    output logic [gib_pkg::LINE_BYTES-1:0] st_strb,
    // Hazard and credit view of D1 and D2 for T3
    output logic [1:0] post_sset,
    output logic [1:0][gib_pkg::SET_IDX_W-1:0] post_set,
    output logic [1:0] post_hr,
    output logic [1:0] post_hw,
    // Hit response buffers
    output logic hr_push,
    output logic [gib_pkg::PORT_IDX_W-1:0] hr_port,
    output logic [gib_pkg::RSLOT_W-1:0] hr_slot,
    output logic [3:0][gib_pkg::AXI_RESP_W-1:0] hr_resp,
    output logic [gib_pkg::LINE_BITS-1:0] hr_data,
    output logic hw_push,
    output logic [gib_pkg::PORT_IDX_W-1:0] hw_port,
    output logic [gib_pkg::WSLOT_W-1:0] hw_slot,
    output gib_pkg::axi_resp_e hw_resp,
    // Victim buffer data
    output logic vd_en,
    output logic [gib_pkg::VB_IDX_W-1:0] vd_idx,
    output logic [gib_pkg::LINE_BITS-1:0] vd_data,
    output logic [gib_pkg::WORDS_PER_LINE-1:0] vd_poison,
    // Scrub queue (to T1)
    output logic sc_valid,
    output gib_bank_pkg::scrub_e sc_kind,
    output gib_pkg::line_req_t sc_req,
    output logic [gib_pkg::MAX_WAYS-1:0] sc_way_oh,
    input logic sc_pop,
    output logic [$clog2(SC_DEPTH+1)-1:0] sc_count,
    // ECC error event
    output logic err_valid,
    output gib_pkg::err_event_t err,
    // Status: a read sent back as a refetch at D2 (its T4 hit pulse is withdrawn)
    output logic refetch_d2,
    output logic busy
);

  import gib_pkg::*;
  import gib_bank_pkg::*;

  localparam int unsigned Ways = CFG.num_ways;
  localparam int unsigned SetW = cfg_set_w(CFG);

  if (!cfg_check(CFG)) begin : g_cfg_check
    $error("gib_bank_post: illegal configuration");
  end

  op_t  d1_p;
  op_t  d2_p;
  logic d1_v;
  logic d2_v;
  op_t  d1;
  op_t  d2;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      d1_v <= 1'b0;
      d2_v <= 1'b0;
    end else begin
      d1_v <= d1_op.valid;
      d2_v <= d1.valid;
    end
  end

  always_ff @(posedge clk) begin
    d1_p <= d1_op;
    d2_p <= d1;
  end

  always_comb begin
    d1       = d1_p;
    d1.valid = d1_v;
    d2       = d2_p;
    d2.valid = d2_v;
  end

  assign post_sset = {d2.valid && d2.sset, d1.valid && d1.sset};
  assign post_set  = {d2.set, d1.set};
  assign post_hr   = {d2.valid && d2.hr, d1.valid && d1.hr};
  assign post_hw   = {d2.valid && d2.hw, d1.valid && d1.hw};

  // ---------------------------------------------------------------------------------------
  // D2: ECC outcome of a data read
  // ---------------------------------------------------------------------------------------
  logic rd2;
  logic any_single;
  logic any_double;
  logic all_poisoned;  // every uncorrectable word already poisoned
  logic [WORDS_PER_LINE-1:0] poisoned;
  logic [2:0] dbl_word;
  logic [2:0] sgl_word;
  logic [3:0][AXI_RESP_W-1:0] rd_resp;
  logic is_atomic2;
  logic wr_poison;
  logic refetch;
  logic rewrite;

  assign rd2        = d2.valid && d2.rd;
  assign any_single = rd2 && (|da_single);
  assign any_double = rd2 && (|da_double);

  always_comb begin
    for (int unsigned i = 0; i < WORDS_PER_LINE; i++) begin
      poisoned[i] = da_double[i] && (da_syndrome[i] == ECC_POISON_MASK);
    end
    all_poisoned = ((da_double & ~poisoned) == '0);
    dbl_word     = '0;
    sgl_word     = '0;
    // Lowest word wins
    for (int unsigned k = 0; k < WORDS_PER_LINE; k++) begin
      if (da_double[WORDS_PER_LINE-1-k]) dbl_word = 3'(WORDS_PER_LINE - 1 - k);
      if (da_single[WORDS_PER_LINE-1-k]) sgl_word = 3'(WORDS_PER_LINE - 1 - k);
    end
    for (int unsigned g = 0; g < 4; g++) begin
      rd_resp[g] = (rd2 && (da_double[2*g] || da_double[2*g+1])) ? RESP_SLVERR : RESP_OKAY;
    end
  end

  assign is_atomic2 = (d2.req.op == OP_ATOMIC);

  // A partial write with bytes in an uncorrectable word: SLVERR, nothing written into the word
  always_comb begin
    wr_poison = 1'b0;
    for (int unsigned i = 0; i < WORDS_PER_LINE; i++) begin
      if (da_double[i] && (|d2.req.strb[i*8+:8]) && !(&d2.req.strb[i*8+:8])) wr_poison = 1'b1;
    end
    wr_poison = wr_poison && rd2 && d2.act == ACT_HIT_WRITE;
  end
  // A clean line with an uncorrectable word is re-read from memory instead of answered
  assign refetch = d2.valid && d2.act == ACT_HIT_READ && any_double && !d2.dirty &&
      d2.src == SRC_NEW;
  assign rewrite = d2.valid && d2.act == ACT_HIT_READ && !refetch &&
      (any_single || (any_double && d2.dirty && !all_poisoned));

  always_comb begin
    err_valid     = 1'b0;
    err           = '0;
    err.bank      = BANK_IDX_W'(BANK_INDEX);
    err.line_addr = d2.req.line_addr;
    for (int unsigned w = 0; w < Ways; w++) begin
      if (d2.way_oh[w]) err.way = WAY_IDX_W'(w);
    end
    // A scrub re-reads a line whose error its read hit has already logged
    if (d2.act == ACT_SCRUB) begin
      err_valid = 1'b0;
    end else if (any_double) begin
      err_valid    = 1'b1;
      err.kind     = d2.vb_wr ? ERR_ECC_UNCORR_VICT : ERR_ECC_UNCORR;
      err.word     = dbl_word;
      err.syndrome = da_syndrome[dbl_word];
    end else if (any_single) begin
      err_valid    = 1'b1;
      err.kind     = ERR_ECC_CORRECTED;
      err.word     = sgl_word;
      err.syndrome = da_syndrome[sgl_word];
    end
  end

  // ---------------------------------------------------------------------------------------
  // D2: responses, victim data, write staging
  // ---------------------------------------------------------------------------------------
  always_comb begin
    hr_push = d2.valid && d2.hr && !refetch;
    hr_port = d2.req.port;
    hr_slot = d2.req.rslot;
    hr_resp = rd_resp;
    hr_data = da_data;
    if (d2.act == ACT_RESP) begin
      for (int unsigned g = 0; g < 4; g++) hr_resp[g] = RESP_SLVERR;
      hr_data = '0;
    end
    hw_push = d2.valid && d2.hw;
    hw_port = d2.req.port;
    hw_slot = d2.req.wslot;
    hw_resp = ((d2.act == ACT_RESP && is_atomic2) || wr_poison) ? RESP_SLVERR : RESP_OKAY;
  end

  assign vd_en     = d2.valid && d2.vb_wr;
  assign vd_idx    = d2.vb_idx;
  assign vd_data   = da_data;
  assign vd_poison = da_double;

  assign st_en     = d2.valid && d2.st;
  assign st_way_oh = d2.way_oh[Ways-1:0];
  assign st_set    = SetW'(d2.set);
  assign st_merge  = (d2.act == ACT_HIT_WRITE && !d2.req.full_line) || d2.act == ACT_SCRUB;
  assign st_data   = d2.req.data;
  assign st_strb   = (d2.act == ACT_SCRUB) ? '0 : d2.req.strb;

  // ---------------------------------------------------------------------------------------
  // Scrub queue: rewrites and refetches, in order, with room reserved at T3
  // ---------------------------------------------------------------------------------------
  typedef logic [MAX_WAYS-1:0] way_mask_t;
  localparam int unsigned ScW = $bits(scrub_e) + $bits(line_req_t) + $bits(way_mask_t);

  logic                sc_push;
  scrub_e              sc_in_kind;
  line_req_t           sc_in_req;
  logic      [ScW-1:0] sc_out;
  logic                sc_in_ready;
  logic                sc_full;
  logic                sc_empty;

  assign sc_push = refetch || rewrite;

  // A refetch re-enters as the original read; a rewrite as a read of the line with no bytes
  always_comb begin
    sc_in_kind     = refetch ? SCRUB_REFETCH : SCRUB_REWRITE;
    sc_in_req      = d2.req;
    sc_in_req.data = '0;
    if (!refetch) begin
      sc_in_req.op   = OP_READ;
      sc_in_req.strb = '0;
    end
  end

  gib_fifo #(
      .WIDTH       (ScW),
      .DEPTH       (SC_DEPTH),
      .FALL_THROUGH(0)
  ) u_sc_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (sc_push),
      .in_ready (sc_in_ready),
      .in_data  ({sc_in_kind, sc_in_req, d2.way_oh}),
      .out_valid(sc_valid),
      .out_ready(sc_pop),
      .out_data (sc_out),
      .count    (sc_count),
      .full     (sc_full),
      .empty    (sc_empty)
  );

  assign {sc_kind, sc_req, sc_way_oh} = sc_out;

  assign refetch_d2                   = refetch;
  assign busy                         = d1.valid || d2.valid || sc_valid;

  // Stage fields used only before D1
  logic unused;
  assign unused = ^{d2};

  // Status outputs of common cells that this module does not need (room is reserved at T3;
  // the post checker asserts that a push always finds it)
  logic unused_cell_outputs;
  assign unused_cell_outputs = ^{sc_in_ready, sc_full, sc_empty};

endmodule
