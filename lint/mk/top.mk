# Lint top of the whole cache (gib_l2c_top), also checked by make elab.
LINT_TOPS += gib_l2c_top
gib_l2c_top_LINT_FILES := rtl/pkg/gib_pkg.f rtl/if/gib_if.f rtl/common/gib_common_a.f \
    rtl/common/gib_common_b.f rtl/port/gib_port.f rtl/bank/gib_bank.f rtl/xbar/gib_xbar.f \
    rtl/mem/gib_mem.f rtl/prefetch/gib_prefetch.f rtl/regs/gib_regs.f rtl/pwr/gib_pwr.f \
    rtl/maint/gib_maint.f rtl/top/gib_top.f
gib_l2c_top_ELAB := 1
gib_l2c_top_LINT_WAIVERS := lint/top.vlt
