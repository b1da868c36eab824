// gib_line_req_if: Line request: port -> request crossbar (valid/ready, one flit per line).
//
// Function: carries one gib_pkg::line_req_t per transfer.
// Latency: none (wires only).
// Handshake: A flit is taken in the cycle valid and ready are both high; valid, once high, stays
//   high with a stable flit until taken.
interface gib_line_req_if;
  logic               valid;  // flit valid
  logic               ready;  // sink can take the flit
  gib_pkg::line_req_t flit;  // payload

  modport src(output valid, output flit, input ready);
  modport dst(input valid, input flit, output ready);
  modport mon(input valid, input flit, input ready);
endinterface
