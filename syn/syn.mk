# syn/syn.mk: synthesis and layout of gib_l2c_top with the OpenROAD flow scripts ($FLOW_HOME),
# platform ASAP7. Included by the top Makefile; run from the repository root.
#
#   make synth [CONFIG=name]  Synthesis of one configuration (default datacenter_nvme, the main
#                             one; or dramless_client), then static timing of the synthesized
#                             netlist at the WC and BC corners (syn/sta_corners.tcl, before
#                             placement: no wire parasitics) and a summary: cells, area,
#                             macros, cells/flops/macros/area per unit (the units are kept as
#                             their own hierarchy through synthesis, SYN_KEEP below), ports
#                             without a delay, worst setup/hold slack per corner.
#   make pnr                  The smallest configuration (dramless_client): synthesis and timing
#                             of the whole top; then, up to SYN_UNIT_LIMIT (40,000) cells, the
#                             whole top through the flow (floorplan, placement, clock tree,
#                             route, finish), past it every distinct unit on its own
#                             (make pnr-units); then timing of each routed result at both
#                             corners with extracted parasitics and a verdict (summary.sh
#                             route: routed, no router violation, no negative slack).
#   make pnr-whole            The whole top of that configuration through the flow, whatever its
#                             size.
#   make pnr-units            Each unit of SYN_UNITS once, one after the other (one layout at a
#                             time): make pnr-unit UNIT=<unit>; fails if any unit fails, or
#                             before any layout if an instance of the top is in no unit (the
#                             top's elaborated design); the last lines name each unit with its
#                             instances in the top.
#   make synth-unit UNIT=u [CONFIG=name]  Synthesis and timing of one unit (gib_<u>) on its own,
#                             from syn/config_unit.mk and the same constraints (default
#                             configuration: the smallest); u is a unit of SYN_UNITS or a part
#                             of the bank (SYN_BANK_PARTS).
#   make pnr-unit UNIT=u [CONFIG=name]    Same, then through the whole flow.
#   make syn-clean [CONFIG=] [UNIT=]      Remove build/syn/<config>[_<unit>].
#   make gls [GLS_STAGE=synth|final]      Gate-level simulation of the smallest configuration's
#                             netlist (synth: results/.../1_2_yosys.v, the synthesized netlist;
#                             final: 6_final.v, routed, from a whole-top layout only;
#                             GLS_NETLIST=file overrides) in
#                             Icarus with the platform's standard-cell models (*RVT*.v, empty.v)
#                             and the RAM macro models of dv/gls/ (the RAM wrapper's behavioural
#                             model under each macro's name), every flop starting at X: the test
#                             dv/gls/tb_gib_l2c_gls.sv (reset from X, then control outputs known
#                             at every cycle; a directed write/read sequence on port 0 checked
#                             against data it computes itself). Fails on a missing netlist or
#                             tool, a compile error, a port width mismatch, or no TEST PASSED.
#                             Output: build/gls/<stage>/ (GLS_OUT overrides).
#   make gls-rtl              The same testbench on the RTL (Verilator), as the reference run.
#                             Output: build/gls/rtl/ (GLS_RTL_OUT overrides).
# Outputs: build/syn/<config>/ and build/syn/<config>_<unit>/ (the flow's WORK_HOME: logs/,
# reports/, results/, objects/).
# Settings: syn/config_<config>.mk (shared part syn/config_common.mk), syn/config_unit.mk,
# syn/gib_l2c.sdc.
# NUM_CORES defaults to nproc, at most 3 (NUM_CORES=N overrides).
# SYN_KEEP=units|children|none: hierarchy kept through synthesis and counted apart in the
# summary (default: units for the whole top, none for a unit on its own; children: the direct
# blocks of the synthesized top, e.g. make synth-unit UNIT=bank SYN_KEEP=children
# SYN_KEEP_SKIP="u_in u_wdb": the bank's input stage takes the request interface whole and
# leaves its write data credit to the write data buffer).
# SYN_KEEP_SKIP="u_a u_b": instances flattened all the same (e.g. a block with an interface
# output it leaves undriven, which a kept hierarchy reports as a second driver).
# GIB_ABC_JOBS=N: technology mapping in N parallel Yosys jobs of whole modules (default
# NUM_CORES; syn/synth_abc_jobs.tcl); each job is one more process of up to a few GiB.

