# Lint top of the memory interface (read side, write side, error queue).
LINT_TOPS += gib_mem_if
gib_mem_if_LINT_FILES := rtl/pkg/gib_pkg.f rtl/if/gib_if.f rtl/common/gib_common_a.f \
    rtl/common/gib_common_b.f rtl/mem/gib_mem.f
gib_mem_if_LINT_WAIVERS := lint/mem.vlt
