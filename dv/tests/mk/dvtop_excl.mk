# Top-level tests of exclusive accesses and atomics against the snoop filter, maintenance and
# the exclusive monitor (Atomics and exclusives unit; Snoop filter and coherent ports chapter;
# testbench tb_gib_l2c, test chosen by +test=NAME; the top-level build of dvtop.mk is shared).
# Each test runs in both configurations: top_<name> in datacenter_nvme (seed 1), its _client
# twin in dramless_client (seed 2).

# $(1) test name (without top_), $(2) run-time arguments before the seed
define excl_dv_test
TESTS += top_$(1) top_$(1)_client
top_$(1)_TOP           := tb_gib_l2c
top_$(1)_FILES          = $$(DVTOP_FILES)
top_$(1)_ARGS          := $(2) +seed=1
top_$(1)_CONFIG        := datacenter_nvme
top_$(1)_client_TOP    := tb_gib_l2c
top_$(1)_client_FILES   = $$(DVTOP_FILES)
top_$(1)_client_ARGS   := $(2) +seed=2
top_$(1)_client_CONFIG := dramless_client
endef

$(eval $(call excl_dv_test,excl_coh_write,+test=excl_coh_write))
$(eval $(call excl_dv_test,excl_coh_read,+test=excl_coh_read))
$(eval $(call excl_dv_test,excl_atomic_rack,+test=excl_atomic_rack))
$(eval $(call excl_dv_test,excl_maint_inval,+test=excl_maint_inval))
$(eval $(call excl_dv_test,excl_id_banks,+test=excl_id_banks))
