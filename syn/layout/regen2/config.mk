# Regenerative build with two uplink channels (BUILD = 0, CHANNELS = 2)
LAYOUT_BUILD = regen2
export DESIGN_NICKNAME = rbx_regen2

# acquisition banks and power of each channel (six 1024 x 32), ranging folds (one 512 x 32)
LAYOUT_MACROS = RM_IHPSG13_1P_1024x32_c2_bm_bist RM_IHPSG13_1P_512x32_c2_bm_bist

# denser than the one-channel builds, for a 3.6 mm die instead of 3.9 mm
export CORE_UTILIZATION = 55
export PLACE_DENSITY = 0.65

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
