// gib_ram_1r1w_chk: access rules of gib_ram_1r1w, bound to every instance.
//
// Checks: a write (we) or read (re) only while powered (power_en) and not in retention
//   (retain); addresses within DEPTH; no unknown enable. The RAM has no reset input, so the
//   checks start after ArmEdges (4) clock edges, by when the user's synchronous reset has set the
//   control state that drives we and re.
module gib_ram_1r1w_chk #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 32
) (
    // Clock
    input logic                     clk,
    // Write port
    input logic                     we,
    input logic [$clog2(DEPTH)-1:0] waddr,
    input logic [        WIDTH-1:0] wdata,
    // Read port
    input logic                     re,
    input logic [$clog2(DEPTH)-1:0] raddr,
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

  a_en_known :
  assert property (@(posedge clk) disable iff (!armed) !$isunknown({we, re}))
  else $error("gib_ram_1r1w_chk: we or re unknown");

  a_access_powered :
  assert property (@(posedge clk) disable iff (!armed) (we || re) |-> power_en)
  else $error("gib_ram_1r1w_chk: access while powered down");

  a_access_not_retained :
  assert property (@(posedge clk) disable iff (!armed) (we || re) |-> !retain)
  else $error("gib_ram_1r1w_chk: access in retention");

  a_waddr_in_range :
  assert property (@(posedge clk) disable iff (!armed) we |-> (32'(waddr) < DEPTH))
  else $error("gib_ram_1r1w_chk: write address %0d beyond depth %0d", waddr, DEPTH);

  a_raddr_in_range :
  assert property (@(posedge clk) disable iff (!armed) re |-> (32'(raddr) < DEPTH))
  else $error("gib_ram_1r1w_chk: read address %0d beyond depth %0d", raddr, DEPTH);

  logic unused_data;
  assign unused_data = ^{wdata, rdata};

endmodule

bind gib_ram_1r1w gib_ram_1r1w_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_gib_ram_1r1w_chk (.*);
