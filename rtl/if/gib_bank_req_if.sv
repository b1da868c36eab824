// gib_bank_req_if: line request, request crossbar -> bank, credited.
//
// Function: carries one gib_pkg::line_req_t per transfer into the bank's input queue.
// Latency: none (wires only).
// Handshake: no ready. The crossbar holds one credit per free entry of the bank's input queue
//   (gib_pkg::cfg_t.bank_queue_depth after reset) and sends a flit (valid high for one cycle) only
//   while it holds a credit. The bank pulses credit for one cycle each time it removes a flit from
//   that queue. So the bank never backpressures the crossbar combinationally, and a flit sent is
//   never lost.
interface gib_bank_req_if;
  logic               valid;  // flit sent this cycle (spends one credit)
  gib_pkg::line_req_t flit;  // payload
  logic               credit;  // bank freed one queue entry this cycle

  modport xbar(output valid, output flit, input credit);
  modport bank(input valid, input flit, output credit);
  modport mon(input valid, input flit, input credit);
endinterface
