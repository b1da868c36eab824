// gib_rd_ret_if: Read return: bank -> response crossbar (valid/ready) and response crossbar ->
//   port.
//
// Function: carries one gib_pkg::rd_ret_t per transfer.
// Latency: none (wires only).
// Handshake: Bank to crossbar: taken when valid and ready are high. Crossbar to port: the port
//   holds ready high at all times (its slot was allocated before the request left), so a return
//   never waits; the crossbar may rely on that.
interface gib_rd_ret_if;
  logic             valid;  // flit valid
  logic             ready;  // sink can take the flit
  gib_pkg::rd_ret_t flit;  // payload

  modport src(output valid, output flit, input ready);
  modport dst(input valid, input flit, output ready);
  modport mon(input valid, input flit, input ready);
endinterface
