# Lint top of one cache bank (tag pipeline, arrays, MSHR file, victim buffer, replay queue).
LINT_TOPS += gib_bank
gib_bank_LINT_FILES := rtl/pkg/gib_pkg.f rtl/if/gib_if.f rtl/common/gib_common_a.f \
    rtl/common/gib_common_b.f rtl/bank/gib_bank.f
gib_bank_ELAB := 1
gib_bank_LINT_WAIVERS := lint/bank.vlt
