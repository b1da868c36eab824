`verilator_config
// gib_pkg holds every fixed definition, flit format and configuration helper of the IP. Each lint
// top uses only part of it, so the constants it does not use are reported as unused parameters.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/gib_pkg.sv"
// The configuration helpers (cfg_bank_w, cfg_set_w, fold_partition, ...) take the whole cfg_t and
// read one or two fields of it; the other bits of the argument are reported as unused.
lint_off -rule UNUSEDSIGNAL -file "*rtl/pkg/gib_pkg.sv"
