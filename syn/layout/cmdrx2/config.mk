# Command-receiver build with two uplink channels (BUILD = 2, CHANNELS = 2)
LAYOUT_BUILD = cmdrx2
export DESIGN_NICKNAME = rbx_cmdrx2

# acquisition banks and power of each channel (six 1024 x 32)
LAYOUT_MACROS = RM_IHPSG13_1P_1024x32_c2_bm_bist

export CORE_UTILIZATION = 45
export PLACE_DENSITY = 0.60

include $(dir $(lastword $(MAKEFILE_LIST)))../common.mk
