# Top-level tests of the dirty-line recount of a whole-bank sweep with a cache-as-RAM window
# (Bank chapter, Events, status and power; Way lockdown and cache-as-RAM chapter, Maintenance;
# testbench tb_gib_l2c, test chosen by +test=NAME; the top-level build of dvtop.mk is shared).
# Each test runs in both configurations (_client: dramless_client).

$(foreach t,recount_parity recount_release,$(eval $(call dvtop_pair,$(t),+test=$(t))))
