`verilator_config
// Power and quiesce controller linted as a top on its own (LINT_TOPS gib_pwr_ctrl). Verilator
// checks interface signals per interface definition: with the controller as the top, the
// interfaces it uses from one side only have no far end, so the signals the far end (banks,
// ports, request crossbar, maintenance engine, prefetcher, register block) would drive are
// reported undriven and those it would read unused. In gib_l2c_top both ends are instantiated.
lint_off -rule UNDRIVEN -file "*rtl/if/gib_pwr_bank_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gib_pwr_bank_if.sv"
lint_off -rule UNDRIVEN -file "*rtl/if/gib_pwr_port_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gib_pwr_port_if.sv"
// The controller only monitors these interfaces (valid bits); their other fields are for the
// units at both ends (the banks for the exclusive monitor arm events).
lint_off -rule UNDRIVEN -file "*rtl/if/gib_bank_req_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gib_bank_req_if.sv"
lint_off -rule UNDRIVEN -file "*rtl/if/gib_maint_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gib_maint_if.sv"
lint_off -rule UNDRIVEN -file "*rtl/if/gib_pf_req_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gib_pf_req_if.sv"
lint_off -rule UNDRIVEN -file "*rtl/if/gib_pf_event_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gib_pf_event_if.sv"
lint_off -rule UNDRIVEN -file "*rtl/if/gib_excl_arm_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gib_excl_arm_if.sv"
// The configuration registers come from the register block; the controller reads the cg_,
// ret_ and q_ fields and way_enable only.
lint_off -rule UNDRIVEN -file "*rtl/if/gib_cfg_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gib_cfg_if.sv"
// The register map package is read for the Q-channel state encoding only; its register offsets
// and fields serve the register block.
lint_off -rule UNUSEDPARAM -file "*rtl/regs/gib_regs_pkg.sv"
