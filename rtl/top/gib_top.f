rtl/top/gib_l2c_top.sv