SYN_CONFIGS     := datacenter_nvme dramless_client
SYN_PNR_CONFIG  := dramless_client
# The units of gib_l2c_top (architecture, section 3), one module each: every unit instance of
# the top is one of these (the bank is laid out as its parts, below); the top's own logic
# (reset synchronizers, cycle counter, wiring) belongs to no unit and is timed with the whole
# top by make synth.
SYN_UNITS       := bank port req_xbar rsp_xbar snp_xbar mem_if prefetch regs maint_engine \
                   pwr_ctrl
# The bank's parts (architecture, section 5: the bank is laid out as its parts), each a module
# under gib_bank: tag pipeline with the tag and pseudo-LRU arrays, data array and SECDED, the
# D1-D2 data stages, MSHR file, victim buffer, response buffers, atomics and exclusives unit,
# and the event outputs (event queues, performance pulses, dirty-line count).
# Each is a unit of make synth-unit / pnr-unit (UNIT=<part>), and the whole top's synthesis
# keeps each as its own hierarchy under its bank (counted apart, and in the bank's total).
SYN_BANK_PARTS  := tag_pipe data_array bank_post mshr_file victim_buffer bank_rsp atomic_unit \
                   bank_evt
SYN_UNIT_LIMIT  := 40000
SYN_CONFIG      := $(or $(CONFIG),datacenter_nvme)
SYN_UNIT_CONFIG := $(or $(CONFIG),$(SYN_PNR_CONFIG))
SYN_ROOT        := $(abspath .)
SYN_OUT         ?= $(SYN_ROOT)/build/syn

# A job is a configuration ("dramless_client") or a unit of one ("dramless_client:bank")
syn_cfg     = $(word 1,$(subst :, ,$(1)))
syn_unit    = $(word 2,$(subst :, ,$(1)))
syn_name    = $(subst :,_,$(1))
SYN_WORK    = $(SYN_OUT)/$(call syn_name,$(1))
SYN_NICK    = gib_l2c_$(call syn_name,$(1))
SYN_RESULTS = $(call SYN_WORK,$(1))/results/asap7/$(call SYN_NICK,$(1))/base
SYN_REPORTS = $(call SYN_WORK,$(1))/reports/asap7/$(call SYN_NICK,$(1))/base
syn_design  = $(if $(call syn_unit,$(1)), \
              DESIGN_CONFIG=$(SYN_ROOT)/syn/config_unit.mk GIB_UNIT=$(call syn_unit,$(1)) \
              GIB_CONFIG=$(call syn_cfg,$(1)), \
              DESIGN_CONFIG=$(SYN_ROOT)/syn/config_$(1).mk)

# The flow, with none of this make's variables or flags leaking into it
SYN_ORFS = unset MAKEFLAGS MFLAGS MAKELEVEL MAKEOVERRIDES; \
           make --no-print-directory -f "$(FLOW_HOME)/Makefile" \
           $(call syn_design,$(1)) WORK_HOME=$(call SYN_WORK,$(1)) \
           GIB_ROOT=$(SYN_ROOT) $(if $(NUM_CORES),NUM_CORES=$(NUM_CORES)) \
           $(if $(GIB_ABC_JOBS),GIB_ABC_JOBS=$(GIB_ABC_JOBS))

# Static timing at both corners of one result: $(1) job, $(2) odb, $(3) sdc, $(4) RC mode,
# $(5) report name
SYN_STA = $(call SYN_ORFS,$(1)) run RUN_SCRIPT=$(SYN_ROOT)/syn/sta_corners.tcl \
          RUN_LOG_NAME_STEM=gib_sta_$(5) \
          GIB_STA_ODB=$(2) GIB_STA_SDC=$(3) GIB_STA_RC=$(4) \
          GIB_STA_REPORT=$(call SYN_REPORTS,$(1))/gib_sta_$(5).rpt

# Hierarchy kept through synthesis, so that its report counts those cells apart (the rest is
# flattened): SYN_KEEP=units (default of the whole top: every unit instance; the rest is the
# top's glue), children (the direct sub-blocks of the design's top: of a unit on its own, its
# blocks) or none (flat; default of a unit on its own, whose netlist is laid out). The list
# goes to the flow in $(WORK_HOME)/gib_keep_modules.txt (syn/config_common.mk).
SYN_KEEP_MODE  = $(or $(SYN_KEEP),$(if $(call syn_unit,$(1)),none,units))
SYN_KEEP_ARGS  = "$(SYN_KEEP_SKIP)" $(call SYN_RESULTS,$(1))/1_1_yosys_canonicalize.rtlil \
                 $(if $(call syn_unit,$(1)),gib_$(call syn_unit,$(1)),gib_l2c_top)
