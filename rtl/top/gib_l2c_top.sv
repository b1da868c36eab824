// gib_l2c_top: Gibraltar-L2C top level: flat AXI4 slave ports, AXI4 master, APB4, Q-channel.
//
// Function: CFG = gib_pkg::cfg_by_name(CONFIG). Reset synchronizers for rst_n (clk) and presetn
//   (pclk); a free-running 16-bit cycle counter `now`; CFG.num_ports gib_port, gib_req_xbar,
//   CFG.num_banks gib_bank, gib_rsp_xbar, the snoop crossbar gib_snp_xbar (banks to ports 0 to
//   CFG.coh_ports - 1), gib_mem_if, the prefetcher gib_prefetch, the maintenance engine
//   gib_maint_engine, the power and quiesce controller gib_pwr_ctrl and the register block
//   gib_regs (APB4 in pclk, configuration out; error, performance, snoop and prefetch events,
//   maintenance and power status in), joined by arrays of interfaces.
// Clocks: bank b runs on the controller's gated clock bank_gclk[b], the prefetcher on pf_gclk
//   (same edges as clk through one gib_clock_gate each, open in reset and with test_en); every
//   other unit on clk. The controller drives the Q-channel pins, holds the ports and the
//   maintenance engine, puts the banks' RAMs in retention and powers their ways.
// Latency: see the units; read hit 10 cycles from AR handshake to first R beat, also from a
//   closed bank gate (the port's early wake opens it).
// Handshakes: AXI4 valid/ready on every slave and master channel, ACE AC, CR and CD valid/ready
//   on the coherent ports; APB4 with wait states (the access crosses into clk and back);
//   Q-channel four-phase per the AMBA Low Power Interface rules.
module gib_l2c_top #(
    parameter  string         CONFIG  = "datacenter_nvme",
    localparam gib_pkg::cfg_t CFG     = gib_pkg::cfg_by_name(CONFIG),
    localparam int unsigned   NP      = CFG.num_ports,
    localparam int unsigned   DW      = CFG.port_data_w,
    localparam int unsigned   MW      = CFG.mem_data_w,
    // ACE RRESP: [1:0] the AXI response, [3:2] {IsShared, PassDirty}
    localparam int unsigned   RRESP_W = gib_pkg::AXI_RESP_W + gib_pkg::RRESP_COH_W
) (
    // Clocks, resets, test
    input  logic                                                      clk,
    input  logic                                                      rst_n,
    input  logic                                                      pclk,
    input  logic                                                      presetn,
    input  logic                                                      test_en,
    // AXI4 slave ports, write address (indexed by port)
    input  logic [                  NP-1:0]                           s_awvalid,
    output logic [                  NP-1:0]                           s_awready,
    input  logic [                  NP-1:0][      gib_pkg::SID_W-1:0] s_awid,
    input  logic [                  NP-1:0][     gib_pkg::ADDR_W-1:0] s_awaddr,
    input  logic [                  NP-1:0][  gib_pkg::AXI_LEN_W-1:0] s_awlen,
    input  logic [                  NP-1:0][ gib_pkg::AXI_SIZE_W-1:0] s_awsize,
    input  logic [                  NP-1:0][gib_pkg::AXI_BURST_W-1:0] s_awburst,
    input  logic [                  NP-1:0]                           s_awlock,
    input  logic [                  NP-1:0][gib_pkg::AXI_CACHE_W-1:0] s_awcache,
    input  logic [                  NP-1:0][ gib_pkg::AXI_PROT_W-1:0] s_awprot,
    input  logic [                  NP-1:0][     gib_pkg::USER_W-1:0] s_awuser,
    input  logic [                  NP-1:0][ gib_pkg::AXI_ATOP_W-1:0] s_awatop,
    // AXI4 slave ports, write data (indexed by port)
    input  logic [                  NP-1:0]                           s_wvalid,
    output logic [                  NP-1:0]                           s_wready,
    input  logic [                  NP-1:0][                  DW-1:0] s_wdata,
    input  logic [                  NP-1:0][                DW/8-1:0] s_wstrb,
    input  logic [                  NP-1:0]                           s_wlast,
    // AXI4 slave ports, write response (indexed by port)
    output logic [                  NP-1:0]                           s_bvalid,
    input  logic [                  NP-1:0]                           s_bready,
    output logic [                  NP-1:0][      gib_pkg::SID_W-1:0] s_bid,
    output logic [                  NP-1:0][ gib_pkg::AXI_RESP_W-1:0] s_bresp,
    // AXI4 slave ports, read address (indexed by port)
    input  logic [                  NP-1:0]                           s_arvalid,
    output logic [                  NP-1:0]                           s_arready,
    input  logic [                  NP-1:0][      gib_pkg::SID_W-1:0] s_arid,
    input  logic [                  NP-1:0][     gib_pkg::ADDR_W-1:0] s_araddr,
    input  logic [                  NP-1:0][  gib_pkg::AXI_LEN_W-1:0] s_arlen,
    input  logic [                  NP-1:0][ gib_pkg::AXI_SIZE_W-1:0] s_arsize,
    input  logic [                  NP-1:0][gib_pkg::AXI_BURST_W-1:0] s_arburst,
    input  logic [                  NP-1:0]                           s_arlock,
    input  logic [                  NP-1:0][gib_pkg::AXI_CACHE_W-1:0] s_arcache,
    input  logic [                  NP-1:0][ gib_pkg::AXI_PROT_W-1:0] s_arprot,
    input  logic [                  NP-1:0][     gib_pkg::USER_W-1:0] s_aruser,
    // AXI4 slave ports, read data (indexed by port)
    output logic [                  NP-1:0]                           s_rvalid,
    input  logic [                  NP-1:0]                           s_rready,
    output logic [                  NP-1:0][      gib_pkg::SID_W-1:0] s_rid,
    output logic [                  NP-1:0][                  DW-1:0] s_rdata,
    output logic [                  NP-1:0][             RRESP_W-1:0] s_rresp,
    output logic [                  NP-1:0]                           s_rlast,
    // ACE extras of the AR, AW and R channels (indexed by port; ports at or above
    // CFG.coh_ports ignore these inputs)
    input  logic [                  NP-1:0][  gib_pkg::ARSNOOP_W-1:0] s_arsnoop,
    input  logic [                  NP-1:0][   gib_pkg::DOMAIN_W-1:0] s_ardomain,
    input  logic [                  NP-1:0][      gib_pkg::BAR_W-1:0] s_arbar,
    input  logic [                  NP-1:0][  gib_pkg::AWSNOOP_W-1:0] s_awsnoop,
    input  logic [                  NP-1:0][   gib_pkg::DOMAIN_W-1:0] s_awdomain,
    input  logic [                  NP-1:0][      gib_pkg::BAR_W-1:0] s_awbar,
    input  logic [                  NP-1:0]                           s_rack,
    input  logic [                  NP-1:0]                           s_wack,
    // ACE snoop address channel (indexed by port; 0 at ports at or above CFG.coh_ports)
    output logic [                  NP-1:0]                           s_acvalid,
    input  logic [                  NP-1:0]                           s_acready,
    output logic [                  NP-1:0][     gib_pkg::ADDR_W-1:0] s_acaddr,
    output logic [                  NP-1:0][  gib_pkg::ACSNOOP_W-1:0] s_acsnoop,
    output logic [                  NP-1:0][ gib_pkg::AXI_PROT_W-1:0] s_acprot,
    // ACE snoop response channel (indexed by port)
    input  logic [                  NP-1:0]                           s_crvalid,
    output logic [                  NP-1:0]                           s_crready,
    input  logic [                  NP-1:0][   gib_pkg::CRRESP_W-1:0] s_crresp,
    // ACE snoop data channel (indexed by port; CDPOISON: one bit per 64-bit word)
    input  logic [                  NP-1:0]                           s_cdvalid,
    output logic [                  NP-1:0]                           s_cdready,
    input  logic [                  NP-1:0][                  DW-1:0] s_cddata,
    input  logic [                  NP-1:0][               DW/64-1:0] s_cdpoison,
    input  logic [                  NP-1:0]                           s_cdlast,
    // AXI4 master, read address
    output logic                                                      m_arvalid,
    input  logic                                                      m_arready,
    output logic [      gib_pkg::MID_W-1:0]                           m_arid,
    output logic [     gib_pkg::ADDR_W-1:0]                           m_araddr,
    output logic [  gib_pkg::AXI_LEN_W-1:0]                           m_arlen,
    output logic [ gib_pkg::AXI_SIZE_W-1:0]                           m_arsize,
    output logic [gib_pkg::AXI_BURST_W-1:0]                           m_arburst,
    output logic [gib_pkg::AXI_CACHE_W-1:0]                           m_arcache,
    output logic [ gib_pkg::AXI_PROT_W-1:0]                           m_arprot,
    // AXI4 master, read data
    input  logic                                                      m_rvalid,
    output logic                                                      m_rready,
    input  logic [      gib_pkg::MID_W-1:0]                           m_rid,
    input  logic [                  MW-1:0]                           m_rdata,
    input  logic [ gib_pkg::AXI_RESP_W-1:0]                           m_rresp,
    input  logic                                                      m_rlast,
    // AXI4 master, write address
    output logic                                                      m_awvalid,
    input  logic                                                      m_awready,
    output logic [      gib_pkg::MID_W-1:0]                           m_awid,
    output logic [     gib_pkg::ADDR_W-1:0]                           m_awaddr,
    output logic [  gib_pkg::AXI_LEN_W-1:0]                           m_awlen,
    output logic [ gib_pkg::AXI_SIZE_W-1:0]                           m_awsize,
    output logic [gib_pkg::AXI_BURST_W-1:0]                           m_awburst,
    output logic [gib_pkg::AXI_CACHE_W-1:0]                           m_awcache,
    output logic [ gib_pkg::AXI_PROT_W-1:0]                           m_awprot,
    // AXI4 master, write data (WUSER: poison per 64-bit word)
    output logic                                                      m_wvalid,
    input  logic                                                      m_wready,
    output logic [                  MW-1:0]                           m_wdata,
    output logic [                MW/8-1:0]                           m_wstrb,
    output logic                                                      m_wlast,
    output logic [               MW/64-1:0]                           m_wuser,
    // AXI4 master, write response
    input  logic                                                      m_bvalid,
    output logic                                                      m_bready,
    input  logic [      gib_pkg::MID_W-1:0]                           m_bid,
    input  logic [ gib_pkg::AXI_RESP_W-1:0]                           m_bresp,
    // APB4 register port (pclk)
    input  logic                                                      psel,
    input  logic                                                      penable,
    input  logic                                                      pwrite,
    input  logic [                    11:0]                           paddr,
    input  logic [                    31:0]                           pwdata,
    input  logic [                     3:0]                           pstrb,
    input  logic [                     2:0]                           pprot,
    output logic                                                      pready,
    output logic [                    31:0]                           prdata,
    output logic                                                      pslverr,
    // Interrupt (pclk)
    output logic                                                      irq,
    // Q-channel (clk)
    input  logic                                                      qreqn,
    output logic                                                      qacceptn,
    output logic                                                      qdeny,
    output logic                                                      qactive,
    // DRAM controller low-power handshake (clk; tie mem_sr_active low without self-refresh)
    output logic                                                      mem_sr_allow,
    input  logic                                                      mem_sr_active,
    // Virtual-address hint channel (clk; tie hint_valid low without a hint source)
    input  logic                                                      hint_valid,
    output logic                                                      hint_ready,
    input  logic [                     1:0]                           hint_op,
    input  logic [ gib_pkg::PORT_IDX_W-1:0]                           hint_port,
    input  logic [    gib_pkg::VPAGE_W-1:0]                           hint_vpage,
    input  logic [gib_pkg::PAGE_ADDR_W-1:0]                           hint_ppage
);
  import gib_pkg::*;

  localparam int unsigned NB = CFG.num_banks;
  localparam int unsigned C = CFG.coh_ports;
  localparam logic [gib_pkg::TIME_W-1:0] TIME_ONE = gib_pkg::TIME_W'(1);

  if (!cfg_check(CFG)) begin : g_cfg_error
    $error("gib_l2c_top: illegal configuration %s", CONFIG);
  end

  // ---------------------------------------------------------------------------------------
  // Resets and the cycle counter
  // ---------------------------------------------------------------------------------------
  logic              rst_n_core;  // rst_n released synchronously to clk
  logic              presetn_apb;  // presetn released synchronously to pclk
  logic [TIME_W-1:0] now_q;

  gib_reset_sync u_rst_sync_clk (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_n_core)
  );

  gib_reset_sync u_rst_sync_pclk (
      .clk        (pclk),
      .rst_n_async(presetn),
      .rst_n_sync (presetn_apb)
  );

  always_ff @(posedge clk) begin
    if (!rst_n_core) begin
      now_q <= '0;
    end else begin
      now_q <= now_q + TIME_ONE;
    end
  end

  // ---------------------------------------------------------------------------------------
  // Interfaces between the units
  // ---------------------------------------------------------------------------------------
  gib_line_req_if port_req[NP] ();
  gib_rd_ret_if port_rd[NP] ();
  gib_wr_done_if port_wr[NP] ();
  gib_pwr_port_if pwr_port[NP] ();
  gib_bank_req_if bank_req[NB] ();
  gib_rd_ret_if bank_rd[NB] ();
  gib_wr_done_if bank_wr[NB] ();
  gib_miss_req_if miss[NB] ();
  gib_fill_if fill[NB] ();
  gib_wb_if wb[NB] ();
  gib_mem_wr_done_if wb_done[NB] ();
  gib_pf_event_if pf_event[NB] ();
  gib_maint_if maint[NB] ();
  gib_pwr_bank_if pwr_bank[NB] ();
  gib_err_if bank_err[NB] ();
  gib_perf_if bank_perf[NB] ();
  // Exclusive monitor arm events: bank b drives excl_arm[b]; every bank and the power
  // controller read them all
  gib_excl_arm_if excl_arm[NB] ();
  gib_err_if mem_err ();
  gib_pf_req_if pf_req ();
  gib_cfg_if cfg ();
  gib_bwreg_ev_if bw_ev ();  // bandwidth regulation events, memory interface -> registers
  // Snoop filter: banks <-> snoop crossbar <-> coherent ports; event words to the registers
  gib_snp_req_if bank_snp_req[NB] ();
  gib_snp_rsp_if bank_snp_rsp[NB] ();
  gib_snp_stat_if bank_snp_stat[NB] ();
  gib_snp_req_if xbar_snp_req[C] ();
  gib_snp_rsp_if xbar_snp_rsp[C] ();
  gib_snp_req_if port_snp_req[NP] ();
  gib_snp_rsp_if port_snp_rsp[NP] ();
  logic [NP-1:0] port_coh_en;
  logic [NP-1:0][gib_pkg::AXI_RESP_W-1:0] port_rresp;
  logic [NP-1:0][gib_pkg::RRESP_COH_W-1:0] port_rresp_coh;

  logic [NB-1:0] vb_high_water;
  // Write-back batching: victim buffer status from the banks, hold and eager permission to them
  logic [NB-1:0] vb_queued;
  logic [NB-1:0] vb_level;
  logic [NB-1:0] vb_forced;
  logic [NB-1:0] vb_probe;
  logic [NB-1:0] vb_full;
  logic [NB-1:0][$clog2(gib_pkg::MAX_VICTIMS+1)-1:0] vb_held_inc;
  logic [NB-1:0][$clog2(gib_pkg::MAX_VICTIMS+1)-1:0] vb_held_cnt;
  logic [NB-1:0] eager_wrote;
  logic [NB-1:0] eager_wake;
  logic [NB*gib_pkg::MAX_VICTIMS-1:0] vb_in_use;  // bank b's victim entries at b * MAX_VICTIMS
  logic maint_wb_drain;
  logic wb_hold;
  logic eager_ok;
  logic wb_flush;
  gib_pkg::wbatch_stat_t wb_stat;
  // Maintenance command from the register block to the maintenance engine
  logic regs_maint_cmd_valid;
  gib_pkg::maint_op_e regs_maint_cmd_op;
  gib_regs_pkg::maint_kind_e regs_maint_cmd_kind;
  logic [gib_pkg::LINE_ADDR_W-1:0] regs_maint_cmd_first;
  logic [gib_pkg::LINE_ADDR_W-1:0] regs_maint_cmd_last;
  logic [gib_pkg::BANK_IDX_W-1:0] regs_maint_cmd_bank;
  logic [gib_pkg::SET_IDX_W-1:0] regs_maint_cmd_set;
  logic [gib_pkg::WAY_IDX_W-1:0] regs_maint_cmd_way;
  logic regs_maint_incl;
  // Power and quiesce controller
  logic [NB-1:0] bank_gclk;
  logic pf_gclk;
  logic [NP-1:0] port_inflight;
  logic [NP-1:0] port_req_waiting;
  logic maint_hold;
  logic q_clean_req;
  gib_regs_pkg::q_state_e q_state;

  // ---------------------------------------------------------------------------------------
  // Slave ports
  // ---------------------------------------------------------------------------------------
  for (genvar p = 0; p < NP; p++) begin : g_port
    gib_port #(
        .CFG       (CFG),
        .PORT_INDEX(p)
    ) u_port (
        .clk        (clk),
        .rst_n      (rst_n_core),
        .s_awvalid  (s_awvalid[p]),
        .s_awready  (s_awready[p]),
        .s_awid     (s_awid[p]),
        .s_awaddr   (s_awaddr[p]),
        .s_awlen    (s_awlen[p]),
        .s_awsize   (s_awsize[p]),
        .s_awburst  (s_awburst[p]),
        .s_awlock   (s_awlock[p]),
        .s_awcache  (s_awcache[p]),
        .s_awprot   (s_awprot[p]),
        .s_awuser   (s_awuser[p]),
        .s_awatop   (s_awatop[p]),
        .s_wvalid   (s_wvalid[p]),
        .s_wready   (s_wready[p]),
        .s_wdata    (s_wdata[p]),
        .s_wstrb    (s_wstrb[p]),
        .s_wlast    (s_wlast[p]),
        .s_bvalid   (s_bvalid[p]),
        .s_bready   (s_bready[p]),
        .s_bid      (s_bid[p]),
        .s_bresp    (s_bresp[p]),
        .s_arvalid  (s_arvalid[p]),
        .s_arready  (s_arready[p]),
        .s_arid     (s_arid[p]),
        .s_araddr   (s_araddr[p]),
        .s_arlen    (s_arlen[p]),
        .s_arsize   (s_arsize[p]),
        .s_arburst  (s_arburst[p]),
        .s_arlock   (s_arlock[p]),
        .s_arcache  (s_arcache[p]),
        .s_arprot   (s_arprot[p]),
        .s_aruser   (s_aruser[p]),
        .s_rvalid   (s_rvalid[p]),
        .s_rready   (s_rready[p]),
        .s_rid      (s_rid[p]),
        .s_rdata    (s_rdata[p]),
        .s_rresp    (port_rresp[p]),
        .s_rlast    (s_rlast[p]),
        .s_arsnoop  (s_arsnoop[p]),
        .s_ardomain (s_ardomain[p]),
        .s_arbar    (s_arbar[p]),
        .s_awsnoop  (s_awsnoop[p]),
        .s_awdomain (s_awdomain[p]),
        .s_awbar    (s_awbar[p]),
        .s_rresp_coh(port_rresp_coh[p]),
        .s_rack     (s_rack[p]),
        .s_wack     (s_wack[p]),
        .s_acvalid  (s_acvalid[p]),
        .s_acready  (s_acready[p]),
        .s_acaddr   (s_acaddr[p]),
        .s_acsnoop  (s_acsnoop[p]),
        .s_acprot   (s_acprot[p]),
        .s_crvalid  (s_crvalid[p]),
        .s_crready  (s_crready[p]),
        .s_crresp   (s_crresp[p]),
        .s_cdvalid  (s_cdvalid[p]),
        .s_cdready  (s_cdready[p]),
        .s_cddata   (s_cddata[p]),
        .s_cdpoison (s_cdpoison[p]),
        .s_cdlast   (s_cdlast[p]),
        .snp_req_i  (port_snp_req[p]),
        .snp_rsp_o  (port_snp_rsp[p]),
        .coh_en     (port_coh_en[p]),
        .req_o      (port_req[p]),
        .rd_ret_i   (port_rd[p]),
        .wr_done_i  (port_wr[p]),
        .pwr        (pwr_port[p])
    );

    // ACE RRESP: [1:0] the AXI response, [3:2] {IsShared, PassDirty}
    assign s_rresp[p] = {port_rresp_coh[p], port_rresp[p]};
  end

  // ---------------------------------------------------------------------------------------
  // Snoop filter wiring. A coherent port p (p < C) is joined to the snoop crossbar's port p
  // and takes its SNP_CTRL.EN bit as coh_en. A port at or above C has no snoop path (no
  // request is offered to it, its responses are never taken; it drives none) and takes the
  // OR of every enable: it sends coherence kinds other than COH_NONE only once some port is
  // enabled, so with every enable clear no request of any port is snooped.
  // ---------------------------------------------------------------------------------------
  for (genvar p = 0; p < NP; p++) begin : g_port_snp
    if (p < C) begin : g_coh
      assign port_snp_req[p].valid = xbar_snp_req[p].valid;
      assign port_snp_req[p].flit  = xbar_snp_req[p].flit;
      assign xbar_snp_req[p].ready = port_snp_req[p].ready;
      assign xbar_snp_rsp[p].valid = port_snp_rsp[p].valid;
      assign xbar_snp_rsp[p].flit  = port_snp_rsp[p].flit;
      assign xbar_snp_rsp[p].data  = port_snp_rsp[p].data;
      assign port_snp_rsp[p].ready = xbar_snp_rsp[p].ready;
      assign port_coh_en[p]        = cfg.regs.snoop.port_en[p];
    end else begin : g_noncoh
      logic unused_snp;
      assign port_snp_req[p].valid = 1'b0;
      assign port_snp_req[p].flit = '0;
      assign port_snp_rsp[p].ready = 1'b0;
      assign port_coh_en[p] = |cfg.regs.snoop.port_en;
      assign unused_snp = ^{port_snp_req[p].ready, port_snp_rsp[p].valid, port_snp_rsp[p].flit,
                            port_snp_rsp[p].data};
    end
  end

  gib_snp_xbar #(
      .CFG(CFG)
  ) u_snp_xbar (
      .clk       (clk),
      .rst_n     (rst_n_core),
      .bank_req_i(bank_snp_req),
      .port_req_o(xbar_snp_req),
      .port_rsp_i(xbar_snp_rsp),
      .bank_rsp_o(bank_snp_rsp)
  );

  // ---------------------------------------------------------------------------------------
  // Crossbars, banks, memory interface
  // ---------------------------------------------------------------------------------------
  gib_req_xbar #(
      .CFG(CFG)
  ) u_req_xbar (
      .clk       (clk),
      .rst_n     (rst_n_core),
      .port_req_i(port_req),
      .pf_req_i  (pf_req),
      .bank_req_o(bank_req),
      .cfg       (cfg)
  );

  for (genvar b = 0; b < NB; b++) begin : g_bank
    gib_bank #(
        .CFG       (CFG),
        .BANK_INDEX(b)
    ) u_bank (
        .clk          (bank_gclk[b]),
        .rst_n        (rst_n_core),
        .now          (now_q),
        .req_i        (bank_req[b]),
        .rd_ret_o     (bank_rd[b]),
        .wr_done_o    (bank_wr[b]),
        .miss_o       (miss[b]),
        .fill_i       (fill[b]),
        .wb_o         (wb[b]),
        .wb_done_i    (wb_done[b]),
        .vb_high_water(vb_high_water[b]),
        .wb_hold      (wb_hold),
        .eager_ok     (eager_ok),
        .vb_queued    (vb_queued[b]),
        .vb_level     (vb_level[b]),
        .vb_forced    (vb_forced[b]),
        .vb_probe     (vb_probe[b]),
        .vb_full      (vb_full[b]),
        .vb_held_inc  (vb_held_inc[b]),
        .vb_held_cnt  (vb_held_cnt[b]),
        .eager_wrote  (eager_wrote[b]),
        .eager_wake   (eager_wake[b]),
        .vb_in_use    (vb_in_use[b*gib_pkg::MAX_VICTIMS+:gib_pkg::MAX_VICTIMS]),
        .pf_event_o   (pf_event[b]),
        .maint_i      (maint[b]),
        .pwr          (pwr_bank[b]),
        .cfg          (cfg),
        .err_o        (bank_err[b]),
        .perf_o       (bank_perf[b]),
        .snp_req_o    (bank_snp_req[b]),
        .snp_rsp_i    (bank_snp_rsp[b]),
        .snp_stat_o   (bank_snp_stat[b]),
        .excl_arm_o   (excl_arm[b]),
        .excl_arm_i   (excl_arm)
    );
  end

  gib_rsp_xbar #(
      .CFG(CFG)
  ) u_rsp_xbar (
      .clk      (clk),
      .rst_n    (rst_n_core),
      .bank_rd_i(bank_rd),
      .bank_wr_i(bank_wr),
      .port_rd_o(port_rd),
      .port_wr_o(port_wr)
  );

  gib_mem_if #(
      .CFG(CFG)
  ) u_mem_if (
      .clk          (clk),
      .rst_n        (rst_n_core),
      .miss_i       (miss),
      .fill_o       (fill),
      .wb_i         (wb),
      .wb_done_o    (wb_done),
      .vb_high_water(vb_high_water),
      .vb_queued    (vb_queued),
      .vb_level     (vb_level),
      .vb_forced    (vb_forced),
      .vb_probe     (vb_probe),
      .vb_full      (vb_full),
      .vb_held_inc  (vb_held_inc),
      .vb_held_cnt  (vb_held_cnt),
      .eager_inc    (eager_wrote),
      .wb_hold      (wb_hold),
      .eager_ok     (eager_ok),
      .wb_cfg       (cfg.regs.wbatch),
      .wb_flush     (wb_flush),
      .maint_drain  (maint_wb_drain),
      .wb_stat      (wb_stat),
      .mem_sr_allow (mem_sr_allow),
      .mem_sr_active(mem_sr_active),
      .bw_cfg       (cfg.regs.bwreg),
      .bw_ev        (bw_ev),
      .err_o        (mem_err),
      .m_arvalid    (m_arvalid),
      .m_arready    (m_arready),
      .m_arid       (m_arid),
      .m_araddr     (m_araddr),
      .m_arlen      (m_arlen),
      .m_arsize     (m_arsize),
      .m_arburst    (m_arburst),
      .m_arcache    (m_arcache),
      .m_arprot     (m_arprot),
      .m_rvalid     (m_rvalid),
      .m_rready     (m_rready),
      .m_rid        (m_rid),
      .m_rdata      (m_rdata),
      .m_rresp      (m_rresp),
      .m_rlast      (m_rlast),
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
      .m_bresp      (m_bresp)
  );

  // ---------------------------------------------------------------------------------------
  // Prefetcher: the banks' prefetch events in, prefetch requests to the request crossbar.
  // It runs on its gated clock; its throttle epochs count the cycles in which it runs.
  // ---------------------------------------------------------------------------------------
  logic                                              pf_idle;
  logic                  [                      1:0] pf_throttle_level;
  logic                  [gib_pf_pkg::CNT_OUT_W-1:0] pf_cnt_issued;
  logic                  [gib_pf_pkg::CNT_OUT_W-1:0] pf_cnt_useful;
  logic                  [gib_pf_pkg::CNT_OUT_W-1:0] pf_cnt_useless;
  logic                  [gib_pf_pkg::CNT_OUT_W-1:0] pf_cnt_dropped;
  logic                  [gib_pf_pkg::CNT_OUT_W-1:0] pf_cnt_buf_overflow;
  logic                                              pf_inc_issued;
  logic                  [         $clog2(NB+1)-1:0] pf_inc_useful;
  logic                  [         $clog2(NB+1)-1:0] pf_inc_useless;
  logic                  [         $clog2(NB+1)-1:0] pf_inc_dropped;
  logic                                              pf_inc_buf_overflow;
  // The cumulative counters and trace outputs serve the prefetcher's unit testbench; the
  // register block counts the increments
  logic                  [                   NB-1:0] pf_trc_ev_taken;
  logic                                              pf_trc_trig_valid;
  logic                  [                      1:0] pf_trc_trig_level;
  logic                                              pf_trc_cand_valid;
  gib_pkg::pf_req_t                                  pf_trc_cand;
  logic                  [                      2:0] pf_trc_cand_dest;
  logic                                              pf_trc_buf_move;
  // Virtual-address hints: the hint table runs on the ungated clk
  gib_pkg::vah_op_t                                  hint_op_flit;
  logic                                              vahint_flush;
  gib_pkg::vahint_stat_t                             vahint_stat;
  logic                                              pf_trc_cand_xpage;
  logic                                              pf_trc_hint_look;
  logic                                              pf_trc_hint_apply;
  gib_pkg::vah_op_t                                  pf_trc_hint_op;
  logic                                              pf_trc_hint_flush;

  assign hint_op_flit.op    = gib_pkg::vah_op_e'(hint_op);
  assign hint_op_flit.port  = hint_port;
  assign hint_op_flit.vpage = hint_vpage;
  assign hint_op_flit.ppage = hint_ppage;

  gib_prefetch #(
      .CFG(CFG)
  ) u_prefetch (
      .clk             (pf_gclk),
      .rst_n           (rst_n_core),
      .clk_hint        (clk),
      .rst_hint_n      (rst_n_core),
      .hint_valid      (hint_valid),
      .hint_ready      (hint_ready),
      .hint_op         (hint_op_flit),
      .hint_flush      (vahint_flush),
      .inc_hint_insert (vahint_stat.insert),
      .inc_hint_replace(vahint_stat.replace),
      .inc_hint_inval  (vahint_stat.inval),
      .hint_count      (vahint_stat.count),
      .inc_xpage       (vahint_stat.xpage),
      .inc_nohint      (vahint_stat.nohint),
      .inc_window      (vahint_stat.window),
      .trc_cand_xpage  (pf_trc_cand_xpage),
      .trc_hint_look   (pf_trc_hint_look),
      .trc_hint_apply  (pf_trc_hint_apply),
      .trc_hint_op     (pf_trc_hint_op),
      .trc_hint_flush  (pf_trc_hint_flush),
      .pf_event_i      (pf_event),
      .pf_req_o        (pf_req),
      .cfg             (cfg),
      .idle            (pf_idle),
      .throttle_level  (pf_throttle_level),
      .cnt_issued      (pf_cnt_issued),
      .cnt_useful      (pf_cnt_useful),
      .cnt_useless     (pf_cnt_useless),
      .cnt_dropped     (pf_cnt_dropped),
      .cnt_buf_overflow(pf_cnt_buf_overflow),
      .inc_issued      (pf_inc_issued),
      .inc_useful      (pf_inc_useful),
      .inc_useless     (pf_inc_useless),
      .inc_dropped     (pf_inc_dropped),
      .inc_buf_overflow(pf_inc_buf_overflow),
      .trc_ev_taken    (pf_trc_ev_taken),
      .trc_trig_valid  (pf_trc_trig_valid),
      .trc_trig_level  (pf_trc_trig_level),
      .trc_cand_valid  (pf_trc_cand_valid),
      .trc_cand        (pf_trc_cand),
      .trc_cand_dest   (pf_trc_cand_dest),
      .trc_buf_move    (pf_trc_buf_move)
  );

  logic unused_pf_trace;
  assign unused_pf_trace = ^{pf_trc_ev_taken, pf_trc_trig_valid, pf_trc_trig_level,
                             pf_trc_cand_valid, pf_trc_cand, pf_trc_cand_dest, pf_trc_buf_move,
                             pf_throttle_level, pf_cnt_issued, pf_cnt_useful,
                             pf_cnt_useless, pf_cnt_dropped, pf_cnt_buf_overflow,
                             pf_trc_cand_xpage, pf_trc_hint_look, pf_trc_hint_apply,
                             pf_trc_hint_op, pf_trc_hint_flush};

  // ---------------------------------------------------------------------------------------
  // Maintenance engine: commands from the register block, operations to every bank; held by
  // the power controller, which also asks it for the quiesce clean.
  // ---------------------------------------------------------------------------------------
  logic                         maint_cmd_ready;
  logic                         maint_done;
  logic                         maint_done_error;
  logic                         maint_done_write;
  logic                         maint_locked;
  logic                         maint_busy;
  logic                         maint_q_clean_done;
  logic [gib_pkg::MAX_WAYS-1:0] maint_way_off;

  gib_maint_engine #(
      .CFG(CFG)
  ) u_maint (
      .clk         (clk),
      .rst_n       (rst_n_core),
      .maint_o     (maint),
      .cmd_valid   (regs_maint_cmd_valid),
      .cmd_ready   (maint_cmd_ready),
      .cmd_op      (regs_maint_cmd_op),
      .cmd_kind    (regs_maint_cmd_kind),
      .cmd_first   (regs_maint_cmd_first),
      .cmd_last    (regs_maint_cmd_last),
      .cmd_bank    (regs_maint_cmd_bank),
      .cmd_set     (regs_maint_cmd_set),
      .cmd_way     (regs_maint_cmd_way),
      .cmd_incl    (regs_maint_incl),
      .lock_ways   (cfg.regs.lock.ways),
      .done        (maint_done),
      .done_error  (maint_done_error),
      .done_write  (maint_done_write),
      .done_locked (maint_locked),
      .busy        (maint_busy),
      .maint_hold  (maint_hold),
      .q_clean_req (q_clean_req),
      .q_clean_done(maint_q_clean_done),
      .way_off     (maint_way_off),
      .way_pwr_on  (pwr_bank[0].way_power_en),
      .vb_valid    (vb_in_use),
      .wb_drain    (maint_wb_drain)
  );

  // ---------------------------------------------------------------------------------------
  // Power and quiesce controller (clk): bank and prefetcher clock gates, retention, way power
  // (the same to every bank), port and maintenance hold, Q-channel. A request waiting at a
  // port (s_arvalid or s_awvalid) raises QACTIVE without a clock and, with q_deny_pending,
  // denies a quiescence request; a port's inflight counts only accepted transactions.
  // ---------------------------------------------------------------------------------------
  for (genvar p = 0; p < NP; p++) begin : g_port_pwr
    assign port_inflight[p]    = pwr_port[p].inflight;
    assign port_req_waiting[p] = s_arvalid[p] || s_awvalid[p];
  end

  gib_pwr_ctrl #(
      .CFG(CFG)
  ) u_pwr (
      .clk             (clk),
      .rst_n           (rst_n_core),
      .test_en         (test_en),
      .bank_pwr        (pwr_bank),
      .port_pwr        (pwr_port),
      .port_inflight   (port_inflight),
      .port_req_waiting(port_req_waiting),
      .bank_req        (bank_req),
      .maint           (maint),
      .bank_eager_wake (eager_wake),
      .pf_req          (pf_req),
      .pf_event        (pf_event),
      .excl_arm        (excl_arm),
      .pf_idle         (pf_idle),
      .bank_gclk       (bank_gclk),
      .pf_gclk         (pf_gclk),
      .cfg             (cfg),
      .way_off         (maint_way_off),
      .maint_cmd_valid (regs_maint_cmd_valid),
      .maint_busy      (maint_busy),
      .maint_hold      (maint_hold),
      .q_clean_req     (q_clean_req),
      .q_clean_done    (maint_q_clean_done),
      .qreqn           (qreqn),
      .qacceptn        (qacceptn),
      .qdeny           (qdeny),
      .qactive         (qactive),
      .q_state         (q_state),
      .wb_flush        (wb_flush)
  );

  // ---------------------------------------------------------------------------------------
  // Register block: APB4 in pclk, register file in clk; configuration to every unit, error,
  // performance and prefetch events in; maintenance commands to the engine.
  // ---------------------------------------------------------------------------------------
  gib_regs #(
      .CFG(CFG)
  ) u_regs (
      .pclk            (pclk),
      .presetn         (presetn_apb),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .paddr           (paddr),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .pprot           (pprot),
      .pready          (pready),
      .prdata          (prdata),
      .pslverr         (pslverr),
      .irq             (irq),
      .clk             (clk),
      .rst_n           (rst_n_core),
      .cfg             (cfg),
      .bank_err        (bank_err),
      .mem_err         (mem_err),
      .perf            (bank_perf),
      .pwr_mon         (pwr_bank),
      .q_state         (q_state),
      .pf_issued       (pf_inc_issued),
      .pf_useful       (pf_inc_useful),
      .pf_useless      (pf_inc_useless),
      .pf_ev_drop      (pf_inc_dropped),
      .pf_buf_overflow (pf_inc_buf_overflow),
      .vahint_flush    (vahint_flush),
      .vahint_stat     (vahint_stat),
      .bw_ev           (bw_ev),
      .wbatch_stat     (wb_stat),
      .snp_stat        (bank_snp_stat),
      .maint_cmd_valid (regs_maint_cmd_valid),
      .maint_cmd_ready (maint_cmd_ready),
      .maint_cmd_op    (regs_maint_cmd_op),
      .maint_cmd_kind  (regs_maint_cmd_kind),
      .maint_cmd_first (regs_maint_cmd_first),
      .maint_cmd_last  (regs_maint_cmd_last),
      .maint_cmd_bank  (regs_maint_cmd_bank),
      .maint_cmd_set   (regs_maint_cmd_set),
      .maint_cmd_way   (regs_maint_cmd_way),
      .maint_done      (maint_done),
      .maint_done_error(maint_done_error),
      .maint_done_write(maint_done_write),
      .maint_way_off   (maint_way_off),
      .maint_incl      (regs_maint_incl),
      .maint_locked    (maint_locked)
  );

endmodule
