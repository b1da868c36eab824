# Top-level tests of tracking reads (Snoop filter and coherent ports chapter: Directory,
# Decisions at T3) against a victim waiting for its write response, a fetch answered with a
# memory error and a cache-as-RAM window line (testbench tb_gib_l2c, test chosen by +test=NAME;
# the top-level build of dvtop.mk is shared). Each test runs in both configurations:
# top_<name> in datacenter_nvme (seed 1), its _client twin in dramless_client (seed 2).

$(eval $(call dvtop_pair,track_vb,+test=track_vb))
$(eval $(call dvtop_pair,track_err,+test=track_err))
$(eval $(call dvtop_pair,track_car,+test=track_car))
