# Top-level tests of held victims against maintenance cleans (Write-back batching chapter,
# Reset; Maintenance engine chapter, Coverage), of the read hit latency of every burst shape
# (requirements, read hit latency) and of eager write-back passes against the bank clock gates
# (Power and quiesce controller chapter, Idle counter and gate enable). Testbench tb_gib_l2c,
# test chosen by +test=NAME; the top-level build of dvtop.mk is shared. Each test runs in both
# configurations: top_<name> in datacenter_nvme (seed 1), its _client twin in dramless_client
# (seed 2).

WBPWR_HELD := +test=wbpwr_clean_held
$(eval $(call dvtop_pair,wbpwr_clean_held,$(WBPWR_HELD) +case=whole,$(WBPWR_HELD) +case=whole))
$(eval $(call dvtop_pair,wbpwr_clean_inval_held,$(WBPWR_HELD) +case=whole_ci,\
  $(WBPWR_HELD) +case=whole_ci))
$(eval $(call dvtop_pair,wbpwr_range_clean_held,$(WBPWR_HELD) +case=range,\
  $(WBPWR_HELD) +case=range))
$(eval $(call dvtop_pair,wbpwr_range_inval_held,$(WBPWR_HELD) +case=range_ci,\
  $(WBPWR_HELD) +case=range_ci))
$(eval $(call dvtop_pair,wbpwr_hit_wrap,+test=wbpwr_hit_wrap,+test=wbpwr_hit_wrap))
# Clock-gate idle time and eager interval: a setting that puts a pass next to the gate's
# closing (main 3 and 16, smallest 5 and 13), and the reset values 8 and 16
$(eval $(call dvtop_pair,wbpwr_eager_gate,+test=wbpwr_eager_gate +cg_idle=3 +eager_interval=16,\
  +test=wbpwr_eager_gate +cg_idle=5 +eager_interval=13))
$(eval $(call dvtop_pair,wbpwr_eager_gate_reset,\
  +test=wbpwr_eager_gate +cg_idle=8 +eager_interval=16,\
  +test=wbpwr_eager_gate +cg_idle=8 +eager_interval=16))
