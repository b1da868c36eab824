rtl/xbar/gib_req_xbar.sv
rtl/xbar/gib_rsp_xbar.sv
