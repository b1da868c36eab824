// gib_tb_atomic_rate_probe: probe of gib_bank's atomics unit for the atomic throughput test.
//
// Function: bound to every gib_bank (bind below). For the bank
//   gib_tb_atomic_rate::watch_bank it records the cycle of every performed atomic (ex_valid
//   with ex_exec at D2: the unit captures the line and computes; the line write follows at
//   A3) with its port, and counts T3 passes of atomic flits, lock entries taken and cycles in
//   which the bank's demand input queue holds a flit (gib_tb_atomic_rate). It also counts the
//   atomic flits waiting to start: one more for each atomic flit the bank accepts, one less at
//   the T3 of a lookup (not a refetch) that takes its lock or answers it (ACT_ATOMIC,
//   ACT_RESP), one more again when T4 turns that pass into a replay; a cycle in which the
//   count is above zero is a backlog cycle (a refetched atomic, after an uncorrectable word, is
//   not counted again: the throughput test injects none). Cycles are counted
//   on the bank's free-running time stamp now (ungated clk), so a gated bank clock does not
//   shorten them. With +atomic_trace_from=C +atomic_trace_len=N it prints, for N cycles from
//   cycle C of the watched bank, one line a cycle: the T3 flit and its decision, the lock
//   entry free flag, response buffer use, D2 execute, A1 hold and A3 write (diagnosis only).
// Timing: samples at the rising edge of the bank's clock.
module gib_tb_atomic_rate_probe #(
    parameter int unsigned BANK_INDEX = 0
) (
    // Clock and reset of the bound bank
    input logic                                        clk,
    input logic                                        rst_n,
    input logic              [    gib_pkg::TIME_W-1:0] now,
    // T3 flit of gib_tag_hazard, lock set, D2 execute of gib_atomic_unit, input queue
    input gib_bank_pkg::op_t                           s3_op,
    input gib_bank_pkg::op_t                           s3_dec,
    input logic                                        lk_free,
    input logic              [                    2:0] hr_count,
    input logic              [                    2:0] hw_count,
    input logic                                        t1_hold,
    input logic                                        wr_en,
    input logic                                        lk_set_en,
    input logic                                        ex_valid,
    input logic                                        ex_exec,
    input logic              [gib_pkg::PORT_IDX_W-1:0] ex_port,
    input logic                                        nq_valid,
    // Atomic flit accepted by the bank; T4 pass with its T3 action and its final action
    input logic                                        in_atomic,
    input gib_bank_pkg::op_t                           s4_op,
    input gib_bank_pkg::op_t                           d1_op
);
  // An atomic lookup (not a refetch) of a pipeline stage
  function automatic bit atomic_new(gib_bank_pkg::op_t o);
    return o.valid && o.src == gib_bank_pkg::SRC_NEW && o.req.op == gib_pkg::OP_ATOMIC;
  endfunction
  function automatic bit starts(gib_bank_pkg::act_e a);
    return a == gib_bank_pkg::ACT_ATOMIC || a == gib_bank_pkg::ACT_RESP;
  endfunction

  logic   [gib_pkg::TIME_W-1:0] last_now;
  bit                           started = 1'b0;
  longint                       trace_from;
  longint                       trace_len;
  initial begin
    if (!$value$plusargs("atomic_trace_from=%d", trace_from)) trace_from = -1;
    if (!$value$plusargs("atomic_trace_len=%d", trace_len)) trace_len = 0;
  end

  always @(posedge clk) begin
    if (BANK_INDEX == gib_tb_pkg::gib_tb_atomic_rate::watch_bank) begin
      // cycles of clk since the last edge of the bank's clock (the stamp wraps at 2^TIME_W)
      if (started) begin
        gib_tb_pkg::gib_tb_atomic_rate::cycles += longint'(gib_pkg::TIME_W'(now - last_now));
        // the cycle that ends at this edge: atomics waiting at its start, or arriving in it
        if (rst_n && (gib_tb_pkg::gib_tb_atomic_rate::waiting > 0 || in_atomic))
          gib_tb_pkg::gib_tb_atomic_rate::backlog += longint'(gib_pkg::TIME_W'(now - last_now));
      end
      started  = 1'b1;
      last_now = now;
      if (rst_n) begin
        // atomics waiting to start at the start of the next cycle
        if (in_atomic) gib_tb_pkg::gib_tb_atomic_rate::waiting++;
        if (atomic_new(s3_op) && starts(s3_dec.act)) gib_tb_pkg::gib_tb_atomic_rate::waiting--;
        if (atomic_new(s4_op) && starts(s4_op.act) && d1_op.act == gib_bank_pkg::ACT_REPLAY)
          gib_tb_pkg::gib_tb_atomic_rate::waiting++;
        if (ex_valid && ex_exec && gib_tb_pkg::gib_tb_atomic_rate::record) begin
          gib_tb_pkg::gib_tb_atomic_rate::exec_bl.push_back(
              gib_tb_pkg::gib_tb_atomic_rate::backlog);
          gib_tb_pkg::gib_tb_atomic_rate::exec_cyc.push_back(
              gib_tb_pkg::gib_tb_atomic_rate::cycles);
          gib_tb_pkg::gib_tb_atomic_rate::exec_port.push_back(int'(ex_port));
        end
        if (s3_op.valid && s3_op.req.op == gib_pkg::OP_ATOMIC)
          gib_tb_pkg::gib_tb_atomic_rate::t3_passes++;
        if (lk_set_en) gib_tb_pkg::gib_tb_atomic_rate::locks++;
        if (nq_valid) gib_tb_pkg::gib_tb_atomic_rate::nq_busy++;
        if (trace_from >= 0 && gib_tb_pkg::gib_tb_atomic_rate::cycles >= trace_from &&
            gib_tb_pkg::gib_tb_atomic_rate::cycles < trace_from + trace_len)
          $display(
              "atomic bank %0d cycle %0d: nq %b T3 %b %s src %0d set %0d -> %s %s lk_free %b",
              BANK_INDEX,
              gib_tb_pkg::gib_tb_atomic_rate::cycles,
              nq_valid,
              s3_op.valid,
              s3_op.req.op.name(),
              s3_op.src,
              s3_op.set,
              s3_dec.act.name(),
              s3_dec.wait_kind.name(),
              lk_free,
              " hr %0d hw %0d ex %b hold %b wr %b",
              hr_count,
              hw_count,
              ex_valid && ex_exec,
              t1_hold,
              wr_en
          );
      end
    end
  end
endmodule

bind gib_bank gib_tb_atomic_rate_probe #(
    .BANK_INDEX(BANK_INDEX)
) u_gib_tb_atomic_rate_probe (
    .clk      (clk),
    .rst_n    (rst_n),
    .now      (now),
    .s3_op    (u_tag_pipe.u_hazard.s3_op),
    .s3_dec   (u_tag_pipe.u_hazard.s3_dec),
    .lk_free  (u_tag_pipe.u_hazard.at_lk_free),
    .hr_count (3'(u_tag_pipe.u_hazard.hr_count)),
    .hw_count (3'(u_tag_pipe.u_hazard.hw_count)),
    .t1_hold  (at_t1_hold),
    .wr_en    (at_wr_en),
    .lk_set_en(at_lk_set_en),
    .ex_valid (ex_valid),
    .ex_exec  (ex_exec),
    .ex_port  (ex_req.port),
    .nq_valid (nq_valid),
    .in_atomic(req_i.valid && req_i.flit.op == gib_pkg::OP_ATOMIC),
    .s4_op    (u_tag_pipe.s4_q),
    .d1_op    (u_tag_pipe.d1_op)
);
