# Top-level atomic throughput test (testbench tb_gib_l2c of dv/tests/mk/dvtop.mk, same build;
# test chosen by +test=perf_atomic).
TESTS += top_perf_atomic
top_perf_atomic_TOP    := tb_gib_l2c
top_perf_atomic_FILES  = $(DVTOP_FILES)
top_perf_atomic_ARGS   := +test=perf_atomic +seed=1
top_perf_atomic_CONFIG := datacenter_nvme

TESTS += top_perf_atomic_client
top_perf_atomic_client_TOP    := tb_gib_l2c
top_perf_atomic_client_FILES  = $(DVTOP_FILES)
top_perf_atomic_client_ARGS   := +test=perf_atomic +seed=1
top_perf_atomic_client_CONFIG := dramless_client
