# Top-level tests of way lockdown, lockdown fill and cache-as-RAM (Way lockdown and cache-as-RAM
# chapter; testbench tb_gib_l2c, test chosen by +test=NAME; the top-level build of dvtop.mk is
# shared). Each test runs in both configurations (_client: dramless_client).

$(eval $(call dvtop_one,lock_boot,+test=lock_boot +seed=1,datacenter_nvme))
$(eval $(call dvtop_one,lock_boot_client,+test=lock_boot +seed=2 +bursts=1000,dramless_client))
$(eval $(call dvtop_one,lock_survive,+test=lock_survive +seed=1 +bursts=2000,datacenter_nvme))
$(eval $(call dvtop_one,lock_survive_client,+test=lock_survive +seed=2 +bursts=3000,\
  dramless_client))
$(eval $(call dvtop_one,lock_fetch,+test=lock_fetch +seed=1 +bursts=300,datacenter_nvme))
$(eval $(call dvtop_one,lock_fetch_client,+test=lock_fetch +seed=2,dramless_client))
$(foreach t,lock_errors lock_qch lock_clean_recount lock_maint_clean qret_lock_deny,\
  $(eval $(call dvtop_pair,$(t),+test=$(t))))
