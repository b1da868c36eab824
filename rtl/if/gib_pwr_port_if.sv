// gib_pwr_port_if: power control, power and quiesce controller <-> one slave port.
//
// Function: the controller holds the port's acceptance (ARREADY and AWREADY low) during quiesce,
//   tag initialisation and bank wake; the port reports pending work for QACTIVE and retention,
//   the transactions it has accepted for the quiesce drain, and raises an early wake for the
//   bank that its next line request targets.
// Latency: wake is from the port's registers only, high from the cycle after the AR or AW
//   handshake (cycle 1 of the hit budget) while a flit for the bank waits in the port; the
//   controller registers it, so the bank's clock runs from the end of cycle 2, one edge before
//   the flit reaches the bank in cycle 3.
// Handshake: level signals. With hold high the port completes bursts it has accepted but accepts
//   no new AR or AW (hold obeyed in the cycle it is high). busy is high while an AR or AW is
//   waiting at the port or any accepted transaction has not finished its last R or B beat.
//   inflight is busy without the waiting AR and AW: from registers only, high from the cycle
//   after an AR or AW handshake until the cycle of its last R beat or its B handshake.
interface gib_pwr_port_if;
  logic                          hold;  // hold AR/AW acceptance
  logic                          busy;  // request waiting or transaction in flight
  logic                          inflight;  // accepted transaction not finished (registers)
  logic [gib_pkg::MAX_BANKS-1:0] wake;  // early wake per bank

  modport ctrl(output hold, input busy, input inflight, input wake);
  modport port(input hold, output busy, output inflight, output wake);
  modport mon(input hold, input busy, input inflight, input wake);
endinterface
