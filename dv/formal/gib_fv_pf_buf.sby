# Proof of the prefetch buffer and queue (harness gib_fv_pf_buf.sv), smallest configuration.
# Run by make formal.
[options]
mode prove
depth 3

[engines]
smtbmc yices

[script]
read_slang -D GIB_FORMAL -G CONFIG="dramless_client" gib_pkg.sv gib_pf_req_if.sv gib_pf_pkg.sv gib_fifo.sv gib_pf_emit.sv gib_fv_pf_buf.sv --top gib_fv_pf_buf
prep -top gib_fv_pf_buf

[files]
../../rtl/pkg/gib_pkg.sv
../../rtl/if/gib_pf_req_if.sv
../../rtl/prefetch/gib_pf_pkg.sv
../../rtl/common/gib_fifo.sv
../../rtl/prefetch/gib_pf_emit.sv
gib_fv_pf_buf.sv
