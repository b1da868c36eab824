// gib_bank_rsp_chk: checker of gib_bank_rsp (response buffers), bound to every instance.
//
// Checks: a fill descriptor is pushed only with an entry free (T1 takes a fill only then), and
//   a fill line is written only for a descriptor already pushed, so a descriptor is never
//   written at an entry whose line is written and not yet answered; the registered head
//   decode (target, last flag, memory response, kind of the next target and of the next
//   fill's first target) equals the descriptors at the head pointers whenever those lines are
//   written; the read schedule's copy of the head pointer equals it; a fill target is
//   answered on one channel at a time; control known out of reset.
// Latency, handshakes: observes only.
module gib_bank_rsp_chk #(
    parameter int unsigned FR_DEPTH = 4
) (
    input logic                                         clk,
    input logic                                         rst_n,
    input logic                                         fd_push,
    input logic                                         fl_wr,
    input logic                    [$clog2(FR_DEPTH):0] fdp_q,
    input logic                    [$clog2(FR_DEPTH):0] flp_q,
    input logic                    [$clog2(FR_DEPTH):0] frp_q,
    input logic                    [$clog2(FR_DEPTH):0] frp_s_q,
    input logic                    [$clog2(FR_DEPTH):0] f_used,
    input logic                                         f_head_ok,
    input logic                                         f_next_ok,
    input gib_bank_pkg::mshr_tgt_t                      ftgt_q,
    input gib_bank_pkg::mshr_tgt_t                      c_stay,
    input logic                                         f_last_q,
    input logic                                         l_stay,
    input gib_pkg::axi_resp_e                           f_resp_q,
    input gib_pkg::axi_resp_e                           r_stay,
    input logic                                         fa_wr_q,
    input logic                                         wa_stay,
    input logic                                         fp_wr_q,
    input logic                                         wp_stay,
    input logic                                         f_rd_done,
    input logic                                         f_wr_done,
    input logic                                         rd_take,
    input logic                                         ram_re,
    input logic                                         ram_we
);

  a_fill_room :
  assert property (@(posedge clk) disable iff (!rst_n) fd_push |-> 32'(f_used) < FR_DEPTH)
  else $error("gib_bank_rsp_chk: fill descriptor pushed into a full fill response buffer");

  a_line_after_descriptor :
  assert property (@(posedge clk) disable iff (!rst_n) fl_wr |-> flp_q != fdp_q)
  else $error("gib_bank_rsp_chk: fill line written without its descriptor");

  a_head_decode :
  assert property (@(posedge clk) disable iff (!rst_n)
      f_head_ok |-> ftgt_q == c_stay && f_last_q == l_stay && f_resp_q == r_stay)
  else $error("gib_bank_rsp_chk: registered head decode differs from the descriptors");

  a_next_target_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      f_head_ok && !f_last_q |-> fa_wr_q == wa_stay)
  else $error("gib_bank_rsp_chk: registered kind of the next target differs");

  a_next_fill_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      f_head_ok && f_next_ok |-> fp_wr_q == wp_stay)
  else $error("gib_bank_rsp_chk: registered kind of the next fill's first target differs");

  a_head_copy :
  assert property (@(posedge clk) disable iff (!rst_n) frp_s_q == frp_q)
  else $error("gib_bank_rsp_chk: copy of the fill head pointer differs");

  a_one_answer :
  assert property (@(posedge clk) disable iff (!rst_n) !(f_rd_done && f_wr_done))
  else $error("gib_bank_rsp_chk: one fill target answered on both channels");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {fd_push, fl_wr, f_head_ok, f_rd_done, f_wr_done, rd_take, ram_re, ram_we}
  ))
  else $error("gib_bank_rsp_chk: unknown control");

endmodule

bind gib_bank_rsp gib_bank_rsp_chk #(
    .FR_DEPTH(FR_DEPTH)
) u_gib_bank_rsp_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .fd_push  (fd_push),
    .fl_wr    (fl_wr),
    .fdp_q    (fdp_q),
    .flp_q    (flp_q),
    .frp_q    (frp_q),
    .frp_s_q  (frp_s_q),
    .f_used   (f_used),
    .f_head_ok(f_head_ok),
    .f_next_ok(f_next_ok),
    .ftgt_q   (ftgt_q),
    .c_stay   (c_stay),
    .f_last_q (f_last_q),
    .l_stay   (l_stay),
    .f_resp_q (f_resp_q),
    .r_stay   (r_stay),
    .fa_wr_q  (fa_wr_q),
    .wa_stay  (wa_stay),
    .fp_wr_q  (fp_wr_q),
    .wp_stay  (wp_stay),
    .f_rd_done(f_rd_done),
    .f_wr_done(f_wr_done),
    .rd_take  (rd_take),
    .ram_re   (ram_re),
    .ram_we   (ram_we)
);
