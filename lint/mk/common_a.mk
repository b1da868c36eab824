# Lint tops of the common cells, group A (flow control): FIFO, register slice, skid buffer,
# arbiters, credit counter, one-hot mux, priority encoder, leading-zero counter.
LINT_TOPS += gib_fifo
gib_fifo_LINT_FILES := rtl/pkg/gib_pkg.f rtl/common/gib_common_a.f
LINT_TOPS += gib_reg_slice
gib_reg_slice_LINT_FILES := rtl/pkg/gib_pkg.f rtl/common/gib_common_a.f
LINT_TOPS += gib_skid_buffer
gib_skid_buffer_LINT_FILES := rtl/pkg/gib_pkg.f rtl/common/gib_common_a.f
LINT_TOPS += gib_rr_arbiter
gib_rr_arbiter_LINT_FILES := rtl/pkg/gib_pkg.f rtl/common/gib_common_a.f
LINT_TOPS += gib_wrr_arbiter
gib_wrr_arbiter_LINT_FILES := rtl/pkg/gib_pkg.f rtl/common/gib_common_a.f
LINT_TOPS += gib_credit_counter
gib_credit_counter_LINT_FILES := rtl/pkg/gib_pkg.f rtl/common/gib_common_a.f
LINT_TOPS += gib_onehot_mux
gib_onehot_mux_LINT_FILES := rtl/pkg/gib_pkg.f rtl/common/gib_common_a.f
LINT_TOPS += gib_prio_enc
gib_prio_enc_LINT_FILES := rtl/pkg/gib_pkg.f rtl/common/gib_common_a.f
LINT_TOPS += gib_lzc
gib_lzc_LINT_FILES := rtl/pkg/gib_pkg.f rtl/common/gib_common_a.f