SYN_KEEP_LIST  = case "$(call SYN_KEEP_MODE,$(1))" in \
                   units) syn/keep_modules.sh $(call SYN_KEEP_ARGS,$(1)) \
                          $(if $(call syn_unit,$(1)),,$(SYN_UNITS) \
                          $(addprefix bank/,$(SYN_BANK_PARTS))) ;; \
                   children) syn/keep_modules.sh $(call SYN_KEEP_ARGS,$(1)) ;; \
                   none) : ;; \
                   *) echo "syn: unknown SYN_KEEP '$(SYN_KEEP)' (units, children, none)" >&2; \
                      exit 1 ;; \
                 esac > $(call SYN_WORK,$(1))/gib_keep_modules.txt

# Recipe lines: synthesis, its timing and summary; layout, its timing and verdict ($(1) job)
SYN_SUMMARY = syn/summary.sh $(call SYN_WORK,$(1)) $(call SYN_NICK,$(1)) \
              $(call SYN_REPORTS,$(1))/gib_sta_$(2).rpt $(3)
define SYN_SYNTH_STEPS
@mkdir -p $(call SYN_WORK,$(1))
$(call SYN_ORFS,$(1)) $(call SYN_RESULTS,$(1))/1_1_yosys_canonicalize.rtlil
@$(call SYN_KEEP_LIST,$(1))
$(call SYN_ORFS,$(1)) synth
$(call SYN_STA,$(1),1_synth.odb,1_synth.sdc,none,synth)
@$(call SYN_SUMMARY,$(1),synth)
endef
define SYN_LAYOUT_STEPS
$(call SYN_ORFS,$(1)) finish
$(call SYN_STA,$(1),6_final.odb,6_final.sdc,extract,final)
@$(call SYN_SUMMARY,$(1),final,route)
endef

.PHONY: synth pnr pnr-whole pnr-units synth-unit pnr-unit syn-check syn-unit-check syn-clean \
        gls gls-rtl

syn-check:
	@if [ -z "$(FLOW_HOME)" ]; then echo "syn: FLOW_HOME is not set" >&2; exit 1; fi
	@if [ ! -f "$(FLOW_HOME)/Makefile" ]; then \
	  echo "syn: no flow in FLOW_HOME=$(FLOW_HOME) ($(FLOW_HOME)/Makefile missing)" >&2; exit 1; fi
	@if [ ! -d "$(FLOW_HOME)/platforms/asap7" ]; then \
	  echo "syn: platform asap7 missing in $(FLOW_HOME)/platforms" >&2; exit 1; fi
	@for t in yosys openroad make python3; do \
	  command -v $$t > /dev/null || { echo "syn: tool $$t not on PATH" >&2; exit 1; }; done
	@echo "$(SYN_CONFIGS)" | tr ' ' '\n' | grep -qx "$(SYN_CONFIG)" || \
	  { echo "syn: unknown CONFIG '$(SYN_CONFIG)' (one of: $(SYN_CONFIGS))" >&2; exit 1; }

syn-unit-check: syn-check
	@echo "$(SYN_UNITS) $(SYN_BANK_PARTS)" | tr ' ' '\n' | grep -qx "$(UNIT)" || \
	  { echo "syn: unknown UNIT '$(UNIT)' (one of: $(SYN_UNITS) $(SYN_BANK_PARTS))" >&2; \
	    exit 1; }

synth: syn-check
	$(call SYN_SYNTH_STEPS,$(SYN_CONFIG))

pnr: syn-check
	$(call SYN_SYNTH_STEPS,$(SYN_PNR_CONFIG))
	@cells=$$(syn/summary.sh --cells $(call SYN_REPORTS,$(SYN_PNR_CONFIG))/synth_stat.txt) || \
	  exit 1; \
	if [ "$$cells" -gt $(SYN_UNIT_LIMIT) ]; then \
	  echo "syn: $(SYN_PNR_CONFIG) has $$cells cells, past $(SYN_UNIT_LIMIT): unit by unit"; \
	  $(MAKE) --no-print-directory pnr-units; \
	else \
	  echo "syn: $(SYN_PNR_CONFIG) has $$cells cells: the whole top"; \
	  $(MAKE) --no-print-directory pnr-whole; \
	fi

pnr-whole: syn-check
	$(call SYN_SYNTH_STEPS,$(SYN_PNR_CONFIG))
	$(call SYN_LAYOUT_STEPS,$(SYN_PNR_CONFIG))

