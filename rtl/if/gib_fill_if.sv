// gib_fill_if: Fill: memory interface -> bank (valid only).
//
// Function: carries one gib_pkg::fill_t per transfer.
// Latency: none (wires only).
// Handshake: No ready: the bank takes a fill in any cycle valid is high (fills never wait).
interface gib_fill_if;
  logic           valid;  // flit valid
  gib_pkg::fill_t flit;  // payload

  modport src(output valid, output flit);
  modport dst(input valid, input flit);
  modport mon(input valid, input flit);
endinterface
