# Top-level tests of the snoop filter (Snoop filter and coherent ports chapter; testbench
# tb_gib_l2c, test chosen by +test=NAME; the top-level build of dvtop.mk is shared). Each test
# runs in both configurations: top_<name> in datacenter_nvme (seed 1), its _client twin in
# dramless_client (seed 2).

$(eval $(call dvtop_pair,snoop_regs,+test=snoop_regs))
$(eval $(call dvtop_pair,snoop_wb_race,+test=snoop_wb_race))
$(eval $(call dvtop_pair,snoop_evict_race,+test=snoop_evict_race))
$(eval $(call dvtop_pair,snoop_dma,+test=snoop_dma))
$(eval $(call dvtop_pair,snoop_timeout,+test=snoop_timeout))
$(eval $(call dvtop_pair,snoop_maint_backinv,+test=snoop_maint_backinv))
$(eval $(call dvtop_pair,snoop_cr_poison,+test=snoop_timeout +case=cr_poison))