# Every instance one level under the top must be a unit of SYN_UNITS or the top's own glue
# (SYN_GLUE: its reset synchronizers), read from the top's elaborated design; pnr-units stops
# before any layout if one is neither, and its last line names each unit with its instances.
SYN_GLUE        := reset_sync
SYN_TOP_RTLIL    = $(call SYN_RESULTS,$(SYN_PNR_CONFIG))/1_1_yosys_canonicalize.rtlil
SYN_TOP_INSTS    = syn/keep_modules.sh "" $(SYN_TOP_RTLIL) gib_l2c_top \
                   | sed -E 's/^gib_([a-z0-9_]+)[$$]gib_l2c_top[.](.*)$$/\1 \2/'

pnr-units: syn-check
	@mkdir -p $(call SYN_WORK,$(SYN_PNR_CONFIG))
	$(call SYN_ORFS,$(SYN_PNR_CONFIG)) $(SYN_TOP_RTLIL)
	@insts=$$($(SYN_TOP_INSTS)) || exit 1; \
	[ -n "$$insts" ] || { echo "syn: no unit instances in $(SYN_TOP_RTLIL)" >&2; exit 1; }; \
	bad=$$(echo "$$insts" | awk -v ok="$(SYN_UNITS) $(SYN_GLUE)" \
	  'BEGIN { n = split(ok, u, " "); for (i = 1; i <= n; i++) known[u[i]] = 1 } \
	   !($$1 in known) { print $$2 " (gib_" $$1 ")" }'); \
	if [ -n "$$bad" ]; then \
	  echo "syn: instance(s) of the top in no unit of SYN_UNITS (syn/syn.mk):" $$bad >&2; \
	  exit 1; fi
	@failed=""; \
	for u in $(SYN_UNITS); do \
	  $(MAKE) --no-print-directory pnr-unit UNIT=$$u CONFIG=$(SYN_PNR_CONFIG) || \
	    failed="$$failed $$u"; \
	done; \
	if [ -n "$$failed" ]; then echo "syn: layout failed for unit(s):$$failed" >&2; exit 1; fi; \
	echo "syn: every unit of $(SYN_PNR_CONFIG) laid out (unit: instances of the top):"; \
	$(SYN_TOP_INSTS) | awk '{ i[$$1] = i[$$1] " " $$2 } \
	  END { n = split("$(SYN_UNITS)", u, " "); \
	        for (k = 1; k <= n; k++) printf "  %-14s%s\n", u[k], i[u[k]] }'; \
	echo "  the top's own logic ($(SYN_GLUE), cycle counter, wiring): timed with the whole top" \
	  "by make synth and this target's synthesis"

synth-unit: syn-unit-check
	$(call SYN_SYNTH_STEPS,$(SYN_UNIT_CONFIG):$(UNIT))

pnr-unit: syn-unit-check
	$(call SYN_SYNTH_STEPS,$(SYN_UNIT_CONFIG):$(UNIT))
	$(call SYN_LAYOUT_STEPS,$(SYN_UNIT_CONFIG):$(UNIT))

syn-clean:
	rm -rf $(call SYN_WORK,$(if $(UNIT),$(SYN_UNIT_CONFIG):$(UNIT),$(SYN_CONFIG)))

