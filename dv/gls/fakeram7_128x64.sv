// fakeram7_128x64: simulation model of the ASAP7 platform macro of that name (128 rows of 64
// bits, one port, no write mask) for gate-level simulation of a netlist that instantiates it.
//
// Function: the platform's own Verilog of this macro is an empty black box, so this model keeps
//   the macro's name and ports and is built on the behavioural model of the RAM wrapper
//   (gib_ram_1p compiled without GIB_ASAP7), always powered and never in retention: ce_in &&
//   we_in writes wd_in to addr_in; ce_in && !we_in reads addr_in into rd_out from the next
//   cycle; rd_out holds until the next read. Contents start at X.
// Latency: one cycle from a read to rd_out.
// Handshakes: none.
module fakeram7_128x64 (
    // Clock
    input  logic        clk,
    // Access
    input  logic        ce_in,
    input  logic        we_in,
    input  logic [ 6:0] addr_in,
    input  logic [63:0] wd_in,
    output logic [63:0] rd_out
);

  gib_ram_1p #(
      .DEPTH(128),
      .WIDTH(64)
  ) u_ram (
      .clk     (clk),
      .ce      (ce_in),
      .we      (we_in),
      .addr    (addr_in),
      .wdata   (wd_in),
      .rdata   (rd_out),
      .retain  (1'b0),
      .power_en(1'b1)
  );

endmodule
