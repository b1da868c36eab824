# Top-level tests of set-and-way, whole-cache and way maintenance and of the maintenance races
# (testbench tb_gib_l2c, test chosen by +test=NAME; the top-level build of dvtop.mk is shared).

TESTS += top_maint_setway
top_maint_setway_TOP    := tb_gib_l2c
top_maint_setway_FILES   = $(DVTOP_FILES)
top_maint_setway_ARGS   := +test=maint_setway +seed=1
top_maint_setway_CONFIG := datacenter_nvme

TESTS += top_maint_whole
top_maint_whole_TOP    := tb_gib_l2c
top_maint_whole_FILES   = $(DVTOP_FILES)
top_maint_whole_ARGS   := +test=maint_whole +seed=1
top_maint_whole_CONFIG := datacenter_nvme

TESTS += top_maint_way
top_maint_way_TOP    := tb_gib_l2c
top_maint_way_FILES   = $(DVTOP_FILES)
top_maint_way_ARGS   := +test=maint_way +seed=1
top_maint_way_CONFIG := datacenter_nvme

TESTS += top_maint_way_noen
top_maint_way_noen_TOP    := tb_gib_l2c
top_maint_way_noen_FILES   = $(DVTOP_FILES)
top_maint_way_noen_ARGS   := +test=maint_way_noen +seed=1
top_maint_way_noen_CONFIG := datacenter_nvme

TESTS += top_maint_race_merge
top_maint_race_merge_TOP    := tb_gib_l2c
top_maint_race_merge_FILES   = $(DVTOP_FILES)
top_maint_race_merge_ARGS   := +test=maint_race_merge +seed=1
top_maint_race_merge_CONFIG := datacenter_nvme

TESTS += top_maint_race_pfway
top_maint_race_pfway_TOP    := tb_gib_l2c
top_maint_race_pfway_FILES   = $(DVTOP_FILES)
top_maint_race_pfway_ARGS   := +test=maint_race_pfway +seed=1
top_maint_race_pfway_CONFIG := datacenter_nvme

TESTS += top_maint_setway_client
top_maint_setway_client_TOP    := tb_gib_l2c
top_maint_setway_client_FILES   = $(DVTOP_FILES)
top_maint_setway_client_ARGS   := +test=maint_setway +seed=2
top_maint_setway_client_CONFIG := dramless_client

TESTS += top_maint_whole_client
top_maint_whole_client_TOP    := tb_gib_l2c
top_maint_whole_client_FILES   = $(DVTOP_FILES)
top_maint_whole_client_ARGS   := +test=maint_whole +seed=2
top_maint_whole_client_CONFIG := dramless_client

TESTS += top_maint_way_client
top_maint_way_client_TOP    := tb_gib_l2c
top_maint_way_client_FILES   = $(DVTOP_FILES)
top_maint_way_client_ARGS   := +test=maint_way +seed=2
top_maint_way_client_CONFIG := dramless_client

TESTS += top_maint_way_noen_client
top_maint_way_noen_client_TOP    := tb_gib_l2c
top_maint_way_noen_client_FILES   = $(DVTOP_FILES)
top_maint_way_noen_client_ARGS   := +test=maint_way_noen +seed=2
top_maint_way_noen_client_CONFIG := dramless_client

TESTS += top_maint_race_merge_client
top_maint_race_merge_client_TOP    := tb_gib_l2c
top_maint_race_merge_client_FILES   = $(DVTOP_FILES)
top_maint_race_merge_client_ARGS   := +test=maint_race_merge +seed=2
top_maint_race_merge_client_CONFIG := dramless_client

TESTS += top_maint_race_pfway_client
top_maint_race_pfway_client_TOP    := tb_gib_l2c
top_maint_race_pfway_client_FILES   = $(DVTOP_FILES)
top_maint_race_pfway_client_ARGS   := +test=maint_race_pfway +seed=2
top_maint_race_pfway_client_CONFIG := dramless_client
