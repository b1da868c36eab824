# Proof of the Q-channel device state machine (harness gib_fv_qch.sv). Run by make formal.
[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
read_slang -D GIB_FORMAL gib_regs_pkg.sv gib_pwr_qch.sv gib_fv_qch.sv --top gib_fv_qch
prep -top gib_fv_qch

[files]
../../rtl/regs/gib_regs_pkg.sv
../../rtl/pwr/gib_pwr_qch.sv
gib_fv_qch.sv
