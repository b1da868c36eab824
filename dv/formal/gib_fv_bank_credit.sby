# Proof of one bank's request credits (harness gib_fv_bank_credit.sv), in both configurations'
# queue depths. Run by make formal.
[tasks]
client
main

[options]
mode prove
depth 12

[engines]
smtbmc yices

[script]
client: read_slang -D GIB_FORMAL -G CONFIG="dramless_client" gib_pkg.sv gib_bank_req_if.sv gib_credit_counter.sv gib_fifo.sv gib_bank_in.sv gib_fv_bank_credit.sv --top gib_fv_bank_credit
main: read_slang -D GIB_FORMAL -G CONFIG="datacenter_nvme" gib_pkg.sv gib_bank_req_if.sv gib_credit_counter.sv gib_fifo.sv gib_bank_in.sv gib_fv_bank_credit.sv --top gib_fv_bank_credit
prep -top gib_fv_bank_credit

[files]
../../rtl/pkg/gib_pkg.sv
../../rtl/if/gib_bank_req_if.sv
../../rtl/common/gib_credit_counter.sv
../../rtl/common/gib_fifo.sv
../../rtl/bank/gib_bank_in.sv
gib_fv_bank_credit.sv
