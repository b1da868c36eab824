// gib_mem_if: memory interface, banks' misses and writebacks <-> one AXI4 master toward memory.
//
// Function: gib_mem_rd issues the banks' miss requests on AR (round-robin, ID = mshr_id, one
//   line-aligned INCR burst each), assembles interleaved R beats per ID into whole-line fills
//   with the worst response, and sends each fill to its bank (valid only). gib_mem_wr sends the
//   victim buffers' writebacks on AW and W (round-robin, ID = vb_id, WUSER poison per 64-bit
//   word) and returns each B to its bank as write done. The AR and the AW/W channels are
//   independent (each side picks its next request on its own; neither waits for the other's
//   ready), except that writes win: while any bank's vb_high_water is high and the write side
//   has a writeback waiting or not yet fully handed to the slave, no new AR is issued.
//   gib_mem_err_q queues read and write errors for err_o. gib_mem_bwreg regulates read issue
//   per partition (gib_mem_rd and the MSHR files) and counts charged lines (bw_ev).
//   gib_mem_sr drives the DRAM self-refresh handshake, stops AR and writeback issue while the
//   memory sleeps, and keeps the write-back batch state (wb_hold) and eager permission.
// Latency: miss taken k -> AR valid k+1; last R beat k -> fill k+2; writeback granted k -> AW
//   and first W beat k+1; B k -> write done k+1; error event leaves 1 cycle after it forms.
// Handshakes: miss_i, wb_i valid/ready; fill_o, wb_done_o, err_o valid only; AXI4 master with
//   registered AR, AW, W; m_rready and m_bready held high.
// Storage: beat buffer in gib_ram_1r1w (main 16,384 bits, smallest 3,584), line addresses
//   per read and write ID, per-ID beat count and worst response in flops; one fill register.
module gib_mem_if #(
    parameter string         CONFIG = "datacenter_nvme",
    parameter gib_pkg::cfg_t CFG    = gib_pkg::cfg_by_name(CONFIG)
) (
    // Clock and reset
    input logic clk,
    input logic rst_n,
    // Banks: miss requests and fills
    gib_miss_req_if.dst miss_i[CFG.num_banks],
    gib_fill_if.src fill_o[CFG.num_banks],
    // Banks: writebacks and write done
    gib_wb_if.dst wb_i[CFG.num_banks],
    gib_mem_wr_done_if.src wb_done_o[CFG.num_banks],
    input logic [CFG.num_banks-1:0] vb_high_water,
    // Write-back batching and DRAM self-refresh (gib_mem_sr): victim buffer status per bank,
    // batch hold and eager permission to the banks, configuration, quiesce flush, the drain of
    // a maintenance clean (0 without a maintenance engine), status
    input logic [CFG.num_banks-1:0] vb_queued,
    input logic [CFG.num_banks-1:0] vb_level,
    input logic [CFG.num_banks-1:0] vb_forced,
    input logic [CFG.num_banks-1:0] vb_probe,
    input logic [CFG.num_banks-1:0] vb_full,
    input logic [CFG.num_banks-1:0][$clog2(gib_pkg::MAX_VICTIMS+1)-1:0] vb_held_inc,
    input logic [CFG.num_banks-1:0][$clog2(gib_pkg::MAX_VICTIMS+1)-1:0] vb_held_cnt,
    input logic [CFG.num_banks-1:0] eager_inc,
    output logic wb_hold,
    output logic eager_ok,
    input gib_pkg::wbatch_cfg_t wb_cfg,
    input logic wb_flush,
    input logic maint_drain = 1'b0,
    output gib_pkg::wbatch_stat_t wb_stat,
    // DRAM controller low-power handshake
    output logic mem_sr_allow,
    input logic mem_sr_active,
    // Bandwidth regulation: configuration (live) and events to the register block
    input gib_pkg::bwreg_cfg_t bw_cfg,
    gib_bwreg_ev_if.src bw_ev,
    // Error events (memory read and write errors)
    gib_err_if.src err_o,
    // AXI4 master: read address
    output logic m_arvalid,
    input logic m_arready,
    output logic [gib_pkg::MID_W-1:0] m_arid,
    output logic [gib_pkg::ADDR_W-1:0] m_araddr,
    output logic [7:0] m_arlen,
    output logic [2:0] m_arsize,
    output logic [1:0] m_arburst,
    output logic [3:0] m_arcache,
    output logic [2:0] m_arprot,
    // AXI4 master: read data
    input logic m_rvalid,
    output logic m_rready,
    input logic [gib_pkg::MID_W-1:0] m_rid,
    input logic [CFG.mem_data_w-1:0] m_rdata,
    input logic [1:0] m_rresp,
    input logic m_rlast,
    // AXI4 master: write address
    output logic m_awvalid,
    input logic m_awready,
    output logic [gib_pkg::MID_W-1:0] m_awid,
    output logic [gib_pkg::ADDR_W-1:0] m_awaddr,
    output logic [7:0] m_awlen,
    output logic [2:0] m_awsize,
    output logic [1:0] m_awburst,
    output logic [3:0] m_awcache,
    output logic [2:0] m_awprot,
    // AXI4 master: write data (WUSER: poison per 64-bit word)
    output logic m_wvalid,
    input logic m_wready,
    output logic [CFG.mem_data_w-1:0] m_wdata,
    output logic [CFG.mem_data_w/8-1:0] m_wstrb,
    output logic m_wlast,
    output logic [CFG.mem_data_w/64-1:0] m_wuser,
    // AXI4 master: write response
    input logic m_bvalid,
    output logic m_bready,
    input logic [gib_pkg::MID_W-1:0] m_bid,
    input logic [1:0] m_bresp
);
  import gib_pkg::*;

  localparam int unsigned NB = CFG.num_banks;
  localparam int unsigned ERR_QUEUE_DEPTH = 4;
  localparam int unsigned ERR_DROP_W = 16;

  if (!cfg_check(CFG)) begin : g_cfg_error
    $error("gib_mem_if: illegal configuration");
  end

  // ---------------------------------------------------------------------------------------
  // Interface arrays to flat arrays
  // ---------------------------------------------------------------------------------------
  logic         [       NB-1:0]                miss_valid;
  logic         [       NB-1:0]                miss_ready;
  miss_req_t    [       NB-1:0]                miss_flit;
  logic         [       NB-1:0]                fill_valid;
  fill_t                                       fill_flit;
  logic         [       NB-1:0]                wb_valid;
  logic         [       NB-1:0]                wb_ready;
  wb_t          [       NB-1:0]                wb_flit;
  logic         [       NB-1:0]                wb_done_valid;
  mem_wr_done_t                                wb_done_flit;

  bw_class_e    [MAX_PARTS-1:0]                part_class;
  logic         [       NB-1:0][MAX_PARTS-1:0] bank_wait;

  for (genvar b = 0; b < NB; b++) begin : g_bank
    assign miss_i[b].part_class = part_class;
    assign bank_wait[b]         = miss_i[b].part_wait;
    assign miss_valid[b]        = miss_i[b].valid;
    assign miss_flit[b]         = miss_i[b].flit;
    assign miss_i[b].ready      = miss_ready[b];
    assign fill_o[b].valid      = fill_valid[b];
    assign fill_o[b].flit       = fill_flit;
    assign wb_valid[b]          = wb_i[b].valid;
    assign wb_flit[b]           = wb_i[b].flit;
    assign wb_i[b].ready        = wb_ready[b];
    assign wb_done_o[b].valid   = wb_done_valid[b];
    assign wb_done_o[b].flit    = wb_done_flit;
  end

  // ---------------------------------------------------------------------------------------
  // Read and write sides
  // ---------------------------------------------------------------------------------------
  logic                        read_hold;
  logic                        wr_pending;
  logic                        rd_err_valid;
  err_event_t                  rd_err_flit;
  logic                        wr_err_valid;
  err_event_t                  wr_err_flit;
  // The drop count has no destination until the register block exists (known issue).
  logic       [ERR_DROP_W-1:0] unused_err_drop_count;

  logic                        err_valid;
  err_event_t                  err_flit;

  // Writes win (Ordering, Writes over reads past high water): the only coupling of the two
  // sides. An AR already valid stays valid until taken; the AW and W channels never wait on AR.
  // Self-refresh: no new AR and no writeback start unless the memory is awake (gib_mem_sr).
  logic                        mem_awake;
  assign read_hold   = ((|vb_high_water) && wr_pending) || !mem_awake;
  assign err_o.valid = err_valid;
  assign err_o.flit  = err_flit;

  logic                  rd_charge;
  logic [PART_IDX_W-1:0] rd_part;
  logic                  wr_charge;
  logic [PART_IDX_W-1:0] wr_part;
  logic                  wr_attr;

  gib_mem_bwreg #(
      .CFG(CFG)
  ) u_bwreg (
      .clk       (clk),
      .rst_n     (rst_n),
      .bw_cfg    (bw_cfg),
      .rd_charge (rd_charge),
      .rd_part   (rd_part),
      .wr_charge (wr_charge),
      .wr_part   (wr_part),
      .wr_attr   (wr_attr),
      .bank_wait (bank_wait),
      .part_class(part_class),
      .ev        (bw_ev.ev)
  );

  gib_mem_rd #(
      .CFG(CFG)
  ) u_rd (
      .clk         (clk),
      .rst_n       (rst_n),
      .miss_valid  (miss_valid),
      .miss_ready  (miss_ready),
      .miss_flit   (miss_flit),
      .read_hold   (read_hold),
      .part_class  (part_class),
      .rd_charge   (rd_charge),
      .rd_part     (rd_part),
      .fill_valid  (fill_valid),
      .fill_flit   (fill_flit),
      .m_arvalid   (m_arvalid),
      .m_arready   (m_arready),
      .m_arid      (m_arid),
      .m_araddr    (m_araddr),
      .m_arlen     (m_arlen),
      .m_arsize    (m_arsize),
      .m_arburst   (m_arburst),
      .m_arcache   (m_arcache),
      .m_arprot    (m_arprot),
      .m_rvalid    (m_rvalid),
      .m_rready    (m_rready),
      .m_rid       (m_rid),
      .m_rdata     (m_rdata),
      .m_rresp     (m_rresp),
      .m_rlast     (m_rlast),
      .rd_err_valid(rd_err_valid),
      .rd_err_flit (rd_err_flit)
  );

  gib_mem_wr #(
      .CFG(CFG)
  ) u_wr (
      .clk          (clk),
      .rst_n        (rst_n),
      .wb_valid     (wb_valid),
      .wb_ready     (wb_ready),
      .wb_flit      (wb_flit),
      .wr_pending   (wr_pending),
      .start_ok     (mem_awake),
      .wr_charge    (wr_charge),
      .wr_part      (wr_part),
      .wr_attr      (wr_attr),
      .wb_done_valid(wb_done_valid),
      .wb_done_flit (wb_done_flit),
      .m_awvalid    (m_awvalid),
      .m_awready    (m_awready),
      .m_awid       (m_awid),
      .m_awaddr     (m_awaddr),
      .m_awlen      (m_awlen),
      .m_awsize     (m_awsize),
      .m_awburst    (m_awburst),
      .m_awcache    (m_awcache),
      .m_awprot     (m_awprot),
      .m_wvalid     (m_wvalid),
      .m_wready     (m_wready),
      .m_wdata      (m_wdata),
      .m_wstrb      (m_wstrb),
      .m_wlast      (m_wlast),
      .m_wuser      (m_wuser),
      .m_bvalid     (m_bvalid),
      .m_bready     (m_bready),
      .m_bid        (m_bid),
      .m_bresp      (m_bresp),
      .wr_err_valid (wr_err_valid),
      .wr_err_flit  (wr_err_flit)
  );

  gib_mem_sr #(
      .CFG(CFG)
  ) u_sr (
      .clk          (clk),
      .rst_n        (rst_n),
      .wb_cfg       (wb_cfg),
      .wb_flush     (wb_flush),
      .maint_drain  (maint_drain),
      .miss_valid   (miss_valid),
      .wr_pending   (wr_pending),
      .m_arvalid    (m_arvalid),
      .m_arready    (m_arready),
      .m_rvalid     (m_rvalid),
      .m_rlast      (m_rlast),
      .m_awvalid    (m_awvalid),
      .m_awready    (m_awready),
      .m_bvalid     (m_bvalid),
      .vb_queued    (vb_queued),
      .vb_level     (vb_level),
      .vb_forced    (vb_forced),
      .vb_probe     (vb_probe),
      .vb_full      (vb_full),
      .vb_held_inc  (vb_held_inc),
      .vb_held_cnt  (vb_held_cnt),
      .eager_inc    (eager_inc),
      .mem_sr_allow (mem_sr_allow),
      .mem_sr_active(mem_sr_active),
      .awake        (mem_awake),
      .wb_hold      (wb_hold),
      .eager_ok     (eager_ok),
      .stat         (wb_stat)
  );

  gib_mem_err_q #(
      .QUEUE_DEPTH(ERR_QUEUE_DEPTH),
      .DROP_W     (ERR_DROP_W)
  ) u_err_q (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_valid  (rd_err_valid),
      .rd_flit   (rd_err_flit),
      .wr_valid  (wr_err_valid),
      .wr_flit   (wr_err_flit),
      .err_valid (err_valid),
      .err_flit  (err_flit),
      .drop_count(unused_err_drop_count)
  );

endmodule
