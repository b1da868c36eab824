rtl/common/gib_prio_enc.sv
rtl/common/gib_lzc.sv
rtl/common/gib_onehot_mux.sv
rtl/common/gib_credit_counter.sv
rtl/common/gib_fifo.sv
rtl/common/gib_reg_slice.sv
rtl/common/gib_skid_buffer.sv
rtl/common/gib_rr_arbiter.sv
rtl/common/gib_wrr_arbiter.sv
