// gib_pf_req_if: Prefetch request: prefetcher -> request crossbar (valid/ready).
//
// Function: carries one gib_pkg::pf_req_t per transfer.
// Latency: none (wires only).
// Handshake: Taken when valid and ready are high; the crossbar takes it only for a bank that no
//   port requests in that cycle.
interface gib_pf_req_if;
  logic             valid;  // flit valid
  logic             ready;  // sink can take the flit
  gib_pkg::pf_req_t flit;  // payload

  modport src(output valid, output flit, input ready);
  modport dst(input valid, input flit, output ready);
  modport mon(input valid, input flit, input ready);
endinterface
