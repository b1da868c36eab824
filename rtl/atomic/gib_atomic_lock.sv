// gib_atomic_lock: line lock entries of one bank's atomics (atomics and exclusives unit).
//
// Function: LOCK_ENTRIES entries of {line, set, way} in flops. An atomic that executes takes
//   the lowest free entry at its T3 (set_en; set_idx names it); the entry is released by a
//   bit of free_mask (the atomic turned into a replay at T4, was not performed at D2, or its
//   write was staged at A3). cmp_line reports whether a line is locked and by which entry
//   (T3 hazard check, and the entry a replayed request waits for); vx_set gives the locked
//   ways of a set (T4 victim selection excludes them); rd_idx reads an entry's set and way
//   (the write of the atomic). No line is locked twice: the T3 check replays an atomic whose
//   line is locked.
// Latency: set and release take effect at the clock edge; compare and read ports are
//   combinational from the entries.
// Handshakes: set_en only while free_any (checked by the bound checker).
module gib_atomic_lock #(
    parameter  string         CONFIG       = "datacenter_nvme",
    parameter  gib_pkg::cfg_t CFG          = gib_pkg::cfg_by_name(CONFIG),
    parameter  int unsigned   LOCK_ENTRIES = 2,
    localparam int unsigned   LK_IDX_W     = (LOCK_ENTRIES > 1) ? $clog2(LOCK_ENTRIES) : 1
) (
    // Clock and reset
    input  logic                               clk,
    input  logic                               rst_n,
    // Set at T3
    input  logic                               set_en,
    input  logic [   gib_pkg::LINE_ADDR_W-1:0] set_line,
    input  logic [gib_pkg::cfg_set_w(CFG)-1:0] set_set,
    input  logic [           CFG.num_ways-1:0] set_way_oh,
    output logic [               LK_IDX_W-1:0] set_idx,
    output logic                               free_any,
    // Release (any entries, one cycle)
    input  logic [           LOCK_ENTRIES-1:0] free_mask,
    // T3 compare
    input  logic [   gib_pkg::LINE_ADDR_W-1:0] cmp_line,
    output logic                               cmp_hit,
    output logic [               LK_IDX_W-1:0] cmp_idx,
    // T4 locked ways of a set
    input  logic [gib_pkg::cfg_set_w(CFG)-1:0] vx_set,
    output logic [           CFG.num_ways-1:0] vx_ways,
    // Entry read (the atomic's write)
    input  logic [               LK_IDX_W-1:0] rd_idx,
    output logic [gib_pkg::cfg_set_w(CFG)-1:0] rd_set,
    output logic [           CFG.num_ways-1:0] rd_way_oh,
    // Status
    output logic [           LOCK_ENTRIES-1:0] held
);

  import gib_pkg::*;

  localparam int unsigned N = LOCK_ENTRIES;
  localparam int unsigned SetW = cfg_set_w(CFG);
  localparam int unsigned Ways = CFG.num_ways;

  if (!cfg_check(CFG) || (N < 1) || (N > 4)) begin : g_cfg_check
    $error("gib_atomic_lock: illegal configuration or LOCK_ENTRIES outside 1 to 4");
  end

  logic [N-1:0]                  valid_q;
  logic [N-1:0][LINE_ADDR_W-1:0] line_q;
  logic [N-1:0][       SetW-1:0] set_q;
  logic [N-1:0][       Ways-1:0] way_q;
  logic [N-1:0]                  set_oh;
  logic                          found;

  gib_prio_enc #(
      .N(N)
  ) u_free (
      .in    (~valid_q),
      .found (found),
      .idx   (set_idx),
      .onehot(set_oh)
  );

  assign free_any = found;
  assign held     = valid_q;

  // Release before set: an entry released in this cycle is not the free entry taken (it was
  // held, so the encoder did not pick it)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= (valid_q & ~free_mask) | (set_en ? set_oh : '0);
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned i = 0; i < N; i++) begin
      if (set_en && set_oh[i]) begin
        line_q[i] <= set_line;
        set_q[i]  <= set_set;
        way_q[i]  <= set_way_oh;
      end
    end
  end

  // A line is held by at most one entry, so the OR of the matching indices is the index
  always_comb begin
    cmp_hit = 1'b0;
    cmp_idx = '0;
    vx_ways = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (valid_q[i] && line_q[i] == cmp_line) begin
        cmp_hit = 1'b1;
        cmp_idx = cmp_idx | LK_IDX_W'(i);
      end
      if (valid_q[i] && set_q[i] == vx_set) vx_ways = vx_ways | way_q[i];
    end
  end

  always_comb begin
    rd_set    = '0;
    rd_way_oh = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (LK_IDX_W'(i) == rd_idx) begin
        rd_set    = set_q[i];
        rd_way_oh = way_q[i];
      end
    end
  end

endmodule
