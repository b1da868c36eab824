# Top-level tests of held victims against maintenance cleans (Write-back batching chapter,
# Reset; Maintenance engine chapter, Coverage), of the read hit latency of every burst shape
# (requirements, read hit latency) and of eager write-back passes against the bank clock gates
# (Power and quiesce controller chapter, Idle counter and gate enable). Testbench tb_gib_l2c,
# test chosen by +test=NAME; the top-level build of dvtop.mk is shared. Each test runs in both
# configurations: top_<name> in datacenter_nvme (seed 1), its _client twin in dramless_client
# (seed 2).

# $(1) test name (without top_), $(2) run-time arguments of the main configuration before the
# seed, $(3) those of the smallest configuration
define wbpwr_test
TESTS += top_$(1) top_$(1)_client
top_$(1)_TOP           := tb_gib_l2c
top_$(1)_FILES          = $$(DVTOP_FILES)
top_$(1)_ARGS          := $(2) +seed=1
top_$(1)_CONFIG        := datacenter_nvme
top_$(1)_client_TOP    := tb_gib_l2c
top_$(1)_client_FILES   = $$(DVTOP_FILES)
top_$(1)_client_ARGS   := $(3) +seed=2
top_$(1)_client_CONFIG := dramless_client
endef

WBPWR_HELD := +test=wbpwr_clean_held
$(eval $(call wbpwr_test,wbpwr_clean_held,$(WBPWR_HELD) +case=whole,$(WBPWR_HELD) +case=whole))
$(eval $(call wbpwr_test,wbpwr_clean_inval_held,$(WBPWR_HELD) +case=whole_ci,\
  $(WBPWR_HELD) +case=whole_ci))
$(eval $(call wbpwr_test,wbpwr_range_clean_held,$(WBPWR_HELD) +case=range,\
  $(WBPWR_HELD) +case=range))
$(eval $(call wbpwr_test,wbpwr_range_inval_held,$(WBPWR_HELD) +case=range_ci,\
  $(WBPWR_HELD) +case=range_ci))
$(eval $(call wbpwr_test,wbpwr_hit_wrap,+test=wbpwr_hit_wrap,+test=wbpwr_hit_wrap))
# Clock-gate idle time and eager interval: a setting that puts a pass next to the gate's
# closing (main 3 and 16, smallest 5 and 13), and the reset values 8 and 16
$(eval $(call wbpwr_test,wbpwr_eager_gate,+test=wbpwr_eager_gate +cg_idle=3 +eager_interval=16,\
  +test=wbpwr_eager_gate +cg_idle=5 +eager_interval=13))
$(eval $(call wbpwr_test,wbpwr_eager_gate_reset,\
  +test=wbpwr_eager_gate +cg_idle=8 +eager_interval=16,\
  +test=wbpwr_eager_gate +cg_idle=8 +eager_interval=16))
