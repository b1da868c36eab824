// gib_mem_wr_done_if: Write done from memory: memory interface -> bank (valid only).
//
// Function: carries one gib_pkg::mem_wr_done_t per transfer.
// Latency: none (wires only).
// Handshake: No ready: the bank frees the victim entry in the cycle valid is high.
interface gib_mem_wr_done_if;
  logic                  valid;  // flit valid
  gib_pkg::mem_wr_done_t flit;  // payload

  modport src(output valid, output flit);
  modport dst(input valid, input flit);
  modport mon(input valid, input flit);
endinterface
