# Top-level tests of gib_l2c_top (testbench tb_gib_l2c, test chosen by +test=NAME).
# Sources: the RTL file lists, the testbench (dv/top/gib_tb_top.f: agents, reference model,
# scoreboard, environment, tests) and every bound checker under dv/assert/.
DVTOP_FILES := rtl/pkg/gib_pkg.f rtl/if/gib_if.f rtl/common/gib_common_a.f \
    rtl/common/gib_common_b.f rtl/port/gib_port.f rtl/xbar/gib_xbar.f rtl/bank/gib_bank.f \
    rtl/mem/gib_mem.f rtl/prefetch/gib_prefetch.f rtl/regs/gib_regs.f rtl/pwr/gib_pwr.f \
    rtl/maint/gib_maint.f rtl/top/gib_top.f dv/top/gib_tb_top.f \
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

TESTS += top_perf_wr_bw
top_perf_wr_bw_TOP    := tb_gib_l2c
top_perf_wr_bw_FILES  := $(DVTOP_FILES)
top_perf_wr_bw_ARGS   := +test=perf_wr_bw +seed=1
top_perf_wr_bw_CONFIG := datacenter_nvme

TESTS += top_arstall
top_arstall_TOP    := tb_gib_l2c
top_arstall_FILES  := $(DVTOP_FILES)
top_arstall_ARGS   := +test=arstall +seed=1
top_arstall_CONFIG := datacenter_nvme

TESTS += top_arstall_client
top_arstall_client_TOP    := tb_gib_l2c
top_arstall_client_FILES  := $(DVTOP_FILES)
top_arstall_client_ARGS   := +test=arstall +seed=1
top_arstall_client_CONFIG := dramless_client

# Prefetcher at the top level: benefit on the four-core kernel (dv/tests/cases/
# gib_pf_kernel_4core.svh), the history-ring overwrite race, partitions, the no-prefetch hint
# and masked ways
TESTS += top_perf_prefetch
top_perf_prefetch_TOP    := tb_gib_l2c
top_perf_prefetch_FILES  := $(DVTOP_FILES)
top_perf_prefetch_ARGS   := +test=perf_prefetch +seed=1
top_perf_prefetch_CONFIG := datacenter_nvme

TESTS += top_pf_race
top_pf_race_TOP    := tb_gib_l2c
top_pf_race_FILES  := $(DVTOP_FILES)
top_pf_race_ARGS   := +test=pf_race +seed=1
top_pf_race_CONFIG := datacenter_nvme

TESTS += top_pf_race_client
top_pf_race_client_TOP    := tb_gib_l2c
top_pf_race_client_FILES  := $(DVTOP_FILES)
top_pf_race_client_ARGS   := +test=pf_race +seed=1
top_pf_race_client_CONFIG := dramless_client

TESTS += top_pf_part
top_pf_part_TOP    := tb_gib_l2c
top_pf_part_FILES  := $(DVTOP_FILES)
top_pf_part_ARGS   := +test=pf_part +seed=1
top_pf_part_CONFIG := datacenter_nvme

TESTS += top_pf_part_client
top_pf_part_client_TOP    := tb_gib_l2c
top_pf_part_client_FILES  := $(DVTOP_FILES)
top_pf_part_client_ARGS   := +test=pf_part +seed=1
top_pf_part_client_CONFIG := dramless_client

TESTS += top_pf_nopf
top_pf_nopf_TOP    := tb_gib_l2c
top_pf_nopf_FILES  := $(DVTOP_FILES)
top_pf_nopf_ARGS   := +test=pf_nopf +seed=1
top_pf_nopf_CONFIG := datacenter_nvme

TESTS += top_pf_nopf_client
top_pf_nopf_client_TOP    := tb_gib_l2c
top_pf_nopf_client_FILES  := $(DVTOP_FILES)
top_pf_nopf_client_ARGS   := +test=pf_nopf +seed=1
top_pf_nopf_client_CONFIG := dramless_client

TESTS += top_pf_ways
top_pf_ways_TOP    := tb_gib_l2c
top_pf_ways_FILES  := $(DVTOP_FILES)
top_pf_ways_ARGS   := +test=pf_ways +seed=1
top_pf_ways_CONFIG := datacenter_nvme

TESTS += top_pf_ways_client
top_pf_ways_client_TOP    := tb_gib_l2c
top_pf_ways_client_FILES  := $(DVTOP_FILES)
top_pf_ways_client_ARGS   := +test=pf_ways +seed=1
top_pf_ways_client_CONFIG := dramless_client

