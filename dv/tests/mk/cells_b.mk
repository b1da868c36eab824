# Unit tests of the common cells, group A (flow control), with their bound checkers.
TESTS += fifo
fifo_TOP   := tb_gib_fifo
fifo_FILES := rtl/pkg/gib_pkg.sv rtl/common/gib_fifo.sv dv/assert/common/gib_fifo_chk.sv \
    dv/unit/common/tb_gib_fifo.sv
fifo_ARGS  := +seed=1

TESTS += reg_slice
reg_slice_TOP   := tb_gib_reg_slice
reg_slice_FILES := rtl/pkg/gib_pkg.sv rtl/common/gib_reg_slice.sv \
    dv/assert/common/gib_reg_slice_chk.sv dv/unit/common/tb_gib_reg_slice.sv
reg_slice_ARGS  := +seed=1

TESTS += skid_buffer
skid_buffer_TOP   := tb_gib_skid_buffer
skid_buffer_FILES := rtl/pkg/gib_pkg.sv rtl/common/gib_skid_buffer.sv \
    dv/assert/common/gib_skid_buffer_chk.sv dv/unit/common/tb_gib_skid_buffer.sv
skid_buffer_ARGS  := +seed=1

TESTS += rr_arbiter
rr_arbiter_TOP   := tb_gib_rr_arbiter
rr_arbiter_FILES := rtl/pkg/gib_pkg.sv rtl/common/gib_prio_enc.sv rtl/common/gib_rr_arbiter.sv \
    dv/assert/common/gib_prio_enc_chk.sv dv/assert/common/gib_rr_arbiter_chk.sv \
    dv/unit/common/tb_gib_rr_arbiter.sv
rr_arbiter_ARGS  := +seed=1

TESTS += wrr_arbiter
wrr_arbiter_TOP   := tb_gib_wrr_arbiter
wrr_arbiter_FILES := rtl/pkg/gib_pkg.sv rtl/common/gib_prio_enc.sv rtl/common/gib_onehot_mux.sv \
    rtl/common/gib_wrr_arbiter.sv dv/assert/common/gib_prio_enc_chk.sv \
    dv/assert/common/gib_onehot_mux_chk.sv dv/assert/common/gib_wrr_arbiter_chk.sv \
    dv/unit/common/tb_gib_wrr_arbiter.sv
wrr_arbiter_ARGS  := +seed=1

TESTS += credit_counter
credit_counter_TOP   := tb_gib_credit_counter
credit_counter_FILES := rtl/pkg/gib_pkg.sv rtl/common/gib_credit_counter.sv \
    dv/assert/common/gib_credit_counter_chk.sv dv/unit/common/tb_gib_credit_counter.sv
credit_counter_ARGS  := +seed=1

TESTS += onehot_mux
onehot_mux_TOP   := tb_gib_onehot_mux
onehot_mux_FILES := rtl/pkg/gib_pkg.sv rtl/common/gib_onehot_mux.sv \
    dv/assert/common/gib_onehot_mux_chk.sv dv/unit/common/tb_gib_onehot_mux.sv
onehot_mux_ARGS  := +seed=1

TESTS += prio_enc
prio_enc_TOP   := tb_gib_prio_enc
prio_enc_FILES := rtl/pkg/gib_pkg.sv rtl/common/gib_prio_enc.sv \
    dv/assert/common/gib_prio_enc_chk.sv dv/unit/common/tb_gib_prio_enc.sv
prio_enc_ARGS  := +seed=1

TESTS += lzc
lzc_TOP   := tb_gib_lzc
lzc_FILES := rtl/pkg/gib_pkg.sv rtl/common/gib_lzc.sv dv/assert/common/gib_lzc_chk.sv \
    dv/unit/common/tb_gib_lzc.sv
lzc_ARGS  := +seed=1
