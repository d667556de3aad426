# Layout, equivalence and gate-level command lines, included by the top Makefile

LAYOUT_THREADS ?= 4
# equivalence: threads and wall budget in seconds of one check
EQUIV_THREADS ?= 2
EQUIV_BUDGET ?= 3600
# reset inputs held low before the compare (empty: every start state of the netlist)
EQUIV_RESET ?=
# with a reset: what the registers that it leaves unset may start as (empty: the checker's default)
EQUIV_UNSET ?=
PNR_CORES ?= 4
SRAM_LIB_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
CELL_LIB_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell

# netlist for layout and equivalence: $(1) file list, $(2) top, $(3) BUILD value, $(4) output folder,
# $(5) CHANNELS value
LAYOUT_SYNTH_CMD = rm -rf $(4) && mkdir -p $(4) && \
  gatesyn --run-record $(4)/run.json tools/layout_synth.tcl $(2) $(3) $(1) $(SYNTH_SDC) $(4) \
    '$(SYNTH_UNITS)' '$(ELAB_BLACKBOX)' $(LAYOUT_THREADS) $(5)

# OpenROAD-flow-scripts on laypnr: $(1) build name, $(2) netlist, $(3) work folder.
# The outer make's flags are dropped, so that BUILD and the like do not reach the flow's make.
PNR_CMD = rm -rf $(3) && mkdir -p $(3) && \
  env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) -C $(3) -f $(FLOW_HOME)/Makefile \
    DESIGN_CONFIG=$(abspath syn/layout/$(1)/config.mk) LAYOUT_NETLIST=$(abspath $(2)) \
    OPENROAD_EXE=$$(command -v laypnr) NUM_CORES=$(PNR_CORES) finish

# The same flow from its last finished stage, after a hook or a report was changed. Without the -o
# the flow's make would take the netlist step, and so every stage, as out of date.
PNR_RESUME_CMD = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) -C $(3) -f $(FLOW_HOME)/Makefile \
    DESIGN_CONFIG=$(abspath syn/layout/$(1)/config.mk) LAYOUT_NETLIST=$(abspath $(2)) \
    OPENROAD_EXE=$$(command -v laypnr) NUM_CORES=$(PNR_CORES) WORK_HOME=$(abspath $(3)) \
    -o $(abspath $(3))/results/ihp-sg13g2/rbx_$(1)/base/1_2_yosys.v \
    -o $(abspath $(3))/results/ihp-sg13g2/rbx_$(1)/base/1_2_yosys.sdc finish

# the final report step alone, with its hook, on a finished layout
PNR_REPORT_CMD = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL $(MAKE) -C $(3) -f $(FLOW_HOME)/Makefile \
    DESIGN_CONFIG=$(abspath syn/layout/$(1)/config.mk) LAYOUT_NETLIST=$(abspath $(2)) \
    OPENROAD_EXE=$$(command -v laypnr) NUM_CORES=$(PNR_CORES) WORK_HOME=$(abspath $(3)) do-6_report

# figures of a finished layout: $(1) flow work folder, $(2) build name, $(3) summary file
PNR_SUMMARY_CMD = python3 tools/layout_summary.py $(1) $(2) $(3)

# equivalence of a netlist against the RTL: $(1) file list, $(2) top, $(3) BUILD value,
# $(4) netlist, $(5) stages folder or empty, $(6) work folder, $(7) CHANNELS value.
# eqcheck refuses inputs in its own folder, so they go one folder below it.
EQUIV_CMD = rm -rf $(6) && mkdir -p $(6)/in && cp $(4) $(6)/in/netlist.v && \
  $(if $(strip $(5)),cp -r $(strip $(5)) $(6)/in/stages &&) \
  gatesyn ref --top $(2) --lib $(CELL_LIB_DIR)/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
    $(foreach m,$(ELAB_BLACKBOX),--lib $(SRAM_LIB_DIR)/lib/$(m)_slow_1p08V_125C.lib --blackbox $(m)) \
    --findings $(6)/in/findings.txt -o $(6)/in/ref.v \
    -I rtl/include -G BUILD=$(3) -G CHANNELS=$(7) -f rtl/rbx_ram_models.f -f $(1) && \
  EQUIV_THREADS=$(EQUIV_THREADS) EQUIV_BUDGET=$(EQUIV_BUDGET) EQUIV_RESET="$(EQUIV_RESET)" EQUIV_UNSET="$(EQUIV_UNSET)" python3 tools/equiv_job.py $(6) $(2) $(if $(strip $(5)),in/stages) \
    $(CELL_LIB_DIR)/lib/sg13g2_stdcell_slow_1p08V_125C.lib \
    $(foreach m,$(ELAB_BLACKBOX),$(SRAM_LIB_DIR)/lib/$(m)_slow_1p08V_125C.lib) && \
  cd $(6) && eqcheck --config job.yaml

# gate-level simulation from X with the kit's cell models: $(1) file list, $(2) top, $(3) seed,
# $(4) plusargs, $(5) cache folder, $(6) netlist
GATE_SIM_CMD = poppy sim --cache $(5) -f $(1) $(CELL_LIB_DIR)/verilog/sg13g2_udp.v \
  $(CELL_LIB_DIR)/verilog/sg13g2_stdcell.v $(6) --top $(2) --seed $(3) -nospecify $(4)
