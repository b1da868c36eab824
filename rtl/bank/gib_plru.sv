// gib_plru: tree pseudo-LRU state of one bank (ways-1 bits a set, in flops) and victim select.
//
// Function: node n of the heap-ordered tree has children 2n+1 (left) and 2n+2 (right); way w is
//   leaf ways-1+w. A node bit 0 points the victim walk left, 1 right. Victim: the lowest
//   allowed invalid way if there is one, else the tree walk, which follows the node bits but
//   turns to the other child when the pointed subtree holds no allowed way. Update: MRU
//   insertion points every node on the way's path away from it; LRU insertion points them
//   toward it (the way becomes the next victim of its subtree walk).
// Latency: victim combinational from sel_set and the state; update at the clock edge.
// Handshakes: none. found is low when allow is zero.
module gib_plru #(
    parameter string         CONFIG = "datacenter_nvme",
    parameter gib_pkg::cfg_t CFG    = gib_pkg::cfg_by_name(CONFIG)
) (
    // Clock and reset
    input  logic                               clk,
    input  logic                               rst_n,
    // Victim selection (T4)
    input  logic [gib_pkg::cfg_set_w(CFG)-1:0] sel_set,
    input  logic [           CFG.num_ways-1:0] allow,
    input  logic [           CFG.num_ways-1:0] invalid,
    output logic                               found,
    output logic [           CFG.num_ways-1:0] victim_oh,
    // Update (T4)
    input  logic                               upd_en,
    input  logic [gib_pkg::cfg_set_w(CFG)-1:0] upd_set,
    input  logic [gib_pkg::cfg_way_w(CFG)-1:0] upd_way,
    input  logic                               upd_mru
);

  localparam int unsigned Ways = CFG.num_ways;
  localparam int unsigned Sets = CFG.sets_per_bank;
  localparam int unsigned WayW = gib_pkg::cfg_way_w(CFG);
  localparam int unsigned Nodes = Ways - 1;
  localparam int unsigned Levels = $clog2(Ways);
  localparam int unsigned NodeW = $clog2(2 * Ways);

  if (!gib_pkg::cfg_check(CFG)) begin : g_cfg_check
    $error("gib_plru: illegal configuration");
  end

  logic [  Sets-1:0][Nodes-1:0] state_q;
  logic [ Nodes-1:0]            cur;
  logic [ Nodes-1:0]            upd_cur;
  logic [ Nodes-1:0]            upd_next;
  logic [2*Ways-2:0]            any_allow;  // per tree node: its subtree holds an allowed way
  logic [  Ways-1:0]            inv_allow;
  logic [  Ways-1:0]            first_inv_oh;
  logic                         inv_found;
  logic [  Ways-1:0]            walk_oh;

  assign cur     = state_q[sel_set];
  assign upd_cur = state_q[upd_set];

  // Subtree reductions, leaves first
  always_comb begin
    any_allow = '0;
    for (int unsigned w = 0; w < Ways; w++) begin
      any_allow[Nodes+w] = allow[w];
    end
    for (int n = int'(Nodes) - 1; n >= 0; n--) begin
      any_allow[n] = any_allow[2*n+1] | any_allow[2*n+2];
    end
  end

  // Tree walk: one level per iteration, a mux chain of Levels steps
  always_comb begin
    logic [NodeW-1:0] node;
    logic [NodeW-1:0] left;
    logic [NodeW-1:0] right;
    node = '0;
    for (int unsigned l = 0; l < Levels; l++) begin
      left  = NodeW'(2 * node + 1);
      right = NodeW'(2 * node + 2);
      if (cur[node[WayW-1:0]]) begin
        node = any_allow[right] ? right : left;
      end else begin
        node = any_allow[left] ? left : right;
      end
    end
    walk_oh                            = '0;
    walk_oh[WayW'(node-NodeW'(Nodes))] = 1'b1;
  end

  assign inv_allow = invalid & allow;

  logic [((Ways > 1) ? $clog2(Ways) : 1)-1:0] first_inv_idx;
  gib_prio_enc #(
      .N(Ways)
  ) u_first_inv (
      .in    (inv_allow),
      .found (inv_found),
      .idx   (first_inv_idx),
      .onehot(first_inv_oh)
  );

  assign found     = |allow;
  assign victim_oh = inv_found ? first_inv_oh : walk_oh;

  // Path update: each ancestor of the leaf points away from it (MRU) or toward it (LRU)
  always_comb begin
    logic [NodeW-1:0] node;
    logic [NodeW-1:0] parent;
    logic             is_right;
    upd_next = upd_cur;
    node     = NodeW'(Nodes) + NodeW'(upd_way);
    for (int unsigned l = 0; l < Levels; l++) begin
      parent                     = (node - NodeW'(1'b1)) >> 1;
      is_right                   = !node[0];
      upd_next[parent[WayW-1:0]] = upd_mru ? !is_right : is_right;
      node                       = parent;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= '0;
    end else if (upd_en) begin
      state_q[upd_set] <= upd_next;
    end
  end

  // Status outputs of common cells that this module does not need
  logic unused_cell_outputs;
  assign unused_cell_outputs = ^{first_inv_idx};

endmodule
