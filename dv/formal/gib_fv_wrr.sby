# Proof of the crossbar's weighted round-robin arbiter (harness gib_fv_wrr.sv) for the port
# counts of both configurations. Run by make formal.
[tasks]
client
main

[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
client: read_slang -D GIB_FORMAL -G N=2 gib_prio_enc.sv gib_onehot_mux.sv gib_wrr_arbiter.sv gib_fv_wrr.sv --top gib_fv_wrr
main: read_slang -D GIB_FORMAL -G N=6 gib_prio_enc.sv gib_onehot_mux.sv gib_wrr_arbiter.sv gib_fv_wrr.sv --top gib_fv_wrr
prep -top gib_fv_wrr

[files]
../../rtl/common/gib_prio_enc.sv
../../rtl/common/gib_onehot_mux.sv
../../rtl/common/gib_wrr_arbiter.sv
gib_fv_wrr.sv
