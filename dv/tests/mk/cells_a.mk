# Unit tests of the common cells, group B (RAMs, clocks, CDC, ECC), with their bound checkers.
TESTS += ram_1p
ram_1p_TOP   := tb_gib_ram_1p
ram_1p_FILES := rtl/pkg/gib_pkg.sv rtl/common/gib_ram_1p.sv dv/assert/common/gib_ram_1p_chk.sv \
    dv/unit/common/tb_gib_ram_1p.sv
ram_1p_ARGS  := +seed=1

TESTS += ram_1r1w
ram_1r1w_TOP   := tb_gib_ram_1r1w
ram_1r1w_FILES := rtl/pkg/gib_pkg.sv rtl/common/gib_ram_1r1w.sv \
    dv/assert/common/gib_ram_1r1w_chk.sv dv/unit/common/tb_gib_ram_1r1w.sv
ram_1r1w_ARGS  := +seed=1

TESTS += sync_2ff
sync_2ff_TOP   := tb_gib_sync_2ff
sync_2ff_FILES := rtl/pkg/gib_pkg.sv rtl/common/gib_sync_2ff.sv dv/unit/common/tb_gib_sync_2ff.sv
sync_2ff_ARGS  := +seed=1

TESTS += reset_sync
reset_sync_TOP   := tb_gib_reset_sync
reset_sync_FILES := rtl/pkg/gib_pkg.sv rtl/common/gib_reset_sync.sv \
    dv/unit/common/tb_gib_reset_sync.sv
reset_sync_ARGS  := +seed=1

TESTS += pulse_sync
pulse_sync_TOP   := tb_gib_pulse_sync
pulse_sync_FILES := rtl/pkg/gib_pkg.sv rtl/common/gib_sync_2ff.sv rtl/common/gib_pulse_sync.sv \
    dv/assert/common/gib_pulse_sync_chk.sv dv/unit/common/tb_gib_pulse_sync.sv
pulse_sync_ARGS  := +seed=1

TESTS += handshake_sync
handshake_sync_TOP   := tb_gib_handshake_sync
handshake_sync_FILES := rtl/pkg/gib_pkg.sv rtl/common/gib_sync_2ff.sv \
    rtl/common/gib_handshake_sync.sv dv/assert/common/gib_handshake_sync_chk.sv \
    dv/unit/common/tb_gib_handshake_sync.sv
handshake_sync_ARGS  := +seed=1

TESTS += clock_gate
clock_gate_TOP   := tb_gib_clock_gate
clock_gate_FILES := rtl/pkg/gib_pkg.sv rtl/common/gib_clock_gate.sv \
    dv/unit/common/tb_gib_clock_gate.sv
clock_gate_ARGS  := +seed=1

TESTS += secded
secded_TOP   := tb_gib_secded
secded_FILES := rtl/pkg/gib_pkg.sv rtl/common/gib_secded_pkg.sv rtl/common/gib_secded_enc.sv \
    rtl/common/gib_secded_syn.sv rtl/common/gib_secded_cor.sv rtl/common/gib_secded_dec.sv \
    dv/unit/common/tb_gib_secded.sv
secded_ARGS  := +seed=1
