// gib_tb_maint_cov: cover points and way shutdown checks of one bank for the top-level
//   maintenance tests.
//
// Function: bound to every gib_bank (bind below), with hierarchical references into the
//   bank's tag pipeline (tag array write, T4 allocation, merge and fill) and its maintenance
//   step unit (outcome at T4, the held line step's wait). Into gib_tb_maint_obs it writes:
//   the cycles the bank takes and completes a maintenance operation (its gib_maint_if); every
//   install (a tag write of way w whose new entry is valid with another tag than the way held,
//   or into an invalid way) and every allocation reserving a way; and, from its own record of
//   the interface (a shutdown of way w taken: allocation into w forbidden from the next cycle;
//   its done: any install into w forbidden; both until a power-up of w is done), violations of
//   those rules, a fill into the way in between being allowed. Race cover points: a line step
//   at T4 that waits for an MSHR into which a write has merged, a write merging into the MSHR
//   that the held line step waits for, and a fill (prefetch or demand) installed in a way
//   between the shutdown taken and its done. Entry layout: {parity, latency, prefetched, dirty,
//   valid, tag} (tag array).
// Timing: samples at the rising edge of the bank's clock (the values of the cycle that ends).
module gib_tb_maint_cov #(
    parameter  gib_pkg::cfg_t CFG        = gib_pkg::CFG_DATACENTER_NVME,
    parameter  int unsigned   BANK_INDEX = 0,
    localparam int unsigned   WAYS       = CFG.num_ways,
    localparam int unsigned   SET_W      = gib_pkg::cfg_set_w(CFG),
    localparam int unsigned   TAG_W      = gib_pkg::cfg_tag_w(CFG),
    localparam int unsigned   WAY_W      = gib_pkg::cfg_way_w(CFG),
    localparam int unsigned   ENTRY_W    = gib_pkg::cfg_tag_entry_w(CFG)
) (
    // Clock and reset of the bound bank
    input logic                                                                 clk,
    input logic                                                                 rst_n,
    // Maintenance interface of the bank
    input logic                                                                 req_valid,
    input logic                                                                 req_ready,
    input gib_pkg::maint_req_t                                                  req,
    input logic                                                                 done_valid,
    // Tag array write
    input logic                     [                    WAYS-1:0]              wr_en,
    input logic                     [                   SET_W-1:0]              wr_set,
    input logic                     [                    WAYS-1:0][ENTRY_W-1:0] wr_entry,
    input logic                     [                    WAYS-1:0][ENTRY_W-1:0] cur_entry,
    // T4: operation, allocation, merge, fill
    input gib_bank_pkg::op_t                                                    s4_op,
    input logic                                                                 ma_en,
    input logic                                                                 ma_install,
    input logic                     [                   WAY_W-1:0]              ma_way,
    input logic                     [     gib_pkg::MSHR_IDX_W-1:0]              ma_idx,
    input logic                                                                 mm_en,
    input logic                     [     gib_pkg::MSHR_IDX_W-1:0]              mm_idx,
    input logic                                                                 mf_en,
    input logic                                                                 mf_install,
    input logic                                                                 mf_pf,
    input logic                     [                   WAY_W-1:0]              mf_way,
    input logic                     [    gib_pkg::LINE_ADDR_W-1:0]              mf_line,
    // Maintenance step unit: outcome at T4, held line step and its wait
    input gib_bank_pkg::mstep_res_t                                             mres,
    input logic                                                                 st_held,
    input logic                                                                 st_is_line,
    input logic                                                                 st_ln_pend,
    input gib_bank_pkg::wait_e                                                  st_ln_wait,
    input logic                     [gib_bank_pkg::WAIT_IDX_W-1:0]              st_ln_idx
);
  import gib_tb_pkg::gib_tb_maint_obs;

  localparam int unsigned E_VALID = TAG_W;
  localparam int unsigned NM = gib_pkg::MAX_MSHRS;

  logic [WAYS-1:0] nowin_q;  // shutdown taken, power-up not done: no allocation
  logic [WAYS-1:0] off_q;  // shutdown done, power-up not done: no install
  gib_pkg::maint_req_t op_q;  // the operation the bank holds
  logic [NM-1:0] merged_q;  // a write has merged into the MSHR since its allocation
  logic [gib_pkg::LINE_ADDR_W-1:0] line;
  int unsigned mw;
  logic [WAYS-1:0] op_way_oh;
  // The rules in force in this cycle: a power-up's done_valid ends both (the way is on from
  // that cycle), a shutdown's done_valid starts the second
  logic [WAYS-1:0] nowin;
  logic [WAYS-1:0] off;

  always_comb begin
    op_way_oh                      = '0;
    op_way_oh[op_q.way[WAY_W-1:0]] = 1'b1;
    nowin                          = nowin_q;
    off                            = off_q;
    if (done_valid && op_q.scope == gib_pkg::MSCOPE_WAY_SHUTDOWN) off = off | op_way_oh;
    if (done_valid && op_q.scope == gib_pkg::MSCOPE_WAY_POWERUP) begin
      nowin = nowin & ~op_way_oh;
      off   = off & ~op_way_oh;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      nowin_q  <= '0;
      off_q    <= '0;
      merged_q <= '0;
    end else begin
      // Operations of the maintenance interface
      if (req_valid && req_ready) begin
        op_q <= req;
        gib_tb_maint_obs::op_cyc[BANK_INDEX] = gib_tb_maint_obs::cyc;
        if (req.scope == gib_pkg::MSCOPE_WAY_SHUTDOWN) nowin_q[req.way[WAY_W-1:0]] <= 1'b1;
      end
      if (done_valid) begin
        gib_tb_maint_obs::op_done_cyc[BANK_INDEX] = gib_tb_maint_obs::cyc;
        gib_tb_maint_obs::op_dones[BANK_INDEX]++;
        if (op_q.scope == gib_pkg::MSCOPE_WAY_SHUTDOWN) off_q[op_q.way[WAY_W-1:0]] <= 1'b1;
        if (op_q.scope == gib_pkg::MSCOPE_WAY_POWERUP) begin
          off_q[op_q.way[WAY_W-1:0]]   <= 1'b0;
          nowin_q[op_q.way[WAY_W-1:0]] <= 1'b0;
        end
      end
      // Allocations reserving a way
      if (ma_en && ma_install) begin
        gib_tb_maint_obs::resv[BANK_INDEX][ma_way]++;
        if (nowin[ma_way])
          gib_tb_maint_obs::violation($sformatf(
                                      "bank %0d: an allocation reserves way %0d %s",
                                      BANK_INDEX,
                                      ma_way,
                                      off[ma_way] ? "which is shut down" : "being shut down"
                                      ));
      end
      // Installs
      for (int w = 0; w < WAYS; w++) begin
        if (wr_en[w] && wr_entry[w][E_VALID] &&
            (!cur_entry[w][E_VALID] || cur_entry[w][TAG_W-1:0] != wr_entry[w][TAG_W-1:0])) begin
          line = gib_pkg::line_of(
            CFG,
            gib_pkg::LINE_ADDR_W'(wr_entry[w][TAG_W-1:0]),
            gib_pkg::SET_IDX_W'(wr_set),
            gib_pkg::BANK_IDX_W'(BANK_INDEX)
          );
          gib_tb_maint_obs::install(BANK_INDEX, w, longint'(line));
          if (off[w])
            gib_tb_maint_obs::violation(
                $sformatf("bank %0d: line %09h installed in way %0d, shut down", BANK_INDEX, line, w
                ));
          else if (nowin[w] && !(mf_en && 32'(mf_way) == w))
            gib_tb_maint_obs::violation($sformatf(
                                        "bank %0d: line %09h installed in way %0d %s",
                                        BANK_INDEX,
                                        line,
                                        w,
                                        "being shut down, not by a fill"
                                        ));
        end
      end
      // Fills landing in a way being shut down
      if (mf_en && mf_install && s4_op.fill_resp == gib_pkg::RESP_OKAY && nowin[mf_way] &&
          !off[mf_way]) begin
        if (mf_pf) begin
          gib_tb_maint_obs::cov_pf_fill_shutting++;
          gib_tb_maint_obs::pf_fill_shut_lines.push_back(longint'(mf_line));
        end else gib_tb_maint_obs::cov_fill_shutting++;
      end
      // Writes merging into pending MSHRs, against line steps
      mw = 32'(mres.wait_idx[gib_pkg::MSHR_IDX_W-1:0]);
      if (mres.valid && !mres.done && st_is_line && mres.wait_kind == gib_bank_pkg::WAIT_MSHR &&
          merged_q[mw])
        gib_tb_maint_obs::cov_merge_then_step++;
      if (mm_en && s4_op.req.op == gib_pkg::OP_WRITE && st_held && st_is_line && st_ln_pend &&
          st_ln_wait == gib_bank_pkg::WAIT_MSHR &&
          st_ln_idx[gib_pkg::MSHR_IDX_W-1:0] == mm_idx)
        gib_tb_maint_obs::cov_step_then_merge++;
      if (ma_en) merged_q[ma_idx] <= 1'b0;
      if (mm_en && s4_op.req.op == gib_pkg::OP_WRITE) merged_q[mm_idx] <= 1'b1;
    end
  end
endmodule

bind gib_bank gib_tb_maint_cov #(
    .CFG       (CFG),
    .BANK_INDEX(BANK_INDEX)
) u_gib_tb_maint_cov (
    .clk       (clk),
    .rst_n     (rst_n),
    .req_valid (maint_i.req_valid),
    .req_ready (maint_i.req_ready),
    .req       (maint_i.req),
    .done_valid(maint_i.done_valid),
    .wr_en     (u_tag_pipe.u_tag_array.wr_en),
    .wr_set    (u_tag_pipe.u_tag_array.wr_set),
    .wr_entry  (u_tag_pipe.u_tag_array.wr_entry),
    .cur_entry (u_tag_pipe.u_tag_array.cur_entry),
    .s4_op     (u_tag_pipe.u_exec.s4_op),
    .ma_en     (u_tag_pipe.u_exec.ma_en),
    .ma_install(u_tag_pipe.u_exec.ma_install),
    .ma_way    (u_tag_pipe.u_exec.ma_way),
    .ma_idx    (u_tag_pipe.u_exec.ma_idx),
    .mm_en     (u_tag_pipe.u_exec.mm_en),
    .mm_idx    (u_tag_pipe.u_exec.mm_idx),
    .mf_en     (u_tag_pipe.u_exec.mf_en),
    .mf_install(u_tag_pipe.u_exec.mf_install),
    .mf_pf     (u_tag_pipe.u_exec.mf_pf),
    .mf_way    (u_tag_pipe.u_exec.mf_way),
    .mf_line   (u_tag_pipe.u_exec.mf_line),
    .mres      (u_maint.mres),
    .st_held   (u_maint.held_q),
    .st_is_line(u_maint.is_line),
    .st_ln_pend(u_maint.ln_pend_q),
    .st_ln_wait(u_maint.ln_wait_q),
    .st_ln_idx (u_maint.ln_idx_q)
);
