# Top-level tests of exclusive accesses and atomics against the snoop filter, maintenance and
# the exclusive monitor (Atomics and exclusives unit; Snoop filter and coherent ports chapter;
# testbench tb_gib_l2c, test chosen by +test=NAME; the top-level build of dvtop.mk is shared).
# Each test runs in both configurations: top_<name> in datacenter_nvme (seed 1), its _client
# twin in dramless_client (seed 2).

$(eval $(call dvtop_pair,excl_coh_write,+test=excl_coh_write))
$(eval $(call dvtop_pair,excl_coh_read,+test=excl_coh_read))
$(eval $(call dvtop_pair,excl_atomic_rack,+test=excl_atomic_rack))
$(eval $(call dvtop_pair,excl_maint_inval,+test=excl_maint_inval))
$(eval $(call dvtop_pair,excl_id_banks,+test=excl_id_banks))
$(eval $(call dvtop_pair,excl_l1_store_dirty,+test=excl_l1_store_dirty))
$(eval $(call dvtop_pair,excl_l1_store_upgrade,+test=excl_l1_store_upgrade))
$(eval $(call dvtop_pair,excl_l1_store_wb,+test=excl_l1_store_wb))
$(eval $(call dvtop_pair,excl_l1_store_clean,+test=excl_l1_store_clean))
