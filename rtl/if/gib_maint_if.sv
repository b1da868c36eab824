// gib_maint_if: maintenance operation, maintenance engine -> bank, and its completion.
//
// Function: one gib_pkg::maint_req_t per operation; the bank runs it under its set or line lock,
//   ordered against in-flight traffic, and answers with one gib_pkg::maint_done_t.
// Latency: operation dependent (a line step takes a few cycles, a way shutdown or a bank sweep
//   one step per set and way plus the writebacks it starts).
// Handshake: req_valid/req_ready: taken when both are high; req stays stable until taken. The
//   bank takes a new operation only after the previous one's done. done_valid has no ready: the
//   engine takes the completion in the cycle it is high.
interface gib_maint_if;
  logic                 req_valid;  // operation valid
  logic                 req_ready;  // bank takes the operation
  gib_pkg::maint_req_t  req;  // operation
  logic                 done_valid;  // operation complete (its writebacks have been queued)
  gib_pkg::maint_done_t done;  // completion status

  modport engine(output req_valid, output req, input req_ready, input done_valid, input done);
  modport bank(input req_valid, input req, output req_ready, output done_valid, output done);
  modport mon(input req_valid, input req, input req_ready, input done_valid, input done);
endinterface
