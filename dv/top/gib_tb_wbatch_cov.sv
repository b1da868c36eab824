// gib_tb_wbatch_cov: functional coverage of write-back batching and DRAM self-refresh, bound
// to gib_mem_sr of the design under the top-level testbench.
//
// Function: samples, in each cycle with a drain (the batch state leaving HOLD with a victim held),
//   the trigger as the write-back batching chapter counts it (the first of forced, level, hold
//   time, read; forced split into batching off, quiesce flush and maintenance (a clean running or a
//   maintenance writeback), read into a miss request and a lookup of a held victim), whether the
//   memory was in self-refresh (mem_sr_active) and how many victims were held; in each cycle in
//   which mem_sr_allow rises, whether victims were held (self-refresh entered over held victims); a
//   reset that falls on held victims while the memory is in self-refresh; an eager clean. These are
//   test plan cover points of the feature, observed only and never used as expected values. Read
//   the bins from the coverage database (--coverage-user).
// Latency, handshakes: observes only.
module gib_tb_wbatch_cov #(
    parameter int unsigned NB = 4,
    parameter int unsigned CW = 4
) (
    // Clock and reset of the memory interface
    input logic                  clk,
    input logic                  rst_n,
    // Batch state, triggers and handshake
    input logic                  hold_q,
    input logic                  any_held,
    input logic                  batch_en,
    input logic                  wb_flush,
    input logic                  maint_drain,
    input logic [NB-1:0]         miss_valid,
    input logic [NB-1:0]         vb_probe,
    input logic [NB-1:0]         vb_level,
    input logic [NB-1:0]         vb_forced,
    input logic                  hold_expired,
    input logic                  mem_sr_allow,
    input logic                  mem_sr_active,
    input logic [NB-1:0][CW-1:0] vb_held_cnt,
    input logic [NB-1:0]         eager_inc
);
  localparam int unsigned TR_BATCH_OFF = 0;
  localparam int unsigned TR_FLUSH = 1;
  localparam int unsigned TR_MAINT = 2;
  localparam int unsigned TR_LEVEL = 3;
  localparam int unsigned TR_HOLD = 4;
  localparam int unsigned TR_MISS = 5;
  localparam int unsigned TR_PROBE = 6;
  localparam int unsigned TR_NONE = 7;

  covergroup cg_drain with function sample (int unsigned trigger, bit asleep, int unsigned held);
    cp_trigger: coverpoint trigger {
      bins batch_off = {TR_BATCH_OFF};
      bins flush = {TR_FLUSH};
      bins maint = {TR_MAINT};
      bins level = {TR_LEVEL};
      bins hold = {TR_HOLD};
      bins read_miss = {TR_MISS};
      bins held_lookup = {TR_PROBE};
    }
    cp_dram: coverpoint asleep {bins awake = {0}; bins self_refresh = {1};}
    cp_held: coverpoint held {bins one = {1}; bins several = {[2 : 64]};}
  endgroup

  covergroup cg_allow with function sample (bit held);
    cp_held: coverpoint held {bins none = {0}; bins held = {1};}
  endgroup

  covergroup cg_reset with function sample (bit held_in_sr);
    cp_held_in_sr: coverpoint held_in_sr {bins held_in_self_refresh = {1};}
  endgroup

  covergroup cg_eager with function sample (bit clean);
    cp_clean: coverpoint clean {bins eager_clean = {1};}
  endgroup

  cg_drain     cgd = new();
  cg_allow     cga = new();
  cg_reset     cgr = new();
  cg_eager     cge = new();

  int unsigned trigger;
  int unsigned held_sum;
  logic        allow_prev;
  logic        held_sr_prev;

  always_comb begin
    held_sum = 0;
    for (int unsigned b = 0; b < NB; b++) held_sum += 32'(vb_held_cnt[b]);
    if (!batch_en) trigger = TR_BATCH_OFF;
    else if (wb_flush) trigger = TR_FLUSH;
    else if (maint_drain || (|vb_forced)) trigger = TR_MAINT;
    else if (|vb_level) trigger = TR_LEVEL;
    else if (hold_expired) trigger = TR_HOLD;
    else if (|miss_valid) trigger = TR_MISS;
    else if (|vb_probe) trigger = TR_PROBE;
    else trigger = TR_NONE;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      if (held_sr_prev) cgr.sample(1'b1);
      held_sr_prev <= 1'b0;
      allow_prev   <= 1'b0;
    end else begin
      if (hold_q && any_held && trigger != TR_NONE) cgd.sample(trigger, mem_sr_active, held_sum);
      if (mem_sr_allow && !allow_prev) cga.sample(any_held);
      if (|eager_inc) cge.sample(1'b1);
      held_sr_prev <= any_held && mem_sr_active;
      allow_prev   <= mem_sr_allow;
    end
  end
endmodule

bind gib_mem_sr gib_tb_wbatch_cov #(
    .NB(CFG.num_banks),
    .CW(VbCntW)
) u_gib_tb_wbatch_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .hold_q       (hold_q),
    .any_held     (any_held),
    .batch_en     (wb_cfg.batch_en),
    .wb_flush     (wb_flush),
    .maint_drain  (maint_drain),
    .miss_valid   (miss_valid),
    .vb_probe     (vb_probe),
    .vb_level     (vb_level),
    .vb_forced    (vb_forced),
    .hold_expired (hold_expired_q),
    .mem_sr_allow (mem_sr_allow),
    .mem_sr_active(mem_sr_active),
    .vb_held_cnt  (vb_held_cnt),
    .eager_inc    (eager_inc)
);
