# Mutation testing: make mutants runs every deliberate test bug of the tables MUTANT_TABLES with
# dv/mutants/run.sh (each on its own copy of the repository under MUTANTS_OUT, with its own
# build) and fails if any survives or cannot be run. MUTANTS_JOBS mutants run at a time (each
# then builds with one compile job); MUTANTS_IDS restricts the run to some ids.
MUTANT_TABLES ?= dv/mutants/cells.tsv dv/mutants/rtl.tsv
MUTANTS_OUT ?= build/mutants
MUTANTS_JOBS ?= 1
MUTANTS_IDS ?=

.PHONY: mutants
mutants:
	dv/mutants/run.sh -j $(MUTANTS_JOBS) -o $(MUTANTS_OUT) $(MUTANT_TABLES) $(MUTANTS_IDS)
