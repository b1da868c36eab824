// gib_axi_handshake_chk: valid/ready rule of one AXI channel (AMBA AXI specification,
// "Handshake process"): once VALID is high it stays high, with its payload stable, until READY.
//
// Function: one instance per channel (instantiated by gib_l2c_top_chk for every channel of the
//   top). CHANNEL and PORT (slave port index, -1 for the master port) name the channel in the
//   failure message. VALID and READY are never unknown out of reset.
// Latency, handshakes: observes only.
module gib_axi_handshake_chk #(
    parameter int unsigned PAYLOAD_W = 1,
    parameter string       CHANNEL   = "AXI",
    parameter int          PORT      = -1
) (
    // Clock and reset
    input logic                 clk,
    input logic                 rst_n,
    // The channel
    input logic                 valid,
    input logic                 ready,
    input logic [PAYLOAD_W-1:0] payload
);
  function automatic string side();
    return (PORT < 0) ? "master" : "slave";
  endfunction

  a_stable :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid && $stable(
      payload
  ))
  else
    $error("%s port %0d %s: VALID dropped or payload changed before READY", side(), PORT, CHANNEL);

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({valid, ready}))
  else $error("%s port %0d %s: VALID or READY unknown", side(), PORT, CHANNEL);
endmodule