# Atomics and exclusives at the top

TESTS += top_atomic_counters
top_atomic_counters_TOP    := tb_gib_l2c
top_atomic_counters_FILES  := $(DVTOP_FILES)
top_atomic_counters_ARGS   := +test=atomic_counters +seed=1
top_atomic_counters_CONFIG := datacenter_nvme

TESTS += top_atomic_counters_client
top_atomic_counters_client_TOP    := tb_gib_l2c
top_atomic_counters_client_FILES  := $(DVTOP_FILES)
top_atomic_counters_client_ARGS   := +test=atomic_counters +seed=1
top_atomic_counters_client_CONFIG := dramless_client

TESTS += top_excl_spinlock
top_excl_spinlock_TOP    := tb_gib_l2c
top_excl_spinlock_FILES  := $(DVTOP_FILES)
top_excl_spinlock_ARGS   := +test=excl_spinlock +seed=1
top_excl_spinlock_CONFIG := datacenter_nvme

TESTS += top_excl_spinlock_client
top_excl_spinlock_client_TOP    := tb_gib_l2c
top_excl_spinlock_client_FILES  := $(DVTOP_FILES)
top_excl_spinlock_client_ARGS   := +test=excl_spinlock +seed=1
top_excl_spinlock_client_CONFIG := dramless_client

TESTS += top_atomic_cas
top_atomic_cas_TOP    := tb_gib_l2c
top_atomic_cas_FILES  := $(DVTOP_FILES)
top_atomic_cas_ARGS   := +test=atomic_cas +seed=1
top_atomic_cas_CONFIG := datacenter_nvme

TESTS += top_atomic_cas_client
top_atomic_cas_client_TOP    := tb_gib_l2c
top_atomic_cas_client_FILES  := $(DVTOP_FILES)
top_atomic_cas_client_ARGS   := +test=atomic_cas +seed=1
top_atomic_cas_client_CONFIG := dramless_client

TESTS += top_atomic_miss
top_atomic_miss_TOP    := tb_gib_l2c
top_atomic_miss_FILES  := $(DVTOP_FILES)
top_atomic_miss_ARGS   := +test=atomic_miss +seed=1
top_atomic_miss_CONFIG := datacenter_nvme

TESTS += top_atomic_miss_client
top_atomic_miss_client_TOP    := tb_gib_l2c
top_atomic_miss_client_FILES  := $(DVTOP_FILES)
top_atomic_miss_client_ARGS   := +test=atomic_miss +seed=1
top_atomic_miss_client_CONFIG := dramless_client

TESTS += top_atomic_random
top_atomic_random_TOP    := tb_gib_l2c
top_atomic_random_FILES  := $(DVTOP_FILES)
top_atomic_random_ARGS   := +test=atomic_random +seed=1
top_atomic_random_CONFIG := datacenter_nvme

TESTS += top_atomic_random_client
top_atomic_random_client_TOP    := tb_gib_l2c
top_atomic_random_client_FILES  := $(DVTOP_FILES)
top_atomic_random_client_ARGS   := +test=atomic_random +seed=1
top_atomic_random_client_CONFIG := dramless_client

TESTS += top_atomic_random_s2
top_atomic_random_s2_TOP    := tb_gib_l2c
top_atomic_random_s2_FILES  := $(DVTOP_FILES)
top_atomic_random_s2_ARGS   := +test=atomic_random +seed=2
top_atomic_random_s2_CONFIG := datacenter_nvme

TESTS += top_atomic_random_s3
top_atomic_random_s3_TOP    := tb_gib_l2c
top_atomic_random_s3_FILES  := $(DVTOP_FILES)
top_atomic_random_s3_ARGS   := +test=atomic_random +seed=3
top_atomic_random_s3_CONFIG := datacenter_nvme

TESTS += top_atomic_illegal
top_atomic_illegal_TOP    := tb_gib_l2c
top_atomic_illegal_FILES  := $(DVTOP_FILES)
top_atomic_illegal_ARGS   := +test=atomic_illegal +seed=1
top_atomic_illegal_CONFIG := datacenter_nvme

TESTS += top_atomic_illegal_client
top_atomic_illegal_client_TOP    := tb_gib_l2c
top_atomic_illegal_client_FILES  := $(DVTOP_FILES)
top_atomic_illegal_client_ARGS   := +test=atomic_illegal +seed=1
top_atomic_illegal_client_CONFIG := dramless_client

