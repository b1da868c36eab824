rtl/if/gib_bank_req_if.sv
rtl/if/gib_bwreg_ev_if.sv
rtl/if/gib_cfg_if.sv
rtl/if/gib_err_if.sv
rtl/if/gib_excl_arm_if.sv
rtl/if/gib_fill_if.sv
rtl/if/gib_line_req_if.sv
rtl/if/gib_maint_if.sv
rtl/if/gib_mem_wr_done_if.sv
rtl/if/gib_miss_req_if.sv
rtl/if/gib_perf_if.sv
rtl/if/gib_pf_event_if.sv
rtl/if/gib_pf_req_if.sv
rtl/if/gib_pwr_bank_if.sv
rtl/if/gib_pwr_port_if.sv
rtl/if/gib_rd_ret_if.sv
rtl/if/gib_snp_req_if.sv
rtl/if/gib_snp_rsp_if.sv
rtl/if/gib_snp_stat_if.sv
rtl/if/gib_wb_if.sv
rtl/if/gib_wr_done_if.sv
