# OpenROAD-flow configuration of gib_l2c_top, CONFIG "dramless_client" (smallest), ASAP7.
# Macros of this configuration (2 banks x 4 ways): data RAM per way 64x576 on
#   fakeram7_64x256 x2 + fakeram7_128x64 (rows 0-63); tag RAMs (64x39) and every 1R1W array
#   are 4,096 bits or less, so flops.
# This configuration goes through the whole flow (make pnr).

GIB_CONFIG := dramless_client
GIB_MACROS := fakeram7_64x256 fakeram7_128x64

include $(dir $(lastword $(MAKEFILE_LIST)))config_common.mk

# Macro area about 27,000 um2 (24 macros); the core is sized from CORE_UTILIZATION
export CORE_UTILIZATION = 45
export PLACE_DENSITY    = 0.60
