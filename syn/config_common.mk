# Shared OpenROAD-flow settings for gib_l2c_top on ASAP7. Included by syn/config_<name>.mk after
# it has set GIB_CONFIG (the CONFIG parameter of the top) and GIB_MACROS (the RAM macros that
# gib_ram_1p / gib_ram_1r1w tile that configuration's arrays onto with GIB_ASAP7 defined).
# Paths are absolute, from this file's place in the repository (or GIB_ROOT if given).

GIB_ROOT ?= $(abspath $(dir $(lastword $(MAKEFILE_LIST)))..)

ifeq ($(strip $(GIB_CONFIG)),)
  $(error syn/config_common.mk: GIB_CONFIG is not set (include it from syn/config_<name>.mk))
endif

export PLATFORM        = asap7
export DESIGN_NAME     = gib_l2c_top
export DESIGN_NICKNAME = gib_l2c_$(GIB_CONFIG)

# Sources: the repository's file lists, in dependency order, read when make parses this file
GIB_FLISTS := rtl/pkg/gib_pkg.f rtl/if/gib_if.f rtl/common/gib_common_a.f \
              rtl/common/gib_common_b.f rtl/port/gib_port.f rtl/xbar/gib_xbar.f \
              rtl/bank/gib_bank.f rtl/mem/gib_mem.f rtl/prefetch/gib_prefetch.f \
              rtl/regs/gib_regs.f rtl/pwr/gib_pwr.f rtl/maint/gib_maint.f rtl/top/gib_top.f
GIB_FLISTS_MISSING := $(filter-out $(wildcard $(addprefix $(GIB_ROOT)/,$(GIB_FLISTS))), \
                      $(addprefix $(GIB_ROOT)/,$(GIB_FLISTS)))
ifneq ($(strip $(GIB_FLISTS_MISSING)),)
  $(error syn/config_common.mk: missing file list(s): $(GIB_FLISTS_MISSING))
endif
GIB_SOURCES := $(foreach f,$(GIB_FLISTS),$(addprefix $(GIB_ROOT)/, \
               $(shell sed -e 's@//.*@@' -e 's@#.*@@' $(GIB_ROOT)/$(f))))
GIB_SOURCES_MISSING := $(filter-out $(wildcard $(GIB_SOURCES)),$(GIB_SOURCES))
ifneq ($(strip $(GIB_SOURCES_MISSING)),)
  $(error syn/config_common.mk: file lists name missing source(s): $(GIB_SOURCES_MISSING))
endif
export VERILOG_FILES := $(GIB_SOURCES)

# Front end: slang, with the RAM wrappers' and the clock gate's ASAP7 views and the top's
# CONFIG string passed by name (VERILOG_TOP_PARAMS becomes read_slang -G CONFIG="name")
export SYNTH_HDL_FRONTEND = slang
# The RAM wrappers choose flops or macros by the array's shape (their headers)
export VERILOG_DEFINES    = -DGIB_ASAP7
export VERILOG_TOP_PARAMS = CONFIG {"$(GIB_CONFIG)"}
# Without ABC's own adder restructuring, adders keep their fast (carry-lookahead) form
export SYNTH_ARGS         = -noabc
export ADDER_MAP_FILE     =

# Constraints
export SDC_FILE = $(GIB_ROOT)/syn/gib_l2c.sdc

# RAM macros (abstract views and Liberty; the macros have no layout, the platform allows this)
GIB_ASAP7_DIR := $(FLOW_HOME)/platforms/asap7
export ADDITIONAL_LEFS = $(foreach m,$(GIB_MACROS),$(GIB_ASAP7_DIR)/lef/$(m).lef)
export ADDITIONAL_LIBS = $(foreach m,$(GIB_MACROS),$(GIB_ASAP7_DIR)/lib/NLDM/$(m).lib)
# The platform's macros have LEF and Liberty views but no GDS; the platform allows only the
# fakeram ones to stay empty in the merged GDS, the register files are empty cells likewise.
export GDS_ALLOW_EMPTY = (fakeram|fakeregfile).*

# Technology mapping (the Yosys abc pass, same script and target) in parallel jobs of whole
# modules, GIB_ABC_JOBS of them (default NUM_CORES): syn/synth_abc_jobs.tcl around the flow's
# synthesis script. With the units kept as blocks, the serial pass maps one large module after
# the other on one core (the main configuration: four banks, six ports, ...).
export SYNTH_SCRIPT = $(GIB_ROOT)/syn/synth_abc_jobs.tcl

# Corners: synthesis maps at the slow corner; timing is reported at the slow and fast corners
export CORNER       = WC
export CORNERS      = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# Hold repair margin (ps) after clock tree synthesis and global routing: they repair with
# estimated parasitics, and the extracted routed result times some short paths later than the
# estimate (the maintenance engine: 9 input-to-flop paths repaired to 0 ps came out at -13 ps at
# the slow corner), so the repair aims 15 ps above 0. Not more: the response crossbar's 551
# feed-through bits (hold slack about 17 ps after placement) would each take buffers, past the
# repair's limit of buffers (a fifth of the cells). Floorplan repair takes no margin.
export HOLD_SLACK_MARGIN = 15

# Floorplan and placement around the macros
export MACRO_PLACE_HALO  = 2 2
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN       = 2

# Parallel jobs: what the machine has, at most 3 (other builds share it)
GIB_NPROC := $(shell nproc 2>/dev/null || echo 1)
export NUM_CORES ?= $(shell n=$(GIB_NPROC); if [ $$n -gt 3 ]; then echo 3; else echo $$n; fi)

# Modules kept as their own hierarchy through synthesis (their cells counted apart in the
# report): the list that syn/syn.mk writes before synthesis (SYN_KEEP); none without it
GIB_KEEP_FILE := $(WORK_HOME)/gib_keep_modules.txt
export SYNTH_KEEP_MODULES := $(strip $(if $(wildcard $(GIB_KEEP_FILE)), \
                              $(shell cat $(GIB_KEEP_FILE))))
