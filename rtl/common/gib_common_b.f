rtl/common/gib_secded_pkg.sv
rtl/common/gib_ram_1p.sv
rtl/common/gib_ram_1r1w.sv
rtl/common/gib_clock_gate.sv
rtl/common/gib_sync_2ff.sv
rtl/common/gib_reset_sync.sv
rtl/common/gib_pulse_sync.sv
rtl/common/gib_handshake_sync.sv
rtl/common/gib_secded_enc.sv
rtl/common/gib_secded_syn.sv
rtl/common/gib_secded_cor.sv
rtl/common/gib_secded_dec.sv
