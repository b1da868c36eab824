// gib_pwr_port_if: power control, power and quiesce controller <-> one slave port.
//
// Function: the controller holds the port's acceptance (ARREADY and AWREADY low) during quiesce,
//   tag initialisation and bank wake; the port reports pending work for QACTIVE and raises an
//   early wake for the bank that its next line request targets.
// Latency: wake is combinational from the port's request decode in the cycle of the AR or AW
//   handshake (cycle 1 of the hit budget), so the bank's clock runs by the time the request
//   reaches it.
// Handshake: level signals. With hold high the port completes bursts it has accepted but accepts
//   no new AR or AW. busy is high while an AR or AW is waiting at the port or any accepted
//   transaction has not finished its last R or B beat.
interface gib_pwr_port_if;
  logic                          hold;  // hold AR/AW acceptance
  logic                          busy;  // request waiting or transaction in flight
  logic [gib_pkg::MAX_BANKS-1:0] wake;  // early wake per bank

  modport ctrl(output hold, input busy, input wake);
  modport port(input hold, output busy, output wake);
  modport mon(input hold, input busy, input wake);
endinterface
