// gib_err_if: Error event: bank or memory interface -> register block (valid only).
//
// Function: carries one gib_pkg::err_event_t per transfer.
// Latency: none (wires only).
// Handshake: No ready: the register block logs and counts the event in the cycle valid is high.
interface gib_err_if;
  logic                valid;  // flit valid
  gib_pkg::err_event_t flit;  // payload

  modport src(output valid, output flit);
  modport dst(input valid, input flit);
  modport mon(input valid, input flit);
endinterface
