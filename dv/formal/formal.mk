# dv/formal/formal.mk: SymbiYosys proofs of small control blocks. Included by the top Makefile;
# run from the repository root.
#
#   make formal          Each dv/formal/*.sby with every task it defines (sby -f), each in
#                        $(FORMAL_OUT)/<name>/; a proof passes only if sby prints DONE (PASS) for
#                        every task and exits 0. A failed or undecided proof (FAIL, UNKNOWN,
#                        ERROR), a missing tool or a time-out (FORMAL_TIMEOUT seconds per .sby)
#                        fails the target. One line per proof and a summary "N passed, M failed".
# The harnesses (dv/formal/gib_fv_*.sv) state each property as a clocked assertion of one
# expression, which Yosys reads for the proof and Verilator runs as concurrent SVA in the test
# fv_sim (dv/formal/tb_gib_fv.sv, random stimulus within the same assumptions).

FORMAL_OUT     ?= build/formal
FORMAL_TIMEOUT ?= 900
FORMAL_SBY     := $(sort $(wildcard dv/formal/*.sby))
FORMAL_LOGS    := $(foreach f,$(FORMAL_SBY),$(FORMAL_OUT)/$(basename $(notdir $(f))).log)

.PHONY: formal formal-tools

formal: $(FORMAL_LOGS)
	@[ -n "$(FORMAL_SBY)" ] || echo "error: no proof in dv/formal/"
	@$(call report,formal,$(FORMAL_LOGS),FAIL|UNKNOWN|ERROR|error|failed assertion) && \
	  [ -n "$(FORMAL_SBY)" ]

formal-tools:
	@$(call need,sby yosys yosys-smtbmc yices-smt2 timeout)
	@yosys -q -p 'help read_slang' > /dev/null || \
	  { echo "error: yosys has no read_slang" >&2; exit 1; }

# sby runs in the folder of the .sby file (its [files] are relative to it); its work folders
# are $(FORMAL_OUT)/<name> (no tasks) or $(FORMAL_OUT)/<name>_<task>, replaced at each run (-f).
# Every task's log must end in DONE (PASS).
$(FORMAL_OUT)/%.log: FORCE | formal-tools
	@$(call job,$@,mkdir -p $(FORMAL_OUT) && cd dv/formal && timeout $(FORMAL_TIMEOUT) \
	  sby -f $*.sby --prefix $(abspath $(FORMAL_OUT))/$* && \
	  logs=$$(ls $(abspath $(FORMAL_OUT))/$*/logfile.txt \
	  $(abspath $(FORMAL_OUT))/$*_*/logfile.txt 2> /dev/null; true) && \
	  n=$$(echo "$$logs" | wc -w) && p=$$(cat $$logs | grep -c 'DONE .PASS') && \
	  echo "$$p of $$n tasks passed" && [ $$n -gt 0 ] && [ $$p = $$n ])
