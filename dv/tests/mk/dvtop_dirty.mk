# Top-level tests of the banks' dirty-line count against cache-as-RAM windows (Bank
# microarchitecture, Events, status and power; Way lockdown and cache-as-RAM chapter,
# Maintenance and Q-channel; power controller specification, Quiesce sequence). Testbench
# tb_gib_l2c, test chosen by +test=NAME; the top-level build of dvtop.mk is shared. Each test
# runs in both configurations: top_<name> in datacenter_nvme (seed 1), its _client twin in
# dramless_client (seed 2).

$(foreach t,dirty_win_mid dirty_qclean_win,$(eval $(call dvtop_pair,$(t),+test=$(t))))
