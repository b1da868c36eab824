`verilator_config
// Request and response crossbars linted as tops on their own (LINT_TOPS gib_req_xbar,
// gib_rsp_xbar). Verilator checks interface signals per interface definition: with a unit as the
// top, an interface that the unit uses from one side only has no far end, so the signals the far
// end would drive are reported undriven and those it would read unused. In gib_l2c_top both ends
// are instantiated and these signals are driven and read.
lint_off -rule UNDRIVEN -file "*rtl/if/gib_line_req_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gib_line_req_if.sv"
lint_off -rule UNDRIVEN -file "*rtl/if/gib_pf_req_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gib_pf_req_if.sv"
lint_off -rule UNDRIVEN -file "*rtl/if/gib_bank_req_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gib_bank_req_if.sv"
// The configuration registers come from the register block; the crossbar reads port_weight only.
lint_off -rule UNDRIVEN -file "*rtl/if/gib_cfg_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gib_cfg_if.sv"
