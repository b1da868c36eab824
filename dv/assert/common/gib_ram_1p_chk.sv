// gib_ram_1p_chk: access rules of gib_ram_1p, bound to every instance.
//
// Checks: an access (ce) only while powered (power_en) and not in retention (retain); the
//   address within DEPTH; no unknown control. The RAM has no reset input, so the checks start
//   after ArmEdges (4) clock edges, by when the user's synchronous reset has set the control
//   state that drives ce.
module gib_ram_1p_chk #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32
) (
    // Clock
    input logic                     clk,
    // Access
    input logic                     ce,
    input logic                     we,
    input logic [$clog2(DEPTH)-1:0] addr,
    input logic [        WIDTH-1:0] wdata,
    input logic [        WIDTH-1:0] rdata,
    // Power control
    input logic                     retain,
    input logic                     power_en
);

  localparam int unsigned ArmEdges = 4;

  int unsigned edges;
  logic        armed;

  initial edges = 0;
  always @(posedge clk) begin
    if (edges < ArmEdges) edges <= edges + 1;
  end
  assign armed = (edges >= ArmEdges);

  a_ce_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown(ce))
  else $error("gib_ram_1p_chk: ce unknown");

  a_ce_powered :
  assert property (@(posedge clk) disable iff (!armed) ce |-> power_en)
  else $error("gib_ram_1p_chk: access while powered down");

  a_ce_not_retained :
  assert property (@(posedge clk) disable iff (!armed) ce |-> !retain)
  else $error("gib_ram_1p_chk: access in retention");

  a_addr_in_range :
  assert property (@(posedge clk) disable iff (!armed) ce |-> (32'(addr) < DEPTH))
  else $error("gib_ram_1p_chk: address %0d beyond depth %0d", addr, DEPTH);

  a_we_known :
  assert property (@(posedge clk) disable iff (!armed) ce |-> !$isunknown(we))
  else $error("gib_ram_1p_chk: we unknown during an access");

  logic unused_data;
  assign unused_data = ^{wdata, rdata};

endmodule

bind gib_ram_1p gib_ram_1p_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_gib_ram_1p_chk (.*);
