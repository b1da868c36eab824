# OpenROAD-flow configuration of one unit of gib_l2c_top on its own, ASAP7: the layout of a
# configuration past 40,000 cells is done unit by unit, each distinct unit once (index 0 of a
# repeated one), from this one file and the same constraints (syn/gib_l2c.sdc; clk, with pclk
# for regs, clk_hint for prefetch, and pwr_ctrl's gated clock outputs as generated clocks).
# Set by syn/syn.mk on the flow's command line:
#   GIB_UNIT    bank, port, req_xbar, rsp_xbar, snp_xbar, mem_if, prefetch, regs,
#               maint_engine (maintenance engine) or pwr_ctrl (power and quiesce controller)
#               (top module gib_<unit>),
#               or a part of the bank (architecture, section 5): tag_pipe (tag pipeline with the
#               tag and pseudo-LRU arrays), data_array (data array and SECDED), bank_post (the
#               D1-D2 data stages), mshr_file, victim_buffer, bank_rsp (response buffers),
#               atomic_unit (atomics and exclusives), bank_evt (event queues, performance
#               pulses and the dirty-line count)
#   GIB_CONFIG  the configuration (its syn/config_<name>.mk gives the macros and densities)
# The unit's CONFIG parameter is that name; BANK_INDEX and PORT_INDEX keep their default 0 (a
# part of the bank is that of bank 0). The interface ports of a unit become flat ports of the
# netlist (slang --allow-toplevel-iface-ports), timed like every other port by the constraints.
# The top's own logic (reset synchronizers, cycle counter, wiring and tie-offs) is a few hundred
# cells in no unit; it is timed with the whole top by make synth (and make pnr's synthesis).

GIB_UNITS := bank port req_xbar rsp_xbar snp_xbar mem_if prefetch regs maint_engine pwr_ctrl \
             tag_pipe data_array bank_post mshr_file victim_buffer bank_rsp atomic_unit \
             bank_evt

ifeq ($(filter $(GIB_UNIT),$(GIB_UNITS)),)
  $(error syn/config_unit.mk: GIB_UNIT '$(GIB_UNIT)' is not one of: $(GIB_UNITS))
endif
ifeq ($(wildcard $(dir $(lastword $(MAKEFILE_LIST)))config_$(GIB_CONFIG).mk),)
  $(error syn/config_unit.mk: no syn/config_$(GIB_CONFIG).mk for GIB_CONFIG '$(GIB_CONFIG)')
endif

include $(dir $(lastword $(MAKEFILE_LIST)))config_$(GIB_CONFIG).mk

export DESIGN_NAME      = gib_$(GIB_UNIT)
export DESIGN_NICKNAME  = gib_l2c_$(GIB_CONFIG)_$(GIB_UNIT)
export SYNTH_SLANG_ARGS = --allow-toplevel-iface-ports

# The crossbars and the victim buffer are pin-limited: sized from the cell area at the
# configuration's utilization, their die perimeter is too short for their ports (the request
# crossbar of the smallest configuration has 3,029 pins for about 2,000 positions, the victim
# buffer 1,209 pins for about 1,200; the snoop crossbar, with a line of snoop data on each
# response port and bank output, is taken to be in the same case without a run of its own). A
# lower utilization gives the die the perimeter the pins need; the cells are the same.
ifneq ($(filter $(GIB_UNIT),req_xbar rsp_xbar snp_xbar victim_buffer),)
  export CORE_UTILIZATION = 18
endif
# The power controller watches every bank's request and maintenance interfaces and the prefetch
# events, whole (their monitor modports), so in the smallest configuration it has 2,888 pins for
# about 600 cells (78 um2): its die needs a perimeter of at least 277 um, a core of about
# 5,000 um2, which 1.5% utilization gives.
ifeq ($(GIB_UNIT),pwr_ctrl)
  export CORE_UTILIZATION = 1.5
endif
# The data stages take the whole D1 operation from the tag pipeline, the data RAM's corrected
# line and the response, victim, MSHR slot and atomics unit outputs: in the smallest
# configuration 4,951 pins for 7,245 cells (913 um2), against about 1,980 pin positions at the
# default utilization; the pins need a die perimeter of at least 475 um, a core of about
# 14,000 um2, which 6% utilization gives.
ifeq ($(GIB_UNIT),bank_post)
  export CORE_UTILIZATION = 6
endif
