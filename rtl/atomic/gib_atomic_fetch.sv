// gib_atomic_fetch: atomic fetch table of one bank (atomics and exclusives unit).
//
// Function: one entry per write data buffer entry (CFG.wdb_entries), indexed by the wdb_idx
//   that an atomic keeps from bank entry until it is answered. An atomic that misses allocates
//   an MSHR with no target and replays until its release; its entry goes idle -> fetching
//   (MSHR, line; the set is the line's) at the allocation's T4 (al_en), fetching -> ready
//   (installed way) or failed (memory error, line not installed) at the T4 of the fill that
//   releases that MSHR
//   (fr_en), and back to idle when the write data buffer entry is freed (fe_en, D2 of the
//   atomic's final pass). A ready entry locks its line for every request but its own atomic
//   (q_locked) and keeps its way out of victim selection (vx_ways), so the fetched line is
//   the atomic's until it executes (q_locked_idx names the entry; rel_vec pulses when a ready
//   entry goes idle, held_vec is the ready entries: a request replayed on the lock waits for
//   that release); q_failed tells the atomic at T3 that its fetch failed,
//   q_ready that its line was fetched for it (the bank counts that flit's miss only).
// Latency: updates at the clock edge; queries combinational from the entries.
// Handshakes: none.
module gib_atomic_fetch #(
    parameter string         CONFIG = "datacenter_nvme",
    parameter gib_pkg::cfg_t CFG    = gib_pkg::cfg_by_name(CONFIG)
) (
    // Clock and reset
    input  logic                               clk,
    input  logic                               rst_n,
    // Allocation by an atomic (T4)
    input  logic                               al_en,
    input  logic [     gib_pkg::WDB_IDX_W-1:0] al_wdb,
    input  logic [    gib_pkg::MSHR_IDX_W-1:0] al_mshr,
    input  logic [   gib_pkg::LINE_ADDR_W-1:0] al_line,
    // Fill release (T4 of the fill)
    input  logic                               fr_en,
    input  logic [    gib_pkg::MSHR_IDX_W-1:0] fr_mshr,
    input  logic                               fr_err,
    input  logic [           CFG.num_ways-1:0] fr_way_oh,
    // Write data buffer entry freed (D2)
    input  logic                               fe_en,
    input  logic [     gib_pkg::WDB_IDX_W-1:0] fe_wdb,
    // T3 query
    input  logic [   gib_pkg::LINE_ADDR_W-1:0] q_line,
    input  logic                               q_is_atomic,
    input  logic [     gib_pkg::WDB_IDX_W-1:0] q_wdb,
    output logic                               q_locked,
    output logic [     gib_pkg::WDB_IDX_W-1:0] q_locked_idx,
    output logic                               q_failed,
    output logic                               q_ready,
    // T4 victim exclusion
    input  logic [gib_pkg::cfg_set_w(CFG)-1:0] vx_set,
    output logic [           CFG.num_ways-1:0] vx_ways,
    // Lock release (a ready entry freed this cycle) and the ready entries
    output logic [        CFG.wdb_entries-1:0] rel_vec,
    output logic [        CFG.wdb_entries-1:0] held_vec,
    // Status
    output logic                               busy
);

  import gib_pkg::*;

  localparam int unsigned N = CFG.wdb_entries;
  localparam int unsigned IdxW = $clog2(CFG.wdb_entries);
  localparam int unsigned SetW = cfg_set_w(CFG);
  localparam int unsigned Ways = CFG.num_ways;
  localparam int unsigned WayW = cfg_way_w(CFG);

  if (!cfg_check(CFG)) begin : g_cfg_check
    $error("gib_atomic_fetch: illegal configuration");
  end

  typedef enum logic [1:0] {
    FA_IDLE  = 2'd0,
    FA_FETCH = 2'd1,  // MSHR allocated, waiting for its fill
    FA_READY = 2'd2,  // line installed, locked for its atomic
    FA_FAIL  = 2'd3   // fill answered with a memory error
  } fa_state_e;

  fa_state_e [   N-1:0]                  st_q;
  logic      [   N-1:0][ MSHR_IDX_W-1:0] mshr_q;
  logic      [   N-1:0][LINE_ADDR_W-1:0] line_q;
  logic      [   N-1:0][       WayW-1:0] way_q;  // installed way, as an index
  logic      [WayW-1:0]                  fr_way;

  // Index of the installed way (one-hot input)
  always_comb begin
    fr_way = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      if (fr_way_oh[w]) fr_way = fr_way | WayW'(w);
    end
  end

  // State: fill release, then allocation, then free (the last wins; they never name one entry
  // in one cycle, since one pass is in T4 and the freeing pass is in D2)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned i = 0; i < N; i++) st_q[i] <= FA_IDLE;
    end else begin
      for (int unsigned i = 0; i < N; i++) begin
        if (fr_en && st_q[i] == FA_FETCH && mshr_q[i] == fr_mshr) begin
          st_q[i] <= fr_err ? FA_FAIL : FA_READY;
        end
        if (al_en && al_wdb[IdxW-1:0] == IdxW'(i)) st_q[i] <= FA_FETCH;
        if (fe_en && fe_wdb[IdxW-1:0] == IdxW'(i)) st_q[i] <= FA_IDLE;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < N; i++) begin
      if (al_en && al_wdb[IdxW-1:0] == IdxW'(i)) begin
        mshr_q[i] <= al_mshr;
        line_q[i] <= al_line;
      end
      if (fr_en && st_q[i] == FA_FETCH && mshr_q[i] == fr_mshr) way_q[i] <= fr_way;
    end
  end

  // One ready entry per line (a ready line is locked for every other atomic, so no second
  // atomic of the line allocates): the OR of the matching indices is the index
  always_comb begin
    q_locked     = 1'b0;
    q_locked_idx = '0;
    q_failed     = 1'b0;
    q_ready      = 1'b0;
    vx_ways      = '0;
    busy         = 1'b0;
    for (int unsigned i = 0; i < N; i++) begin
      if (st_q[i] == FA_READY && line_q[i] == q_line &&
          !(q_is_atomic && q_wdb[IdxW-1:0] == IdxW'(i))) begin
        q_locked     = 1'b1;
        q_locked_idx = q_locked_idx | WDB_IDX_W'(i);
      end
      if (q_is_atomic && q_wdb[IdxW-1:0] == IdxW'(i) && st_q[i] == FA_FAIL) q_failed = 1'b1;
      if (q_is_atomic && q_wdb[IdxW-1:0] == IdxW'(i) && st_q[i] == FA_READY) q_ready = 1'b1;
      if (st_q[i] == FA_READY && SetW'(set_of(CFG, line_q[i])) == vx_set) begin
        vx_ways = vx_ways | (Ways'(1'b1) << way_q[i]);
      end
      if (st_q[i] != FA_IDLE) busy = 1'b1;
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < N; i++) begin
      held_vec[i] = (st_q[i] == FA_READY);
      rel_vec[i]  = held_vec[i] && fe_en && (fe_wdb[IdxW-1:0] == IdxW'(i));
    end
  end

  // Index bits above this configuration's buffer size are zero
  logic unused;
  assign unused = ^{al_wdb, fe_wdb, q_wdb};

endmodule
