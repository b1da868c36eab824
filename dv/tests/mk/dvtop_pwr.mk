# Top-level tests of clock gating, retention and the Q-channel (testbench tb_gib_l2c, the same
# build as dv/tests/mk/dvtop.mk: its files DVTOP_FILES, test chosen by +test=NAME). Each test runs
# in the main configuration and, with the suffix _client, in the smallest one; the read hit
# latency from a gated bank only in the main configuration, where its target is set.
# Test names (+test=NAME) with their run arguments, main configuration then smallest one.
DVTOP_PWR_TESTS := perf_clock_gate perf_qaccept qch_deny retention qch_race

define dvtop_pwr_test
TESTS += top_$(1)
top_$(1)_TOP    := tb_gib_l2c
top_$(1)_FILES   = $$(DVTOP_FILES)
top_$(1)_ARGS   := +test=$(1) +seed=1
top_$(1)_CONFIG := datacenter_nvme

TESTS += top_$(1)_client
top_$(1)_client_TOP    := tb_gib_l2c
top_$(1)_client_FILES   = $$(DVTOP_FILES)
top_$(1)_client_ARGS   := +test=$(1) +seed=2
top_$(1)_client_CONFIG := dramless_client
endef
$(foreach t,$(DVTOP_PWR_TESTS),$(eval $(call dvtop_pwr_test,$(t))))

TESTS += top_perf_hit_latency_gated
top_perf_hit_latency_gated_TOP    := tb_gib_l2c
top_perf_hit_latency_gated_FILES   = $(DVTOP_FILES)
top_perf_hit_latency_gated_ARGS   := +test=perf_hit_latency_gated +seed=1
top_perf_hit_latency_gated_CONFIG := datacenter_nvme

# Random traffic under repeated quiescence requests; _ret with gating, long-idle retention and a
# programmed wake time
TESTS += top_qch_traffic
top_qch_traffic_TOP    := tb_gib_l2c
top_qch_traffic_FILES   = $(DVTOP_FILES)
top_qch_traffic_ARGS   := +test=qch_traffic +seed=1
top_qch_traffic_CONFIG := datacenter_nvme

TESTS += top_qch_traffic_client
top_qch_traffic_client_TOP    := tb_gib_l2c
top_qch_traffic_client_FILES   = $(DVTOP_FILES)
top_qch_traffic_client_ARGS   := +test=qch_traffic +seed=2
top_qch_traffic_client_CONFIG := dramless_client

TESTS += top_qch_traffic_ret
top_qch_traffic_ret_TOP    := tb_gib_l2c
top_qch_traffic_ret_FILES   = $(DVTOP_FILES)
top_qch_traffic_ret_ARGS   := +test=qch_traffic +ret=1 +seed=3
top_qch_traffic_ret_CONFIG := datacenter_nvme

TESTS += top_qch_traffic_ret_client
top_qch_traffic_ret_client_TOP    := tb_gib_l2c
top_qch_traffic_ret_client_FILES   = $(DVTOP_FILES)
top_qch_traffic_ret_client_ARGS   := +test=qch_traffic +ret=1 +seed=4
top_qch_traffic_ret_client_CONFIG := dramless_client
