# OpenROAD-flow configuration of gib_l2c_top, CONFIG "datacenter_nvme" (main), ASAP7.
# Macros of this configuration (4 banks x 16 ways):
#   data RAM per way 256x576: fakeram7_256x256 x2 + fakeram7_256x32 x2
#   tag RAM per way 256x36:   fakeram7_256x32 x2
#   MSHR write-data slots and victim line buffer per bank (1R1W, 32 rows): fakeregfile_32x46
#   memory-interface read beat buffer (1R1W, 64 rows of 256 bits): fakeregfile_64x64 x4
# This configuration is synthesized and timed (make synth).

GIB_CONFIG := datacenter_nvme
GIB_MACROS := fakeram7_256x256 fakeram7_256x32 fakeregfile_32x46 fakeregfile_64x64

include $(dir $(lastword $(MAKEFILE_LIST)))config_common.mk

# Macro area about 460,000 um2 (484 macros)
export CORE_UTILIZATION = 40
export PLACE_DENSITY    = 0.60
