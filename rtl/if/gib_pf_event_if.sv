// gib_pf_event_if: Prefetch event: bank -> prefetcher (valid only).
//
// Function: carries one gib_pkg::pf_event_t per transfer.
// Latency: none (wires only).
// Handshake: No ready: the prefetcher takes or drops (and counts) an event in the cycle valid is
//   high.
interface gib_pf_event_if;
  logic               valid;  // flit valid
  gib_pkg::pf_event_t flit;  // payload

  modport src(output valid, output flit);
  modport dst(input valid, input flit);
  modport mon(input valid, input flit);
endinterface
