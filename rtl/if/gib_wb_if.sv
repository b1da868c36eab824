// gib_wb_if: Writeback: victim buffer -> memory interface (valid/ready).
//
// Function: carries one gib_pkg::wb_t per transfer.
// Latency: none (wires only).
// Handshake: Taken when valid and ready are high; valid stays high with a stable flit until
//   taken. The entry stays allocated (and probed) until its write done returns.
interface gib_wb_if;
  logic         valid;  // flit valid
  logic         ready;  // sink can take the flit
  gib_pkg::wb_t flit;  // payload

  modport src(output valid, output flit, input ready);
  modport dst(input valid, input flit, output ready);
  modport mon(input valid, input flit, input ready);
endinterface
