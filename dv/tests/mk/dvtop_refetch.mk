# Top-level tests of a refetch of a clean line with an uncorrectable word that a tracking read
# meets or an L1 holds (Errors chapter, Error table; Snoop filter and coherent ports chapter:
# Directory, Decisions at T3; testbench tb_gib_l2c, test chosen by +test=NAME; the top-level
# build of dvtop.mk is shared). top_<name> runs in datacenter_nvme (seed 1), its _client twin
# in dramless_client (seed 2). top_refetch_held_two needs three coherent ports and runs in the
# main configuration alone (the smallest has one coherent port).

$(eval $(call dvtop_pair,refetch_track_ue,+test=refetch_track_ue))
$(eval $(call dvtop_pair,refetch_held_shared,+test=refetch_held_shared))
$(eval $(call dvtop_pair,refetch_held_unique,+test=refetch_held_unique))

TESTS += top_refetch_held_two
top_refetch_held_two_TOP    := tb_gib_l2c
top_refetch_held_two_FILES   = $(DVTOP_FILES)
top_refetch_held_two_ARGS   := +test=refetch_held_two +seed=1
top_refetch_held_two_CONFIG := datacenter_nvme

# A partial WriteBack of the unique holder (port 0 driven by the test's ACE requester) that
# meets an uncorrectable word of the line's clean copy, in both configurations; a refetched
# non-shareable exclusive write whose back-invalidation brings another L1's dirty data: two
# coherent ports, the main configuration alone.
$(eval $(call dvtop_pair,refetch_partial_wb,+test=refetch_partial_wb))
$(eval $(call dvtop_one,refetch_excl_armed,+test=refetch_excl_armed +seed=1,datacenter_nvme))

# FIXED reads of 2, 4 and 8 beats (one line request per beat) and eight back-to-back
# single-beat reads from every port, each over a clean line with an uncorrectable word.
$(eval $(call dvtop_pair,refetch_fixed_ue,+test=refetch_fixed_ue))

# FIXED reads of 2, 4 and 8 beats and eight single-beat reads from the ports in turn, each over
# a clean line whose word 2 the cache holds poisoned (an L1's CDPOISON, then a clean by range).
$(eval $(call dvtop_pair,refetch_poison_ue,+test=refetch_poison_ue))

# Requests racing a refetch: two uncorrectable lines of one set read at once from every port
# (single beats and FIXED reads of 8 beats), the refetch with every MSHR of its bank held by
# misses, a clean by range while reads wait for the refetch, a partial write beside reads.
$(eval $(call dvtop_pair,refetch_race,+test=refetch_race))

# Two refetches of one set close together, one of them of a line L1 0 holds: a FIXED read of
# 2 beats and two single-beat reads of the held line, and reads of it and of a second line of
# its set, each over an uncorrectable word.
$(eval $(call dvtop_pair,refetch_probe,+test=refetch_probe))

# Three refetches of one set queued together behind a burst of reads, two of them of lines L1 0
# holds, with read misses of other sets whose fills reach T1 meanwhile; twelve attempts with the
# reads issued 5 cycles later each time.
$(eval $(call dvtop_pair,refetch_probe2,+test=refetch_probe2))
