// gib_bank_tb_if: clock, reset, time and the bank's flat outputs, for the testbench classes.
//
// Function: carries the testbench clock and reset, the free-running cycle counter driven into
//   the bank's now input, and the bank's vb_high_water output. Also the test backdoor of the
//   bank's behavioural RAM models (served by tb_gib_bank at each falling edge): bd_cw[w] and
//   bd_tag[w] mirror the stored data codeword and tag entry of set bd_set in way w; setting
//   bd_flip_cw[w] XORs bd_cw_xor into that codeword once (bd_flip_tag[w]: bd_tag_xor into the
//   tag entry), and the bit clears when done.
// Latency, handshakes: none (wires only); a flip takes effect at the next falling edge.
interface gib_bank_tb_if (
    input logic clk
);
  logic                                     rst_n;
  logic        [       gib_pkg::TIME_W-1:0] now;
  logic                                     vb_high_water;
  // RAM test backdoor
  int unsigned                              bd_set;
  logic        [gib_pkg::ECC_LINE_BITS-1:0] bd_cw         [gib_pkg::MAX_WAYS];
  logic        [                      63:0] bd_tag        [gib_pkg::MAX_WAYS];
  logic        [     gib_pkg::MAX_WAYS-1:0] bd_flip_cw;
  logic        [     gib_pkg::MAX_WAYS-1:0] bd_flip_tag;
  logic        [gib_pkg::ECC_LINE_BITS-1:0] bd_cw_xor;
  logic        [                      63:0] bd_tag_xor;
endinterface