# Register block at the top level over APB (pclk period and phase set by plusargs)
TESTS += top_apb_regs
top_apb_regs_TOP    := tb_gib_l2c
top_apb_regs_FILES  := $(DVTOP_FILES)
top_apb_regs_ARGS   := +test=apb_regs +seed=1
top_apb_regs_CONFIG := datacenter_nvme

TESTS += top_apb_regs_client
top_apb_regs_client_TOP    := tb_gib_l2c
top_apb_regs_client_FILES  := $(DVTOP_FILES)
top_apb_regs_client_ARGS   := +test=apb_regs +seed=2 +pclk_half_ps=3700 +pclk_phase_ps=1234
top_apb_regs_client_CONFIG := dramless_client

TESTS += top_apb_errors
top_apb_errors_TOP    := tb_gib_l2c
top_apb_errors_FILES  := $(DVTOP_FILES)
top_apb_errors_ARGS   := +test=apb_errors +seed=1
top_apb_errors_CONFIG := datacenter_nvme

TESTS += top_apb_errors_client
top_apb_errors_client_TOP    := tb_gib_l2c
top_apb_errors_client_FILES  := $(DVTOP_FILES)
top_apb_errors_client_ARGS   := +test=apb_errors +seed=2 +pclk_half_ps=6100 +pclk_phase_ps=2500
top_apb_errors_client_CONFIG := dramless_client

TESTS += top_apb_counters
top_apb_counters_TOP    := tb_gib_l2c
top_apb_counters_FILES  := $(DVTOP_FILES)
top_apb_counters_ARGS   := +test=apb_counters +seed=1 +pclk_half_ps=3700 +pclk_phase_ps=700
top_apb_counters_CONFIG := datacenter_nvme

TESTS += top_apb_counters_client
top_apb_counters_client_TOP    := tb_gib_l2c
top_apb_counters_client_FILES  := $(DVTOP_FILES)
top_apb_counters_client_ARGS   := +test=apb_counters +seed=1
top_apb_counters_client_CONFIG := dramless_client

TESTS += top_apb_config
top_apb_config_TOP    := tb_gib_l2c
top_apb_config_FILES  := $(DVTOP_FILES)
top_apb_config_ARGS   := +test=apb_config +seed=1
top_apb_config_CONFIG := datacenter_nvme

TESTS += top_apb_config_client
top_apb_config_client_TOP    := tb_gib_l2c
top_apb_config_client_FILES  := $(DVTOP_FILES)
top_apb_config_client_ARGS   := +test=apb_config +seed=1 +pclk_half_ps=4300 +pclk_phase_ps=1900
top_apb_config_client_CONFIG := dramless_client

# Maintenance commands over APB (clean, invalidate, clean-invalidate; beside traffic)

TESTS += top_maint_clean
top_maint_clean_TOP    := tb_gib_l2c
top_maint_clean_FILES  := $(DVTOP_FILES)
top_maint_clean_ARGS   := +test=maint_clean +seed=1
top_maint_clean_CONFIG := datacenter_nvme

TESTS += top_maint_clean_client
top_maint_clean_client_TOP    := tb_gib_l2c
top_maint_clean_client_FILES  := $(DVTOP_FILES)
top_maint_clean_client_ARGS   := +test=maint_clean +seed=2
top_maint_clean_client_CONFIG := dramless_client

TESTS += top_maint_inval
top_maint_inval_TOP    := tb_gib_l2c
top_maint_inval_FILES  := $(DVTOP_FILES)
top_maint_inval_ARGS   := +test=maint_inval +seed=1
top_maint_inval_CONFIG := datacenter_nvme

TESTS += top_maint_inval_client
top_maint_inval_client_TOP    := tb_gib_l2c
top_maint_inval_client_FILES  := $(DVTOP_FILES)
top_maint_inval_client_ARGS   := +test=maint_inval +seed=2
top_maint_inval_client_CONFIG := dramless_client

TESTS += top_maint_traffic
top_maint_traffic_TOP    := tb_gib_l2c
top_maint_traffic_FILES  := $(DVTOP_FILES)
top_maint_traffic_ARGS   := +test=maint_traffic +seed=1
top_maint_traffic_CONFIG := datacenter_nvme

TESTS += top_maint_traffic_client
top_maint_traffic_client_TOP    := tb_gib_l2c
top_maint_traffic_client_FILES  := $(DVTOP_FILES)
top_maint_traffic_client_ARGS   := +test=maint_traffic +seed=2
top_maint_traffic_client_CONFIG := dramless_client
