// gib_tb_pwr_cov: power cover module of gib_l2c_top for the top-level power tests.
//
// Function: bound to gib_l2c_top (bind below); observes the top's pins and bank 0's retain.
//   Counts free-running clk cycles into gib_tb_pwr_obs::cyc and records retain, its rises and
//   falls. Tracks the reads (AR to last R beat) and writes (AW to B) outstanding on the memory
//   master port by ID with their line addresses, and counts in gib_tb_pwr_obs::race_hits the
//   test plan cover point "QREQn arriving while a fill and a dirty eviction to the same set
//   are in flight": a falling edge of QREQn (sampled in clk) while a memory read and a memory
//   write of two lines of the same bank and set are both outstanding (every memory write of
//   the cache is the writeback of a dirty line). The same condition is a cover property.
// Timing: samples at the rising edge of clk (the values of the cycle that ends there).
module gib_tb_pwr_cov #(
    parameter gib_pkg::cfg_t CFG = gib_pkg::CFG_DATACENTER_NVME
) (
    // Free-running clock and reset of the top
    input logic        clk,
    input logic        rst_n,
    // Q-channel request pin
    input logic        qreqn,
    // Retain of bank 0
    input logic        retain,
    // Memory master port: read address and data
    input logic        m_arvalid,
    input logic        m_arready,
    input logic [ 5:0] m_arid,
    input logic [39:0] m_araddr,
    input logic        m_rvalid,
    input logic        m_rready,
    input logic [ 5:0] m_rid,
    input logic        m_rlast,
    // Memory master port: write address and response
    input logic        m_awvalid,
    input logic        m_awready,
    input logic [ 5:0] m_awid,
    input logic [39:0] m_awaddr,
    input logic        m_bvalid,
    input logic        m_bready,
    input logic [ 5:0] m_bid
);
  localparam int unsigned NID = 64;
  localparam int unsigned LA_W = gib_pkg::LINE_ADDR_W;

  logic [NID-1:0]           rd_out;
  logic [NID-1:0][LA_W-1:0] rd_line;
  logic [NID-1:0]           wr_out;
  logic [NID-1:0][LA_W-1:0] wr_line;
  logic                     qreqn_q;
  logic                     race_q;  // the race was seen in the cycle that ended

  // A read and a write outstanding at memory to two lines of one bank and set
  function automatic logic same_set_pair();
    for (int unsigned r = 0; r < NID; r++) begin
      if (!rd_out[r]) continue;
      for (int unsigned w = 0; w < NID; w++) begin
        if (!wr_out[w] || wr_line[w] == rd_line[r]) continue;
        if (gib_pkg::bank_of(
                CFG, wr_line[w]
            ) == gib_pkg::bank_of(
                CFG, rd_line[r]
            ) && gib_pkg::set_of(
                CFG, wr_line[w]
            ) == gib_pkg::set_of(
                CFG, rd_line[r]
            ))
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    gib_tb_pkg::gib_tb_pwr_obs::cyc++;
    if (!rst_n) begin
      rd_out  <= '0;
      wr_out  <= '0;
      qreqn_q <= 1'b1;
      race_q  <= 1'b0;
    end else begin
      // the pair search runs only at a falling edge of QREQn
      race_q <= 1'b0;
      if (qreqn_q && !qreqn) begin
        gib_tb_pkg::gib_tb_pwr_obs::qreqn_falls++;
        if (same_set_pair()) begin
          gib_tb_pkg::gib_tb_pwr_obs::race_hits++;
          race_q <= 1'b1;
        end
      end
      qreqn_q <= qreqn;
      // a last R beat or a B frees its ID before an address handshake of the same cycle
      for (int unsigned i = 0; i < NID; i++) begin
        if (m_rvalid && m_rready && m_rlast && m_rid == 6'(i)) rd_out[i] <= 1'b0;
        if (m_bvalid && m_bready && m_bid == 6'(i)) wr_out[i] <= 1'b0;
        if (m_arvalid && m_arready && m_arid == 6'(i)) begin
          rd_out[i]  <= 1'b1;
          rd_line[i] <= m_araddr[39:6];
        end
        if (m_awvalid && m_awready && m_awid == 6'(i)) begin
          wr_out[i]  <= 1'b1;
          wr_line[i] <= m_awaddr[39:6];
        end
      end
    end
    if (retain === 1'b1 && !gib_tb_pkg::gib_tb_pwr_obs::retain) begin
      gib_tb_pkg::gib_tb_pwr_obs::retain_rises++;
      gib_tb_pkg::gib_tb_pwr_obs::retain_rise = gib_tb_pkg::gib_tb_pwr_obs::cyc - 1;
    end
    if (retain !== 1'b1 && gib_tb_pkg::gib_tb_pwr_obs::retain)
      gib_tb_pkg::gib_tb_pwr_obs::retain_fall = gib_tb_pkg::gib_tb_pwr_obs::cyc - 1;
    gib_tb_pkg::gib_tb_pwr_obs::retain = (retain === 1'b1);
  end

  cover property (@(posedge clk) race_q);
endmodule

bind gib_l2c_top gib_tb_pwr_cov #(
    .CFG(CFG)
) u_gib_tb_pwr_cov (
    .clk      (clk),
    .rst_n    (rst_n_core),
    .qreqn    (qreqn),
    .retain   (pwr_bank[0].retain),
    .m_arvalid(m_arvalid),
    .m_arready(m_arready),
    .m_arid   (m_arid),
    .m_araddr (m_araddr),
    .m_rvalid (m_rvalid),
    .m_rready (m_rready),
    .m_rid    (m_rid),
    .m_rlast  (m_rlast),
    .m_awvalid(m_awvalid),
    .m_awready(m_awready),
    .m_awid   (m_awid),
    .m_awaddr (m_awaddr),
    .m_bvalid (m_bvalid),
    .m_bready (m_bready),
    .m_bid    (m_bid)
);
