# syn/syn.mk: synthesis and layout of gib_l2c_top with the OpenROAD flow scripts ($FLOW_HOME),
# platform ASAP7. Included by the top Makefile; run from the repository root.
#
#   make synth [CONFIG=name]  Synthesis of one configuration (default datacenter_nvme, the main
#                             one; or dramless_client), then static timing of the synthesized
#                             netlist at the WC and BC corners (syn/sta_corners.tcl, before
#                             placement: no wire parasitics) and a summary: cells, area,
#                             macros, worst setup/hold slack per corner.
#   make pnr                  The smallest configuration (dramless_client) through the whole
#                             flow: floorplan, placement, clock tree, route, finish; then timing
#                             of the routed result at both corners with extracted parasitics.
#   make syn-clean [CONFIG=]  Remove build/syn/<config>.
# Outputs: build/syn/<config>/ (the flow's WORK_HOME: logs/, reports/, results/, objects/).
# Settings: syn/config_<config>.mk (shared part syn/config_common.mk), syn/gib_l2c.sdc.
# NUM_CORES defaults to nproc, at most 3 (NUM_CORES=N overrides).

SYN_CONFIGS    := datacenter_nvme dramless_client
SYN_PNR_CONFIG := dramless_client
SYN_CONFIG     := $(or $(CONFIG),datacenter_nvme)
SYN_ROOT       := $(abspath .)
SYN_OUT        ?= $(SYN_ROOT)/build/syn
SYN_WORK        = $(SYN_OUT)/$(1)
SYN_NICK        = gib_l2c_$(1)
SYN_RESULTS     = $(SYN_OUT)/$(1)/results/asap7/gib_l2c_$(1)/base
SYN_REPORTS     = $(SYN_OUT)/$(1)/reports/asap7/gib_l2c_$(1)/base

# The flow, with none of this make's variables or flags leaking into it
SYN_ORFS = unset MAKEFLAGS MFLAGS MAKELEVEL MAKEOVERRIDES; \
           make --no-print-directory -f "$(FLOW_HOME)/Makefile" \
           DESIGN_CONFIG=$(SYN_ROOT)/syn/config_$(1).mk WORK_HOME=$(call SYN_WORK,$(1)) \
           GIB_ROOT=$(SYN_ROOT) $(if $(NUM_CORES),NUM_CORES=$(NUM_CORES))

# Static timing at both corners of one result: $(1) config, $(2) odb, $(3) sdc, $(4) RC mode,
# $(5) report name
SYN_STA = $(call SYN_ORFS,$(1)) run RUN_SCRIPT=$(SYN_ROOT)/syn/sta_corners.tcl \
          RUN_LOG_NAME_STEM=gib_sta_$(5) \
          GIB_STA_ODB=$(2) GIB_STA_SDC=$(3) GIB_STA_RC=$(4) \
          GIB_STA_REPORT=$(call SYN_REPORTS,$(1))/gib_sta_$(5).rpt

.PHONY: synth pnr syn-check syn-clean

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

synth: syn-check
	@mkdir -p $(call SYN_WORK,$(SYN_CONFIG))
	$(call SYN_ORFS,$(SYN_CONFIG)) synth
	$(call SYN_STA,$(SYN_CONFIG),1_synth.odb,1_synth.sdc,none,synth)
	@syn/summary.sh $(call SYN_WORK,$(SYN_CONFIG)) $(call SYN_NICK,$(SYN_CONFIG)) \
	  $(call SYN_REPORTS,$(SYN_CONFIG))/gib_sta_synth.rpt

pnr: syn-check
	@mkdir -p $(call SYN_WORK,$(SYN_PNR_CONFIG))
	$(call SYN_ORFS,$(SYN_PNR_CONFIG)) synth
	$(call SYN_STA,$(SYN_PNR_CONFIG),1_synth.odb,1_synth.sdc,none,synth)
	$(call SYN_ORFS,$(SYN_PNR_CONFIG)) finish
	$(call SYN_STA,$(SYN_PNR_CONFIG),6_final.odb,6_final.sdc,extract,final)
	@syn/summary.sh $(call SYN_WORK,$(SYN_PNR_CONFIG)) $(call SYN_NICK,$(SYN_PNR_CONFIG)) \
	  $(call SYN_REPORTS,$(SYN_PNR_CONFIG))/gib_sta_final.rpt
	@grep -h -E 'violation|DRC|unrouted|antenna' \
	  $(call SYN_REPORTS,$(SYN_PNR_CONFIG))/6_finish.rpt 2> /dev/null | head -n 20 || true

syn-clean:
	rm -rf $(call SYN_WORK,$(SYN_CONFIG))
