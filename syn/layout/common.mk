# Layout settings shared by the three builds, included by each build's config.mk.
# LAYOUT_NETLIST comes from the make target that starts the flow.

LAYOUT_DIR := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
SRAM_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram

export PLATFORM = ihp-sg13g2
export DESIGN_NAME = rbx_top
export SYNTH_NETLIST_FILES = $(LAYOUT_NETLIST)
export SDC_FILE = $(LAYOUT_DIR)/$(LAYOUT_BUILD)/constraint.sdc
export LAYOUT_SDC_DIR = $(abspath $(LAYOUT_DIR)/..)

# macros at three corners
export ADDITIONAL_LEFS = $(foreach m,$(LAYOUT_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(LAYOUT_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(LAYOUT_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(LAYOUT_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_GDS = $(foreach m,$(LAYOUT_MACROS),$(SRAM_DIR)/gds/$(m).gds)
export CORNERS = slow fast

# floorplan and macros
export MACRO_PLACE_HALO = 20 20
export PDN_TCL = $(LAYOUT_DIR)/pdn.tcl

# repair
export HOLD_SLACK_MARGIN = 0.2
export TNS_END_PERCENT = 100

# Decap cells break rule M1.b of the sign-off deck, so the rows are filled with fill cells alone.
export FILL_CELLS = sg13g2_fill_1 sg13g2_fill_2

# hooks: reset arcs from placement on, recovery and removal from the clock tree on, and the figures
# of the routed block
# The timer's setting for the reset arcs lasts one stage, so every stage from placement on sets it
# again. The clock tree stage takes it from its own hook.
RESET_ARCS_TCL = $(LAYOUT_DIR)/reset_arcs.tcl
export PRE_GLOBAL_PLACE_SKIP_IO_TCL = $(RESET_ARCS_TCL)
export PRE_IO_PLACEMENT_TCL = $(RESET_ARCS_TCL)
export PRE_GLOBAL_PLACE_TCL = $(RESET_ARCS_TCL)
export PRE_RESIZE_TCL = $(RESET_ARCS_TCL)
export PRE_DETAIL_PLACE_TCL = $(RESET_ARCS_TCL)
export PRE_REPAIR_TIMING_POST_PLACE_TCL = $(RESET_ARCS_TCL)
export PRE_CTS_TCL = $(LAYOUT_DIR)/async_timing.tcl
export PRE_GLOBAL_ROUTE_TCL = $(RESET_ARCS_TCL)
export PRE_DETAIL_ROUTE_TCL = $(RESET_ARCS_TCL)
export PRE_FILLCELL_TCL = $(RESET_ARCS_TCL)
export PRE_DENSITY_FILL_TCL = $(RESET_ARCS_TCL)
export PRE_FINAL_REPORT_TCL = $(RESET_ARCS_TCL)
export POST_CTS_TCL = $(LAYOUT_DIR)/async_report.tcl
export POST_FINAL_REPORT_TCL = $(LAYOUT_DIR)/signoff_report.tcl