# --- gate-level simulation --------------------------------------------------------------------
GLS_CONFIG   := $(SYN_PNR_CONFIG)
GLS_STAGE    ?= synth
GLS_FILE     := $(if $(filter final,$(GLS_STAGE)),6_final.v,1_2_yosys.v)
GLS_NETLIST  ?= $(call SYN_RESULTS,$(GLS_CONFIG))/$(GLS_FILE)
GLS_OUT      ?= $(SYN_ROOT)/build/gls/$(GLS_STAGE)
GLS_CELL_DIR  = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_CELLS     = $(sort $(wildcard $(GLS_CELL_DIR)/*RVT*.v)) $(GLS_CELL_DIR)/empty.v
GLS_TB       := dv/gls/tb_gib_l2c_gls.sv
# Macro models: the RAM wrapper's behavioural model (no GIB_ASAP7) under each macro's name
GLS_MODELS   := rtl/common/gib_ram_1p.sv rtl/common/gib_ram_1r1w.sv dv/gls/fakeram7_64x256.sv \
                dv/gls/fakeram7_128x64.sv dv/gls/fakeregfile_32x46.sv dv/gls/fakeregfile_64x64.sv
GLS_RTL_FLISTS := rtl/pkg/gib_pkg.f rtl/if/gib_if.f rtl/common/gib_common_a.f \
                  rtl/common/gib_common_b.f rtl/port/gib_port.f rtl/xbar/gib_xbar.f \
                  rtl/bank/gib_bank.f rtl/mem/gib_mem.f rtl/prefetch/gib_prefetch.f \
                  rtl/regs/gib_regs.f rtl/pwr/gib_pwr.f rtl/maint/gib_maint.f \
                  rtl/top/gib_top.f
GLS_TIMEOUT  ?= 1800
GLS_RTL_OUT  ?= $(SYN_ROOT)/build/gls/rtl

gls:
	@for t in iverilog vvp timeout; do \
	  command -v $$t > /dev/null || { echo "gls: tool $$t not on PATH" >&2; exit 1; }; done
	@[ -n "$(FLOW_HOME)" ] && [ -s "$(GLS_CELL_DIR)/empty.v" ] || \
	  { echo "gls: no platform cell models in '$(GLS_CELL_DIR)'" >&2; exit 1; }
	@[ -s "$(GLS_NETLIST)" ] || \
	  { echo "gls: no netlist $(GLS_NETLIST) (run make pnr first)" >&2; exit 1; }
	@mkdir -p $(GLS_OUT)
	@echo "gls: $(GLS_NETLIST)"
	@iverilog -g2012 -DGIB_GLS -s tb_gib_l2c_gls -o $(GLS_OUT)/tb.vvp $(GLS_TB) $(GLS_MODELS) \
	  $(GLS_NETLIST) $(GLS_CELLS) > $(GLS_OUT)/compile.log 2>&1 || \
	  { grep -v '^.*sorry: ifnone' $(GLS_OUT)/compile.log | head -n 20; \
	    echo "gls: FAIL (compile, log $(GLS_OUT)/compile.log)"; exit 1; }
	@! grep -iE 'port .*(expects|width)|unknown module|implicit' $(GLS_OUT)/compile.log || \
	  { echo "gls: FAIL (connection warnings, log $(GLS_OUT)/compile.log)"; exit 1; }
	@cd $(GLS_OUT) && timeout $(GLS_TIMEOUT) vvp -n tb.vvp > run.log 2>&1; rc=$$?; \
	  grep -E '^(ERROR|reset|  valid|memory|cycle|TEST)' $(GLS_OUT)/run.log | head -n 30; \
	  if grep -q 'TEST FAILED' $(GLS_OUT)/run.log; then r="FAIL"; \
	  elif [ $$rc = 124 ]; then r="FAIL (timeout after $(GLS_TIMEOUT) s)"; \
	  elif [ $$rc != 0 ]; then r="FAIL (exit status $$rc)"; \
	  elif ! grep -qE '^TEST PASSED\s*$$' $(GLS_OUT)/run.log; then r="FAIL (no TEST PASSED)"; \
	  else r=PASS; fi; echo "gls $(GLS_STAGE): $$r (log $(GLS_OUT)/run.log)"; [ "$$r" = PASS ]

gls-rtl:
	@command -v verilator > /dev/null || { echo "gls-rtl: verilator not on PATH" >&2; exit 1; }
	@mkdir -p $(GLS_RTL_OUT)
	@verilator --binary --timing --assert -Wno-fatal -O2 -j $(or $(VERILATOR_JOBS),1) \
	  --Mdir $(GLS_RTL_OUT)/obj -o sim --top-module tb_gib_l2c_gls \
	  $(foreach f,$(GLS_RTL_FLISTS),-f $(f)) $(GLS_TB) > $(GLS_RTL_OUT)/build.log 2>&1 || \
	  { tail -n 20 $(GLS_RTL_OUT)/build.log; echo "gls-rtl: FAIL (build)"; exit 1; }
	@cd $(GLS_RTL_OUT) && timeout $(GLS_TIMEOUT) obj/sim > run.log 2>&1; rc=$$?; \
	  grep -E '^(ERROR|reset|  valid|memory|cycle|TEST)' run.log | head -n 30; \
	  if grep -q 'TEST FAILED' run.log; then r="FAIL"; \
	  elif [ $$rc != 0 ]; then r="FAIL (exit status $$rc)"; \
	  elif ! grep -qE '^TEST PASSED\s*$$' run.log; then r="FAIL (no TEST PASSED)"; \
	  else r=PASS; fi; echo "gls-rtl: $$r (log $(GLS_RTL_OUT)/run.log)"; [ "$$r" = PASS ]
