# Top-level tests of tracking reads (Snoop filter and coherent ports chapter: Directory,
# Decisions at T3) against a victim waiting for its write response, a fetch answered with a
# memory error and a cache-as-RAM window line (testbench tb_gib_l2c, test chosen by +test=NAME;
# the top-level build of dvtop.mk is shared). Each test runs in both configurations:
# top_<name> in datacenter_nvme (seed 1), its _client twin in dramless_client (seed 2).

# $(1) test name (without top_), $(2) run-time arguments before the seed
define track_test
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

$(eval $(call track_test,track_vb,+test=track_vb))
$(eval $(call track_test,track_err,+test=track_err))
$(eval $(call track_test,track_car,+test=track_car))
