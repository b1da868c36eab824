# Top-level tests of gib_l2c_top (testbench tb_gib_l2c, test chosen by +test=NAME).
# Sources: the RTL file lists, the testbench (dv/top/gib_tb_top.f: agents, reference model,
# scoreboard, environment, tests) and every bound checker under dv/assert/.
DVTOP_FILES := rtl/pkg/gib_pkg.f rtl/if/gib_if.f rtl/common/gib_common_a.f \
    rtl/common/gib_common_b.f rtl/port/gib_port.f rtl/xbar/gib_xbar.f rtl/bank/gib_bank.f \
    rtl/mem/gib_mem.f rtl/top/gib_top.f dv/top/gib_tb_top.f \
    $(sort $(wildcard dv/assert/*/*.sv))

TESTS += top_smoke
top_smoke_TOP    := tb_gib_l2c
top_smoke_FILES  := $(DVTOP_FILES)
top_smoke_ARGS   := +test=smoke +seed=1
top_smoke_CONFIG := datacenter_nvme

TESTS += top_random
top_random_TOP    := tb_gib_l2c
top_random_FILES  := $(DVTOP_FILES)
top_random_ARGS   := +test=random +seed=1
top_random_CONFIG := datacenter_nvme

TESTS += top_memerr
top_memerr_TOP    := tb_gib_l2c
top_memerr_FILES  := $(DVTOP_FILES)
top_memerr_ARGS   := +test=memerr +seed=1
top_memerr_CONFIG := datacenter_nvme

TESTS += top_reset
top_reset_TOP    := tb_gib_l2c
top_reset_FILES  := $(DVTOP_FILES)
top_reset_ARGS   := +test=reset +seed=1
top_reset_CONFIG := datacenter_nvme

TESTS += top_perf_hit_latency
top_perf_hit_latency_TOP    := tb_gib_l2c
top_perf_hit_latency_FILES  := $(DVTOP_FILES)
top_perf_hit_latency_ARGS   := +test=perf_hit_latency +seed=1
top_perf_hit_latency_CONFIG := datacenter_nvme

TESTS += top_perf_hit_bw
top_perf_hit_bw_TOP    := tb_gib_l2c
top_perf_hit_bw_FILES  := $(DVTOP_FILES)
top_perf_hit_bw_ARGS   := +test=perf_hit_bw +seed=1
top_perf_hit_bw_CONFIG := datacenter_nvme

TESTS += top_perf_miss_bw
top_perf_miss_bw_TOP    := tb_gib_l2c
top_perf_miss_bw_FILES  := $(DVTOP_FILES)
top_perf_miss_bw_ARGS   := +test=perf_miss_bw +seed=1
top_perf_miss_bw_CONFIG := datacenter_nvme

TESTS += top_smoke_client
top_smoke_client_TOP    := tb_gib_l2c
top_smoke_client_FILES  := $(DVTOP_FILES)
top_smoke_client_ARGS   := +test=smoke +seed=1
top_smoke_client_CONFIG := dramless_client

TESTS += top_random_client
top_random_client_TOP    := tb_gib_l2c
top_random_client_FILES  := $(DVTOP_FILES)
top_random_client_ARGS   := +test=random +seed=2
top_random_client_CONFIG := dramless_client

TESTS += top_memerr_client
top_memerr_client_TOP    := tb_gib_l2c
top_memerr_client_FILES  := $(DVTOP_FILES)
top_memerr_client_ARGS   := +test=memerr +seed=1
top_memerr_client_CONFIG := dramless_client

TESTS += top_reset_client
top_reset_client_TOP    := tb_gib_l2c
top_reset_client_FILES  := $(DVTOP_FILES)
top_reset_client_ARGS   := +test=reset +seed=1
top_reset_client_CONFIG := dramless_client

TESTS += top_tieoff
top_tieoff_TOP    := tb_gib_l2c
top_tieoff_FILES  := $(DVTOP_FILES)
top_tieoff_ARGS   := +test=tieoff +seed=1
top_tieoff_CONFIG := datacenter_nvme

TESTS += top_tieoff_client
top_tieoff_client_TOP    := tb_gib_l2c
top_tieoff_client_FILES  := $(DVTOP_FILES)
top_tieoff_client_ARGS   := +test=tieoff +seed=1
top_tieoff_client_CONFIG := dramless_client

# Random traffic on further seeds, and from other random initial states (every test starts from
# a random initial state: built with --x-initial unique, run with +verilator+rand+reset+2; these
# two draw another initial state with +verilator+seed+N)
TESTS += top_random_s2
top_random_s2_TOP    := tb_gib_l2c
top_random_s2_FILES  := $(DVTOP_FILES)
top_random_s2_ARGS   := +test=random +seed=2
top_random_s2_CONFIG := datacenter_nvme

TESTS += top_xinit
top_xinit_TOP    := tb_gib_l2c
top_xinit_FILES  := $(DVTOP_FILES)
top_xinit_ARGS   := +test=random +seed=3 +bursts=800 +verilator+seed+7919
top_xinit_CONFIG := datacenter_nvme

TESTS += top_xinit_client
top_xinit_client_TOP    := tb_gib_l2c
top_xinit_client_FILES  := $(DVTOP_FILES)
top_xinit_client_ARGS   := +test=random +seed=4 +bursts=1000 +verilator+seed+104729
top_xinit_client_CONFIG := dramless_client

TESTS += top_evict
top_evict_TOP    := tb_gib_l2c
top_evict_FILES  := $(DVTOP_FILES)
top_evict_ARGS   := +test=evict +seed=1
top_evict_CONFIG := datacenter_nvme

TESTS += top_evict_client
top_evict_client_TOP    := tb_gib_l2c
top_evict_client_FILES  := $(DVTOP_FILES)
top_evict_client_ARGS   := +test=evict +seed=1
top_evict_client_CONFIG := dramless_client

TESTS += top_victim_poison
top_victim_poison_TOP    := tb_gib_l2c
top_victim_poison_FILES  := $(DVTOP_FILES)
top_victim_poison_ARGS   := +test=victim_poison +seed=1
top_victim_poison_CONFIG := datacenter_nvme

TESTS += top_victim_poison_client
top_victim_poison_client_TOP    := tb_gib_l2c
top_victim_poison_client_FILES  := $(DVTOP_FILES)
top_victim_poison_client_ARGS   := +test=victim_poison +seed=1
top_victim_poison_client_CONFIG := dramless_client
