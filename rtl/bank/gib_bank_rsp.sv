// gib_bank_rsp: response buffers of one bank in front of rd_ret_o and wr_done_o.
//
// Function: hit read buffer (HIT_DEPTH lines with port, slot, per-128-bit responses) and hit
//   write buffer (HIT_DEPTH write responses), both filled at D2 with room reserved at T3; fill
//   response buffer: one descriptor per fill with targets (data slot, target list, memory
//   response), 2 x mshrs_per_bank deep, one per data slot, so a fill never waits for room and
//   an MSHR is released at its fill. The fill drain reads the slot's merged line into a
//   register and answers the targets in order (reads on rd_ret_o, writes on wr_done_o), then
//   frees the slot.
//   rd_ret_o alternates whole lines (half 0 then half 1) between the hit buffer and the fill
//   drain; wr_done_o alternates between the hit write buffer and the fill drain. A source
//   offered and not taken stays selected until taken.
// Latency: a hit pushed in cycle j is offered (half 0) in j+1, half 1 in j+2 at the earliest.
// Handshakes: rd_ret_o, wr_done_o valid/ready; dr_req/dr_gnt with data the cycle after gnt.
module gib_bank_rsp #(
    parameter string         CONFIG    = "datacenter_nvme",
    parameter gib_pkg::cfg_t CFG       = gib_pkg::cfg_by_name(CONFIG),
    parameter int unsigned   HIT_DEPTH = 4
) (
    // Clock and reset
    input  logic                                                                  clk,
    input  logic                                                                  rst_n,
    // Hit read buffer (D2)
    input  logic                                                                  hr_push,
    input  logic               [gib_pkg::PORT_IDX_W-1:0]                          hr_port,
    input  logic               [   gib_pkg::RSLOT_W-1:0]                          hr_slot,
    input  logic               [                    3:0][gib_pkg::AXI_RESP_W-1:0] hr_resp,
    input  logic               [ gib_pkg::LINE_BITS-1:0]                          hr_data,
    output logic               [$clog2(HIT_DEPTH+1)-1:0]                          hr_count,
    // Hit write buffer (D2)
    input  logic                                                                  hw_push,
    input  logic               [gib_pkg::PORT_IDX_W-1:0]                          hw_port,
    input  logic               [   gib_pkg::WSLOT_W-1:0]                          hw_slot,
    input  gib_pkg::axi_resp_e                                                    hw_resp,
    output logic               [$clog2(HIT_DEPTH+1)-1:0]                          hw_count,
    // Fill response descriptors (fill T4)
    input  logic                                                                  fd_push,
    input  logic               [                    5:0]                          fd_slot,
    input  logic               [                    2:0]                          fd_ntgt,
    input  logic               [                    4:0][                    9:0] fd_tgts,
    input  gib_pkg::axi_resp_e                                                    fd_resp,
    // Data slot read and free
    output logic                                                                  dr_req,
    output logic               [                    5:0]                          dr_slot,
    input  logic                                                                  dr_gnt,
    input  logic               [ gib_pkg::LINE_BITS-1:0]                          dr_data,
    output logic                                                                  sl_free_en,
    output logic               [                    5:0]                          sl_free_idx,
    // Outputs
           gib_rd_ret_if.src                                                      rd_ret_o,
           gib_wr_done_if.src                                                     wr_done_o,
    // Status
    output logic                                                                  busy
);

  import gib_pkg::*;

  localparam int unsigned NSlot = 2 * CFG.mshrs_per_bank;
  localparam int unsigned HrW = PORT_IDX_W + RSLOT_W + 4 * AXI_RESP_W + LINE_BITS;
  localparam int unsigned HwW = PORT_IDX_W + WSLOT_W + AXI_RESP_W;
  localparam int unsigned FdW = 6 + 3 + 50 + AXI_RESP_W;

  if (!cfg_check(CFG)) begin : g_cfg_check
    $error("gib_bank_rsp: illegal configuration");
  end

  // ---------------------------------------------------------------------------------------
  // Buffers
  // ---------------------------------------------------------------------------------------
  logic                                       hq_valid;
  logic                                       hq_pop;
  logic      [       HrW-1:0]                 hq_out;
  logic      [PORT_IDX_W-1:0]                 hq_port;
  logic      [   RSLOT_W-1:0]                 hq_slot;
  logic      [           3:0][AXI_RESP_W-1:0] hq_resp;
  logic      [ LINE_BITS-1:0]                 hq_data;
  logic                                       wq_valid;
  logic                                       wq_pop;
  logic      [       HwW-1:0]                 wq_out;
  logic                                       fq_valid;
  logic                                       fq_pop;
  logic      [       FdW-1:0]                 fq_out;
  logic      [           5:0]                 fq_slot;
  logic      [           2:0]                 fq_ntgt;
  logic      [           4:0][           9:0] fq_tgts;
  axi_resp_e                                  fq_resp;

  logic                                       hit_rd_q_in_ready;
  logic                                       hit_rd_q_full;
  logic                                       hit_rd_q_empty;
  gib_fifo #(
      .WIDTH       (HrW),
      .DEPTH       (HIT_DEPTH),
      .FALL_THROUGH(0)
  ) u_hit_rd_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (hr_push),
      .in_ready (hit_rd_q_in_ready),
      .in_data  ({hr_port, hr_slot, hr_resp, hr_data}),
      .out_valid(hq_valid),
      .out_ready(hq_pop),
      .out_data (hq_out),
      .count    (hr_count),
      .full     (hit_rd_q_full),
      .empty    (hit_rd_q_empty)
  );

  assign {hq_port, hq_slot, hq_resp, hq_data} = hq_out;

  logic hit_wr_q_in_ready;
  logic hit_wr_q_full;
  logic hit_wr_q_empty;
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

  logic                       fill_desc_q_in_ready;
  logic [$clog2(NSlot+1)-1:0] fill_desc_q_count;
  logic                       fill_desc_q_full;
  logic                       fill_desc_q_empty;
  gib_fifo #(
      .WIDTH       (FdW),
      .DEPTH       (NSlot),
      .FALL_THROUGH(0)
  ) u_fill_desc_q (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fd_push),
      .in_ready (fill_desc_q_in_ready),
      .in_data  ({fd_slot, fd_ntgt, fd_tgts, fd_resp}),
      .out_valid(fq_valid),
      .out_ready(fq_pop),
      .out_data (fq_out),
      .count    (fill_desc_q_count),
      .full     (fill_desc_q_full),
      .empty    (fill_desc_q_empty)
  );

  assign {fq_slot, fq_ntgt, fq_tgts, fq_resp} = fq_out;

  // ---------------------------------------------------------------------------------------
  // Fill drain
  // ---------------------------------------------------------------------------------------
  typedef enum logic [1:0] {
    FD_IDLE  = 2'd0,
    FD_WAIT  = 2'd1,
    FD_SERVE = 2'd2
  } fd_e;

  fd_e                  fd_q;
  logic [          2:0] k_q;
  logic [LINE_BITS-1:0] fline_q;
  logic [          9:0] ftgt;
  logic                 f_rd_valid;
  logic                 f_wr_valid;
  logic                 f_rd_done;  // fill drain's read target: half 1 taken
  logic                 f_wr_done;

  assign dr_req      = (fd_q == FD_IDLE) && fq_valid;
  assign dr_slot     = fq_slot;
  assign ftgt        = fq_tgts[k_q];
  assign f_rd_valid  = (fd_q == FD_SERVE) && (k_q != fq_ntgt) && !ftgt[9];
  assign f_wr_valid  = (fd_q == FD_SERVE) && (k_q != fq_ntgt) && ftgt[9];
  assign fq_pop      = (fd_q == FD_SERVE) && (k_q == fq_ntgt);
  assign sl_free_en  = fq_pop;
  assign sl_free_idx = fq_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fd_q <= FD_IDLE;
      k_q  <= '0;
    end else begin
      case (fd_q)
        FD_IDLE: if (dr_req && dr_gnt) fd_q <= FD_WAIT;
        FD_WAIT: begin
          fd_q <= FD_SERVE;
          k_q  <= '0;
        end
        FD_SERVE: begin
          if (fq_pop) fd_q <= FD_IDLE;
          else if (f_rd_done || f_wr_done) k_q <= k_q + 3'd1;
        end
        default: fd_q <= FD_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (fd_q == FD_WAIT) fline_q <= dr_data;
  end

  // ---------------------------------------------------------------------------------------
  // Read return: whole lines, alternating between hit buffer and fill drain
  // ---------------------------------------------------------------------------------------
  logic rd_busy_q;  // half 0 taken, half 1 pending
  logic rd_hold_q;  // half 0 offered, not taken
  logic rd_src_q;  // 0: hit buffer, 1: fill drain
  logic rd_pri_q;  // source preferred at the next choice
  logic rd_src;
  logic rd_take;

  always_comb begin
    if (rd_busy_q || rd_hold_q) rd_src = rd_src_q;
    else if (hq_valid && f_rd_valid) rd_src = rd_pri_q;
    else rd_src = f_rd_valid;
  end

  assign rd_ret_o.valid = rd_src ? f_rd_valid : hq_valid;
  assign rd_take        = rd_ret_o.valid && rd_ret_o.ready;

  always_comb begin
    rd_ret_o.flit      = '0;
    rd_ret_o.flit.half = rd_busy_q;
    if (rd_src) begin
      rd_ret_o.flit.port    = ftgt[8:6];
      rd_ret_o.flit.rslot   = ftgt[5:0];
      rd_ret_o.flit.resp[0] = fq_resp;
      rd_ret_o.flit.resp[1] = fq_resp;
      rd_ret_o.flit.data    = rd_busy_q ? fline_q[HALF_BITS+:HALF_BITS] : fline_q[HALF_BITS-1:0];
    end else begin
      rd_ret_o.flit.port    = hq_port;
      rd_ret_o.flit.rslot   = hq_slot;
      rd_ret_o.flit.resp[0] = rd_busy_q ? hq_resp[2] : hq_resp[0];
      rd_ret_o.flit.resp[1] = rd_busy_q ? hq_resp[3] : hq_resp[1];
      rd_ret_o.flit.data    = rd_busy_q ? hq_data[HALF_BITS+:HALF_BITS] : hq_data[HALF_BITS-1:0];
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
      wr_done_o.flit.port  = ftgt[8:6];
      wr_done_o.flit.wslot = WSLOT_W'(ftgt[5:0]);
      wr_done_o.flit.resp  = (fq_resp == RESP_OKAY) ? RESP_OKAY : RESP_SLVERR;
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

  assign busy = hq_valid || wq_valid || fq_valid || (fd_q != FD_IDLE);

  // Status outputs of common cells that this module does not need
  logic unused_cell_outputs;
  assign unused_cell_outputs = ^{hit_wr_q_in_ready, hit_wr_q_full, hit_wr_q_empty,
      fill_desc_q_in_ready, fill_desc_q_count, fill_desc_q_full, fill_desc_q_empty,
      hit_rd_q_in_ready, hit_rd_q_full, hit_rd_q_empty};

endmodule
