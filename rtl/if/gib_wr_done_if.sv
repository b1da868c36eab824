// gib_wr_done_if: Write done: bank -> response crossbar (valid/ready) and response crossbar ->
//   port.
//
// Function: carries one gib_pkg::wr_done_t per transfer.
// Latency: none (wires only).
// Handshake: As gib_rd_ret_if: the port side holds ready high at all times.
interface gib_wr_done_if;
  logic              valid;  // flit valid
  logic              ready;  // sink can take the flit
  gib_pkg::wr_done_t flit;  // payload

  modport src(output valid, output flit, input ready);
  modport dst(input valid, input flit, output ready);
  modport mon(input valid, input flit, input ready);
endinterface
