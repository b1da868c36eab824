`verilator_config
// gib_secded_pkg holds the parity-check matrix and the code sizes shared by the SECDED cells.
// Each common cell is linted as a top with the whole common-cell file list, so a top that does
// not use SECDED (or uses only the encoder) leaves some package constants unused.
lint_off -rule UNUSEDPARAM -file "*rtl/common/gib_secded_pkg.sv"
