// gib_excl_arm_if: exclusive monitor arm event, one bank -> every other bank (and the power
//   controller's wake logic).
//
// Function: in the cycle after a bank's exclusive monitor arms an entry of {port, AXI ID}
//   (an exclusive read at its T4), valid is high with that pair; each other bank clears its
//   own entry of the pair, so that one {port, ID} holds one reservation in the whole cache.
// Latency: driven from the sending monitor's register; a receiving monitor applies it at the
//   edge that ends the cycle it is valid in.
// Handshake: none (valid only, one event a cycle): every bank takes it in the cycle it is valid,
//   and the power controller opens the clock gate of every other bank in that cycle.
interface gib_excl_arm_if;
  logic                           valid;  // an arm in the sending bank's previous cycle
  logic [gib_pkg::PORT_IDX_W-1:0] port;  // its source port
  logic [     gib_pkg::SID_W-1:0] axi_id;  // its AXI ID

  modport src(output valid, output port, output axi_id);
  modport dst(input valid, input port, input axi_id);
  modport mon(input valid, input port, input axi_id);
endinterface
