`verilator_config
// A replay wait index is declared at the widest of an MSHR, victim and replay index; each wait
// kind reads only its own low bits. (Same waiver as in the bank's own lint.)
lint_off -rule UNUSEDSIGNAL -file "*rtl/bank/gib_replay_queue.sv" -match "*function variable*'i'*"
// Way power enables are declared for the largest way count of any configuration; a configuration
// with fewer ways reads only its own low bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gib_pwr_bank_if.sv" -match "*'way_power_en'*"
// Early wake bits are declared for the largest bank count of any configuration; the power
// controller of a configuration with fewer banks reads only its own low bits.
lint_off -rule UNUSEDSIGNAL -file "*rtl/if/gib_pwr_port_if.sv" -match "*'wake'*"
