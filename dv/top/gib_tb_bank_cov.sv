// gib_tb_bank_cov: functional coverage of the bank tag pipeline outcomes, bound to every
// gib_tag_pipe of the design under the top-level testbench.
//
// Function: samples, once per cycle with a valid operation at T4: the source and request
//   kind; the final T4 action (hit read, hit write, merge as secondary target, miss allocation,
//   full-line write install, replay, drop, response only, fill, scrub); the replay cause (the
//   wait condition recorded by the replay rule); the victim of an allocation (invalid, clean or
//   dirty way); the response of a fill; the demand outcome by request kind (read or write:
//   hit, miss, no-allocate read, merge, full-line write, replay); the bank index. These are
//   test plan cover points for tag pipeline outcomes, victims and fills, observed only and
//   never used as expected values. Read the bins from the coverage database (--coverage-user).
// Latency, handshakes: observes only.
module gib_tb_bank_cov #(
    parameter int unsigned BANK_INDEX = 0
) (
    // Clock and reset of the bound tag pipeline
    input logic                clk,
    input logic                rst_n,
    // T4 operation and its final action
    input logic                s4_valid,
    input gib_bank_pkg::src_e  s4_src,
    input gib_pkg::op_e        s4_op,
    input gib_bank_pkg::act_e  s4_act,
    input gib_bank_pkg::wait_e s4_wait,
    input gib_pkg::axi_resp_e  s4_fill_resp,
    // Allocation: executed, installs a line, and the victim way's state
    input logic                go4,
    input logic                install4,
    input logic                v_valid,
    input logic                v_dirty
);
  import gib_bank_pkg::*;

  localparam int unsigned NOT_REPLAY = 8;  // replay cause of an op that does not replay
  localparam int unsigned NOT_FILL = 4;  // fill response of an op that is not a fill
  localparam int unsigned VICT_NONE = 0;  // no victim taken this cycle
  localparam int unsigned VICT_INVALID = 1;
  localparam int unsigned VICT_CLEAN = 2;
  localparam int unsigned VICT_DIRTY = 3;
  // Demand outcomes (cp_outcome)
  localparam int unsigned OUT_OTHER = 0;
  localparam int unsigned OUT_READ_HIT = 1;
  localparam int unsigned OUT_READ_MISS = 2;
  localparam int unsigned OUT_READ_NOALLOC = 3;
  localparam int unsigned OUT_READ_MERGE = 4;
  localparam int unsigned OUT_READ_REPLAY = 5;
  localparam int unsigned OUT_WRITE_HIT = 6;
  localparam int unsigned OUT_WRITE_MISS = 7;
  localparam int unsigned OUT_WRITE_FULL = 8;
  localparam int unsigned OUT_WRITE_MERGE = 9;
  localparam int unsigned OUT_WRITE_REPLAY = 10;

  covergroup cg_t4 with function sample (
      int unsigned bank,
      int unsigned src,
      int unsigned op,
      int unsigned act,
      int unsigned replay,
      int unsigned victim,
      int unsigned fill_resp,
      int unsigned outcome
  );
    cp_bank: coverpoint bank {bins b[] = {[0 : 3]};}
    cp_src: coverpoint src {
      bins demand = {SRC_NEW};
      bins prefetch = {SRC_PF};
      bins fill = {SRC_FILL};
      bins scrub = {SRC_SCRUB};
      bins refetch = {SRC_REFETCH};
    }
    cp_op: coverpoint op {
      bins read = {gib_pkg::OP_READ};
      bins write = {gib_pkg::OP_WRITE};
      bins atomic = {gib_pkg::OP_ATOMIC};
      bins excl_read = {gib_pkg::OP_EXCL_READ};
      bins excl_write = {gib_pkg::OP_EXCL_WRITE};
      bins prefetch = {gib_pkg::OP_PREFETCH};
    }
    cp_act: coverpoint act {
      bins hit_read = {ACT_HIT_READ};
      bins hit_write = {ACT_HIT_WRITE};
      bins merge = {ACT_MERGE};
      bins miss_alloc = {ACT_ALLOC};
      bins full_line_write = {ACT_FULL_WR};
      bins replay = {ACT_REPLAY};
      bins drop = {ACT_DROP};
      bins resp_only = {ACT_RESP};
      bins fill = {ACT_FILL};
      bins scrub = {ACT_SCRUB};
    }
    cp_replay: coverpoint replay {
      bins set_or_lock = {WAIT_NONE, WAIT_REFETCH};  // stale tag read, refetch lock
      bins mshr_line = {WAIT_MSHR};
      bins mshr_full = {WAIT_MSHR_ANY};
      bins victim_line = {WAIT_VB};
      bins victim_full = {WAIT_VB_ANY};
      bins behind_entry = {WAIT_ENTRY};
      bins rsp_full = {WAIT_RSP};
      bins ways_reserved = {WAIT_FILL};
      ignore_bins not_replay = {NOT_REPLAY};
    }
    cp_victim: coverpoint victim {
      bins invalid = {VICT_INVALID};
      bins clean = {VICT_CLEAN};
      bins dirty = {VICT_DIRTY};
      ignore_bins none = {VICT_NONE};
    }
    cp_fill_resp: coverpoint fill_resp {
      bins okay = {gib_pkg::RESP_OKAY};
      bins slverr = {gib_pkg::RESP_SLVERR};
      bins decerr = {gib_pkg::RESP_DECERR};
      ignore_bins not_fill = {NOT_FILL};
    }
    // Demand outcomes by request kind (op x action, only the pairs that can occur)
    cp_outcome: coverpoint outcome {
      bins read_hit = {OUT_READ_HIT};
      bins read_miss = {OUT_READ_MISS};
      bins read_no_alloc = {OUT_READ_NOALLOC};
      bins read_merge = {OUT_READ_MERGE};
      bins read_replay = {OUT_READ_REPLAY};
      bins write_hit = {OUT_WRITE_HIT};
      bins write_miss = {OUT_WRITE_MISS};
      bins write_full_line = {OUT_WRITE_FULL};
      bins write_merge = {OUT_WRITE_MERGE};
      bins write_replay = {OUT_WRITE_REPLAY};
      ignore_bins other = {OUT_OTHER};
    }
    x_bank_act: cross cp_bank, cp_act;
    x_bank_victim: cross cp_bank, cp_victim;
    x_bank_replay: cross cp_bank, cp_replay;
  endgroup

  cg_t4        cg = new();

  int unsigned victim_kind;
  int unsigned replay_cause;
  int unsigned fill_resp_code;
  int unsigned demand_outcome;

  always_comb begin
    victim_kind = VICT_NONE;
    if (go4 && install4 && (s4_act == ACT_ALLOC || s4_act == ACT_FULL_WR)) begin
      if (!v_valid) victim_kind = VICT_INVALID;
      else if (v_dirty) victim_kind = VICT_DIRTY;
      else victim_kind = VICT_CLEAN;
    end
    replay_cause   = (s4_act == ACT_REPLAY) ? 32'(s4_wait) : NOT_REPLAY;
    fill_resp_code = (s4_act == ACT_FILL) ? 32'(s4_fill_resp) : NOT_FILL;
  end

  always_comb begin
    demand_outcome = OUT_OTHER;
    if (s4_src == SRC_NEW && s4_op == gib_pkg::OP_READ) begin
      case (s4_act)
        ACT_HIT_READ: demand_outcome = OUT_READ_HIT;
        ACT_ALLOC:    demand_outcome = install4 ? OUT_READ_MISS : OUT_READ_NOALLOC;
        ACT_MERGE:    demand_outcome = OUT_READ_MERGE;
        ACT_REPLAY:   demand_outcome = OUT_READ_REPLAY;
        default:      demand_outcome = OUT_OTHER;
      endcase
    end else if (s4_src == SRC_NEW && s4_op == gib_pkg::OP_WRITE) begin
      case (s4_act)
        ACT_HIT_WRITE: demand_outcome = OUT_WRITE_HIT;
        ACT_ALLOC:     demand_outcome = OUT_WRITE_MISS;
        ACT_FULL_WR:   demand_outcome = OUT_WRITE_FULL;
        ACT_MERGE:     demand_outcome = OUT_WRITE_MERGE;
        ACT_REPLAY:    demand_outcome = OUT_WRITE_REPLAY;
        default:       demand_outcome = OUT_OTHER;
      endcase
    end
  end

  always @(posedge clk) begin
    if (rst_n && s4_valid) begin
      cg.sample(BANK_INDEX, 32'(s4_src), 32'(s4_op), 32'(s4_act), replay_cause, victim_kind,
                fill_resp_code, demand_outcome);
    end
  end
endmodule

bind gib_tag_pipe gib_tb_bank_cov #(
    .BANK_INDEX(BANK_INDEX)
) u_gib_tb_bank_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .s4_valid    (s4_q.valid),
    .s4_src      (s4_q.src),
    .s4_op       (s4_q.req.op),
    .s4_act      (s4_x.act),
    .s4_wait     (s4_x.wait_kind),
    .s4_fill_resp(s4_q.fill_resp),
    .go4         (go4),
    .install4    (install4),
    .v_valid     (v_valid),
    .v_dirty     (v_dirty)
);
