// gib_cfg_if: configuration registers, register block -> units.
//
// Function: the register block's quasi-static configuration (gib_pkg::cfg_regs_t), already in
//   the clk domain. Units read the fields they need.
// Latency: a register write reaches every unit in the same clk cycle that the register file
//   updates.
// Handshake: none. Software changes allocation and gating fields only while the cache is idle or
//   where the register description allows a live change.
interface gib_cfg_if;
  gib_pkg::cfg_regs_t regs;  // configuration

  modport regblk(output regs);
  modport unit(input regs);
  modport mon(input regs);
endinterface
