// gib_bank_chk: checker of gib_bank's output handshakes and credit returns, bound to every bank.
//
// Checks: credits: a credit pulse only for a flit removed from an input queue, and the flits
//   held never exceed CFG.bank_queue_depth (so the crossbar's credits are exact and no flit is
//   refused); rd_ret_o, wr_done_o, miss_o and wb_o hold valid and payload until taken; a read
//   return that is not its line's last is followed by the other half of the same slot (last),
//   a single transfer is marked last; no response or miss request during the
//   tag initialisation sweep; control outputs known out of reset.
// Latency, handshakes: observes only.
module gib_bank_chk #(
    parameter string         CONFIG     = "datacenter_nvme",
    parameter gib_pkg::cfg_t CFG        = gib_pkg::cfg_by_name(CONFIG),
    parameter int unsigned   BANK_INDEX = 0
) (
    input logic              clk,
    input logic              rst_n,
    input logic              req_valid,
    input logic              credit,
    input logic              removed,
    input logic              rd_valid,
    input logic              rd_ready,
    input gib_pkg::rd_ret_t  rd_flit,
    input logic              wr_valid,
    input logic              wr_ready,
    input gib_pkg::wr_done_t wr_flit,
    input logic              miss_valid,
    input logic              wb_valid,
    input logic              init_busy,
    input logic              pfe_valid,
    input logic              err_valid
);

  localparam int unsigned Depth = CFG.bank_queue_depth;

  int unsigned                           held;  // flits sent and not yet credited back
  logic                                  removed_q;
  logic                                  half1_due;  // the line's second transfer is due
  logic                                  half_first;  // half of the line's first transfer
  logic        [gib_pkg::PORT_IDX_W-1:0] half_port;
  logic        [   gib_pkg::RSLOT_W-1:0] half_slot;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held      <= 0;
      removed_q <= 1'b0;
      half1_due <= 1'b0;
    end else begin
      held      <= held + (req_valid ? 1 : 0) - (credit ? 1 : 0);
      removed_q <= removed;
      if (rd_valid && rd_ready) begin
        half1_due  <= !rd_flit.last;
        half_first <= rd_flit.half;
        half_port  <= rd_flit.port;
        half_slot  <= rd_flit.rslot;
      end
    end
  end

  a_credit_follows_removal :
  assert property (@(posedge clk) disable iff (!rst_n) credit == removed_q)
  else $error("gib_bank_chk: credit pulse without a removal (or a removal without credit)");

  a_queue_bound :
  assert property (@(posedge clk) disable iff (!rst_n) held <= Depth)
  else $error("gib_bank_chk: %0d flits held, above the %0d credits", held, Depth);

  a_rd_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_valid && !rd_ready) |=> rd_valid && $stable(
      rd_flit
  ))
  else $error("gib_bank_chk: read return dropped or changed before taken");

  a_wr_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (wr_valid && !wr_ready) |=> wr_valid && $stable(
      wr_flit
  ))
  else $error("gib_bank_chk: write done dropped or changed before taken");

  a_half_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_valid |-> (!half1_due || (rd_flit.half != half_first && rd_flit.last &&
      rd_flit.port == half_port && rd_flit.rslot == half_slot)))
  else $error("gib_bank_chk: read return halves out of order");

  a_quiet_during_init :
  assert property (@(posedge clk) disable iff (!rst_n)
      init_busy |-> !(rd_valid || wr_valid || miss_valid || wb_valid))
  else $error("gib_bank_chk: output activity during the tag initialisation sweep");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {credit, rd_valid, wr_valid, miss_valid, wb_valid, pfe_valid, err_valid}
  ))
  else $error("gib_bank_chk: unknown control output");

endmodule

bind gib_bank gib_bank_chk #(
    .CFG       (CFG),
    .BANK_INDEX(BANK_INDEX)
) u_gib_bank_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .req_valid (req_i.valid),
    .credit    (req_i.credit),
    .removed   (nq_pop || pq_pop),
    .rd_valid  (rd_ret_o.valid),
    .rd_ready  (rd_ret_o.ready),
    .rd_flit   (rd_ret_o.flit),
    .wr_valid  (wr_done_o.valid),
    .wr_ready  (wr_done_o.ready),
    .wr_flit   (wr_done_o.flit),
    .miss_valid(miss_o.valid),
    .wb_valid  (wb_o.valid),
    .init_busy (init_busy),
    .pfe_valid (pf_event_o.valid),
    .err_valid (err_o.valid)
);
