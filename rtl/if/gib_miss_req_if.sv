// gib_miss_req_if: Miss request: bank -> memory interface (valid/ready).
//
// Function: carries one gib_pkg::miss_req_t per transfer.
// Latency: none (wires only).
// Handshake: Taken when valid and ready are high; valid stays high with a stable flit until
//   taken. One outstanding read per MSHR: the bank sends an MSHR index again only after its fill.
interface gib_miss_req_if;
  logic               valid;  // flit valid
  logic               ready;  // sink can take the flit
  gib_pkg::miss_req_t flit;  // payload

  modport src(output valid, output flit, input ready);
  modport dst(input valid, input flit, output ready);
  modport mon(input valid, input flit, input ready);
endinterface
