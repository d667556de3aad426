# Ratchaburi-XPDR checks: lint, elaboration, tests and mutants

BUILDS ?= regen transp cmdrx
TOP := rbx_top
BUILD_DIR ?= build
RESULTS := $(BUILD_DIR)/results
JOBS ?= $(shell nproc)
TEST_TIMEOUT ?= 1200
UNITS ?=

# value of the BUILD parameter of each build
build_code.regen := 0
build_code.transp := 1
build_code.cmdrx := 2

include tools/flow.mk
include tools/layout.mk

export JOBS TEST_TIMEOUT

.PHONY: pnr equiv gate-sim
.PHONY: help ci check-tools lint elab test test-long coverage mutants mutants-full formal formal-long mutants-draw mutants-equiv bench-cpll bench-tcd transp-delay-full rng-delay-full transp-arrival-model rgen-edge-model sctc-model model-check synth tool-versions clean
.DEFAULT_GOAL := help

help:
	@echo "make ci            check-tools, lint, elab, test, coverage, formal, mutants and model-check with one summary"
	@echo "make lint          Verilator -Wall and slang on each of BUILDS ($(BUILDS)), with one and two uplink channels"
	@echo "make elab          synthesis lint of each build, with one and two uplink channels"
	@echo "make test          dv/tests/tests.list in the simulator and Verilator (TESTS=names)"
	@echo "make mutants       the rows of dv/mutants/ci.list against the tests that their rows name"
	@echo "make mutants-full  every mutant against its unit's tests and the top-level tests (MUTANT_SCOPE=unit: unit tests only; outside CI)"
	@echo "make test-long     the runs that tests.list moves out of CI (long=) and dv/tests/long.list (outside CI)"
	@echo "make coverage      RTL line and branch coverage and cover points of the Verilator runs of make test"
	@echo "make formal        proofs of dv/formal/*.sby"
	@echo "make formal-long   proofs of dv/formal/long/*.sby, outside CI for their time"
	@echo "make mutants-draw  adds the rows that each unit lacks (UNITS='ddc agc', unit:file, or unit:file:lines for part of a file)"
	@echo "make mutants-equiv equivalence proofs of the mutants in dv/mutants/equiv, eqy and miters from reset (outside CI)"
	@echo "make bench-cpll    carrier loop phase-error bench at full length (outside CI)"
	@echo "make bench-tcd     telecommand loss and Eb/N0 bench at full length (outside CI)"
	@echo "make bench-tcd-4bps Costas and DTTL jitter and the loss estimate at 4 bit/s (outside CI)"
	@echo "make bench-top-cpll carrier phase error at full length at the top level, through the AGC (CHANNEL=1: channel 1; outside CI)"
	@echo "make bench-top-tcd  telecommand loss at 32 kbit/s at full length at the top level, through the AGC (CHANNEL=1: channel 1; outside CI)"
	@echo "make transp-delay-full  transparent delay at every Doppler and chip rate, 1 s records at 100 kchip/s (outside CI)"
	@echo "make rng-delay-full  regenerative delay over 32 arrival phases and at every Doppler and chip rate through a sub-clock path (outside CI)"
	@echo "make transp-arrival-model  transparent delay against arrival phase in the NumPy model, angle at 32 and 8 Msps"
	@echo "make rgen-edge-model  regenerative delay against edge and carrier phase by edge shape, and the DLL against arrival phase, in the NumPy model"
	@echo "make sctc-model    suppressed-carrier telecommand model: theory, loops, matched-filter noise, acquisition (make -j2 runs two at once; outside CI)"
	@echo "make model-check   generator and loop model against the NumPy model"
	@echo "make synth         synthesis of each build at the slow corner, area by unit and worst paths (outside CI)"
	@echo "make layout-synth-BUILD netlist of one build for layout, equivalence and gate level (outside CI)"
	@echo "make pnr           place and route of one build, BUILD=$(BUILD) (pnr-regen, pnr-transp, pnr-cmdrx; outside CI)"
	@echo "make equiv         equivalence of each build's netlist with its RTL (EQUIV_NETLIST=routed for the layout's; outside CI)"
	@echo "make gate-sim      short top-level test of each build's netlist in the simulator (outside CI)"
	@echo "make tool-versions versions of the tools"
	@echo "make clean         remove $(BUILD_DIR)/"

# Run one check: $(1) result file, $(2) label, $(3) log, $(4) command.
# The last log lines are shown on failure.
define check
mkdir -p $(RESULTS) $(dir $(3)); \
if ( $(4) ) >$(3) 2>&1 </dev/null; then result=PASS; else result=FAIL; fi; \
printf '%-6s %s (%s)\n' $$result "$(2)" $(3) | tee -a $(RESULTS)/$(1).txt; \
if [ $$result = FAIL ]; then tail -n 30 $(3); false; fi
endef

check-tools:
	@missing=""; \
	for t in $(FLOW_TOOLS) $(OPEN_TOOLS) g++ shuf timeout; do \
	  command -v $$t >/dev/null 2>&1 || missing="$$missing $$t"; \
	done; \
	if [ -n "$$missing" ]; then echo "missing tools:$$missing"; exit 1; fi

# Lint and elaboration run each build with one uplink channel (lint-regen) and with two
# (lint-regen2, CHANNELS=2).
LINT_BUILDS := $(BUILDS) $(addsuffix 2,$(BUILDS))
# Builds with two uplink channels that are synthesized, laid out, proved and run at gate level
DUAL_BUILDS ?= regen2 cmdrx2
build_of = $(patsubst %2,%,$(1))
channels_of = $(if $(filter %2,$(1)),2,1)

lint: $(addprefix lint-,$(LINT_BUILDS))

lint-%:
	@test -n "$(build_code.$(call build_of,$*))" || { echo "unknown build $*"; exit 1; }
	@rm -f $(RESULTS)/lint-$*.txt; status=0; \
	{ $(call check,lint-$*,lint Verilator $*,$(BUILD_DIR)/lint/$*.verilator.log,\
	  $(call LINT_VERILATOR,rtl/rbx_$(call build_of,$*).f,$(TOP),$(build_code.$(call build_of,$*)),$(call channels_of,$*))); } || status=1; \
	{ $(call check,lint-$*,lint slang $*,$(BUILD_DIR)/lint/$*.slang.log,\
	  $(call LINT_SLANG,rtl/rbx_$(call build_of,$*).f,$(TOP),$(build_code.$(call build_of,$*)),$(call channels_of,$*))); } || status=1; \
	exit $$status

elab: $(addprefix elab-,$(LINT_BUILDS))

elab-%:
	@test -n "$(build_code.$(call build_of,$*))" || { echo "unknown build $*"; exit 1; }
	@rm -f $(RESULTS)/elab-$*.txt
	@$(call check,elab-$*,elab $*,$(BUILD_DIR)/elab/$*.log,\
	  $(call ELAB_CMD,rtl/rbx_$(call build_of,$*).f,$(TOP),$(build_code.$(call build_of,$*)),$(call channels_of,$*)))

test:
	@mkdir -p $(RESULTS); rm -f $(RESULTS)/test.txt
	@TEST_OUT=$(BUILD_DIR)/test RESULTS=$(RESULTS)/test.txt dv/tests/run.sh $(TESTS)

mutants:
	@mkdir -p $(RESULTS); rm -f $(RESULTS)/mutants.txt
	@MUTANT_OUT=$(BUILD_DIR)/mutants RESULTS=$(RESULTS)/mutants.txt dv/mutants/run.sh $(MUTANTS)

# every row against its unit's tests and the top-level tests of its builds (outside CI)
mutants-full:
	@mkdir -p $(RESULTS); rm -f $(RESULTS)/mutants-full.txt
	@MUTANT_MODE=full MUTANT_OUT=$(BUILD_DIR)/mutants-full RESULTS=$(RESULTS)/mutants-full.txt \
	  dv/mutants/run.sh $(MUTANTS)

# The runs that tests.list moves out of CI with long=ENGINES, and the lines of long.list
test-long:
	@mkdir -p $(RESULTS); rm -f $(RESULTS)/test-long.txt; status=0; ran=0; \
	for list in dv/tests/tests.list dv/tests/long.list; do \
	  TEST_MODE=$$([ $$list = dv/tests/tests.list ] && echo long) TEST_LIST=$$list ALLOW_EMPTY=1 \
	    TEST_OUT=$(BUILD_DIR)/test-long RESULTS=$(RESULTS)/test-long.txt TEST_TIMEOUT=7200 \
	    dv/tests/run.sh $(TESTS); code=$$?; \
	  [ $$code = 3 ] || ran=1; [ $$code = 0 ] || [ $$code = 3 ] || status=1; \
	done; \
	if [ $$ran = 0 ]; then echo "FAIL   no tests to run" | tee -a $(RESULTS)/test-long.txt; status=1; fi; \
	exit $$status

coverage:
	@rm -f $(RESULTS)/coverage.txt; mkdir -p $(RESULTS) $(BUILD_DIR)/coverage
	@python3 dv/coverage/report.py --runs $(BUILD_DIR)/test --exclusions dv/coverage/exclusions.tsv \
	  --cover-list dv/coverage/cover_points.txt --known dv/tests/known_issues.list \
	  --results $(RESULTS)/coverage.txt >$(BUILD_DIR)/coverage/report.txt; status=$$?; \
	cat $(BUILD_DIR)/coverage/report.txt; exit $$status

# A proof listed in dv/tests/known_issues.list as "NAME proof fails" reports KNOWN when it ends in a
# counterexample, and fails when it passes or ends any other way, so that the list is mended.
formal:
	@rm -f $(RESULTS)/formal.txt; mkdir -p $(RESULTS) $(BUILD_DIR)/formal; status=0; \
	for proof in dv/formal/*.sby; do \
	  name=$$(basename $$proof .sby); \
	  if grep -q "^$$name proof fails" dv/tests/known_issues.list; then \
	    if ( cd dv/formal && $(call FORMAL_CMD,$$name.sby,$(abspath $(BUILD_DIR))/formal/$$name) ) \
	        >$(BUILD_DIR)/formal/$$name.log 2>&1 </dev/null; then \
	      echo "FAIL   formal $$name passes but is listed as failing ($(BUILD_DIR)/formal/$$name.log)" \
	        | tee -a $(RESULTS)/formal.txt; status=1; \
	    elif grep -q 'DONE (FAIL' $(BUILD_DIR)/formal/$$name.log; then \
	      echo "KNOWN  formal $$name fails, listed ($(BUILD_DIR)/formal/$$name.log)" | tee -a $(RESULTS)/formal.txt; \
	    else \
	      echo "FAIL   formal $$name ended without a counterexample ($(BUILD_DIR)/formal/$$name.log)" \
	        | tee -a $(RESULTS)/formal.txt; status=1; \
	    fi; \
	    continue; \
	  fi; \
	  { $(call check,formal,formal $$name,$(BUILD_DIR)/formal/$$name.log,\
	    cd dv/formal && $(call FORMAL_CMD,$$name.sby,$(abspath $(BUILD_DIR))/formal/$$name)); } || status=1; \
	done; exit $$status

formal-long:
	@rm -f $(RESULTS)/formal-long.txt; status=0; \
	for proof in dv/formal/long/*.sby; do \
	  name=$$(basename $$proof .sby); \
	  { $(call check,formal-long,formal-long $$name,$(BUILD_DIR)/formal/$$name.log,\
	    cd dv/formal/long && $(call FORMAL_CMD,$$name.sby,$(abspath $(BUILD_DIR))/formal/$$name)); } || status=1; \
	done; exit $$status

# Units and shared modules that mutants are drawn from. A draw only adds the rows that a unit
# or file lacks, so drawing every unit again is safe.
MUTANT_UNITS := acq agc cpll ddc dlmod meas racq rdll refsel regs rgen rx tcd xnco cfg_active cordic divu fifo mul sincos

mutants-draw:
	dv/mutants/draw.sh $(or $(UNITS),$(MUTANT_UNITS))

# eqy proofs first, then the sequential miters from reset of dv/mutants/equiv/miters.tsv
mutants-equiv:
	@status=0; for id in $$(ls dv/mutants/equiv | sed -n 's/\.eqy$$//p'); do \
	  EQUIV_KIND=eqy EQUIV_OUT=$(BUILD_DIR)/equiv dv/mutants/equiv/run.sh $$id || status=1; \
	done; \
	for id in $$(awk -F'\t' '!/^#/ && NF && $$1 != "id" { print $$1 }' dv/mutants/equiv/miters.tsv | uniq); do \
	  EQUIV_OUT=$(BUILD_DIR)/equiv-miter dv/mutants/equiv/run.sh $$id || status=1; \
	done; exit $$status

bench-cpll:
	$(MAKE) -C dv/bench/cpll full OUT=$(abspath $(BUILD_DIR))/bench-cpll

bench-tcd:
	$(MAKE) -C dv/bench/tcd full OUT=$(abspath $(BUILD_DIR))/bench-tcd

.PHONY: bench-tcd-4bps
bench-tcd-4bps:
	$(MAKE) -C dv/bench/tcd jitter-4bps OUT=$(abspath $(BUILD_DIR))/bench-tcd

# Carrier phase error and telecommand loss at full length at the top level, through the ADC, the
# DDC and the AGC. Each runs one test of dv/tests/figures.list in the simulator, on channel 0 or,
# with CHANNEL=1, on channel 1 of the two-channel build. The figures are printed even when a
# check fails, and the target fails then too.
CHANNEL ?= 0
figure_test = $(1)$(if $(filter 1,$(CHANNEL)),_ch1)

.PHONY: bench-top-cpll bench-top-tcd
bench-top-cpll:
	@test "$(CHANNEL)" = 0 || test "$(CHANNEL)" = 1 || { echo "CHANNEL must be 0 or 1"; exit 1; }
	@mkdir -p $(RESULTS); rm -f $(RESULTS)/bench-top-cpll.txt
	@TEST_LIST=dv/tests/figures.list TEST_OUT=$(BUILD_DIR)/bench-top RESULTS=$(RESULTS)/bench-top-cpll.txt \
	  ENGINES=sim TEST_TIMEOUT=7200 dv/tests/run.sh $(call figure_test,phase_err_top); status=$$?; \
	grep -h '^PHASE_TOP_RESULT' $(BUILD_DIR)/bench-top/$(call figure_test,phase_err_top)/sim.log || status=1; \
	exit $$status

bench-top-tcd:
	@test "$(CHANNEL)" = 0 || test "$(CHANNEL)" = 1 || { echo "CHANNEL must be 0 or 1"; exit 1; }
	@mkdir -p $(RESULTS); rm -f $(RESULTS)/bench-top-tcd.txt
	@TEST_LIST=dv/tests/figures.list TEST_OUT=$(BUILD_DIR)/bench-top RESULTS=$(RESULTS)/bench-top-tcd.txt \
	  ENGINES=sim TEST_TIMEOUT=7200 dv/tests/run.sh $(call figure_test,tc_loss_top); status=$$?; \
	grep -h '^TC_LOSS_RESULT\|^ideal detector' $(BUILD_DIR)/bench-top/$(call figure_test,tc_loss_top)/sim.log || \
	  status=1; exit $$status

# The 100 kchip/s points run about 66 M clocks each, so they run in the simulator only.
transp-delay-full:
	@mkdir -p $(RESULTS); rm -f $(RESULTS)/transp-delay-full.txt
	@TEST_LIST=dv/tests/meas_transp_full.list TEST_OUT=$(BUILD_DIR)/transp-delay-full \
	  RESULTS=$(RESULTS)/transp-delay-full.txt ENGINES=sim TEST_TIMEOUT=14400 dv/tests/run.sh $(TESTS)

rng-delay-full:
	@mkdir -p $(RESULTS); rm -f $(RESULTS)/rng-delay-full.txt
	@TEST_LIST=dv/tests/rng_delay_full.list TEST_OUT=$(BUILD_DIR)/rng-delay-full \
	  RESULTS=$(RESULTS)/rng-delay-full.txt ENGINES=sim TEST_TIMEOUT=14400 dv/tests/run.sh $(TESTS)

transp-arrival-model:
	@mkdir -p $(BUILD_DIR)/model; rm -f $(BUILD_DIR)/model/transp_arrival.new
	@cd dv/model && for args in "--demod angle32" "--demod angle" "--demod angle32 --chip-clocks 640"; do \
	  python3 transp_arrival.py $$args >>$(abspath $(BUILD_DIR))/model/transp_arrival.new || exit 1; \
	done
	@mv $(BUILD_DIR)/model/transp_arrival.new $(BUILD_DIR)/model/transp_arrival.txt
	@cat $(BUILD_DIR)/model/transp_arrival.txt

rgen-edge-model:
	@mkdir -p $(BUILD_DIR)/model; rm -f $(BUILD_DIR)/model/rgen_edge.new
	@cd dv/model && for args in "--shapes 0,1,2,4" "--shapes 0,4 --chip-clocks 640 --arrivals 8 --carriers 8" \
	  "--shapes 0,4 --no-image --arrivals 8 --carriers 8" "--table"; do \
	  python3 rgen_edge.py $$args >>$(abspath $(BUILD_DIR))/model/rgen_edge.new || exit 1; echo >>$(abspath $(BUILD_DIR))/model/rgen_edge.new; \
	done
	@cd dv/model && python3 rdll_arrival.py >>$(abspath $(BUILD_DIR))/model/rgen_edge.new
	@mv $(BUILD_DIR)/model/rgen_edge.new $(BUILD_DIR)/model/rgen_edge.txt
	@cat $(BUILD_DIR)/model/rgen_edge.txt

# The acquisition runs take a few minutes each, the others less.
SCTC_RUNS := theory mf acq-bpsk acq-qpsk limit-bpsk limit-qpsk lock
sctc_run.theory := sctc_model.py
sctc_run.mf := sctc_mf.py
sctc_run.acq-bpsk := sctc_acq.py --modulation bpsk
sctc_run.acq-qpsk := sctc_acq.py --modulation qpsk
sctc_run.limit-bpsk := sctc_acq.py --modulation bpsk --limit
sctc_run.limit-qpsk := sctc_acq.py --modulation qpsk --limit
sctc_run.lock := sctc_lock_model.py

sctc-model: $(addprefix sctc-model-,$(SCTC_RUNS))
	@cat $(foreach run,$(SCTC_RUNS),$(BUILD_DIR)/model/sctc_$(run).txt)

sctc-model-%:
	@test -n "$(sctc_run.$*)" || { echo "unknown model run $*"; exit 1; }
	@mkdir -p $(BUILD_DIR)/model
	@cd dv/model && python3 $(sctc_run.$*) >$(abspath $(BUILD_DIR))/model/sctc_$*.new
	@mv $(BUILD_DIR)/model/sctc_$*.new $(BUILD_DIR)/model/sctc_$*.txt

# Synthesis keeps these units apart so that their area is reported alone.
SYNTH_SDC := syn/rbx_synth.sdc
SYNTH_UNITS := rbx_regs rbx_rst_ctrl rbx_ddc rbx_agc rbx_acq rbx_cpll rbx_xnco rbx_dlmod rbx_rgen rbx_rdll rbx_racq rbx_tcd rbx_meas

synth: $(addprefix synth-,$(BUILDS) $(DUAL_BUILDS))
	@for build in $(BUILDS) $(DUAL_BUILDS); do echo; cat $(BUILD_DIR)/synth/$$build/summary.txt; done

synth-%:
	@test -n "$(build_code.$(call build_of,$*))" || { echo "unknown build $*"; exit 1; }
	@rm -f $(RESULTS)/synth-$*.txt
	@$(call check,synth-$*,synth $*,$(BUILD_DIR)/synth/$*.log,\
	  $(call SYNTH_CMD,rtl/rbx_$(call build_of,$*).f,$(TOP),$(build_code.$(call build_of,$*)),$(BUILD_DIR)/synth/$*,$*,$(call channels_of,$*)))

# Layout. The netlist for the router and the equivalence check is synthesized again with the
# inner stages kept, from the same constraints and kept units as make synth.
BUILD ?= regen
LAYOUT_SOURCES := $(wildcard rtl/*.v rtl/*.f rtl/include/*.vh rtl/common/*.v rtl/units/*.v) $(SYNTH_SDC) syn/rbx.sdc syn/rbx_reset.sdc

$(BUILD_DIR)/layout/%/synth/$(TOP).v: $(LAYOUT_SOURCES) tools/layout_synth.tcl
	@test -n "$(build_code.$(call build_of,$*))" || { echo "unknown build $*"; exit 1; }
	@rm -f $(RESULTS)/layout-synth-$*.txt
	@$(call check,layout-synth-$*,layout netlist $*,$(BUILD_DIR)/layout/$*/synth.log,\
	  $(call LAYOUT_SYNTH_CMD,rtl/rbx_$(call build_of,$*).f,$(TOP),$(build_code.$(call build_of,$*)),$(BUILD_DIR)/layout/$*/synth,$(call channels_of,$*)))

layout-synth-%: $(BUILD_DIR)/layout/%/synth/$(TOP).v
	@true

# the netlist is a product of its own, never an intermediate file to be removed
.PRECIOUS: $(BUILD_DIR)/layout/%/synth/$(TOP).v

pnr: pnr-$(BUILD)

pnr-%: $(BUILD_DIR)/layout/%/synth/$(TOP).v
	@rm -f $(RESULTS)/pnr-$*.txt
	@start=$$(date +%s); \
	$(call check,pnr-$*,layout $*,$(BUILD_DIR)/layout/$*/flow.log,\
	  $(call PNR_CMD,$*,$<,$(BUILD_DIR)/layout/$*/flow)); status=$$?; \
	echo "layout $*: $$(( ($$(date +%s) - start) / 60 )) min wall"; \
	$(call check,pnr-$*,layout figures $*,$(BUILD_DIR)/layout/$*/summary.log,\
	  $(call PNR_SUMMARY_CMD,$(BUILD_DIR)/layout/$*/flow,$*,$(BUILD_DIR)/layout/$*/summary.txt)) || status=1; \
	cat $(BUILD_DIR)/layout/$*/summary.txt 2>/dev/null; exit $$status

pnr-resume-%: $(BUILD_DIR)/layout/%/synth/$(TOP).v
	@$(call check,pnr-$*,layout $* resumed,$(BUILD_DIR)/layout/$*/resume.log,\
	  $(call PNR_RESUME_CMD,$*,$<,$(BUILD_DIR)/layout/$*/flow)); status=$$?; \
	$(call check,pnr-$*,layout figures $*,$(BUILD_DIR)/layout/$*/summary.log,\
	  $(call PNR_SUMMARY_CMD,$(BUILD_DIR)/layout/$*/flow,$*,$(BUILD_DIR)/layout/$*/summary.txt)) || status=1; \
	cat $(BUILD_DIR)/layout/$*/summary.txt 2>/dev/null; exit $$status

pnr-report-%: $(BUILD_DIR)/layout/%/synth/$(TOP).v
	@$(call check,pnr-$*,layout report $*,$(BUILD_DIR)/layout/$*/report.log,\
	  $(call PNR_REPORT_CMD,$*,$<,$(BUILD_DIR)/layout/$*/flow)); status=$$?; \
	$(call check,pnr-$*,layout figures $*,$(BUILD_DIR)/layout/$*/summary.log,\
	  $(call PNR_SUMMARY_CMD,$(BUILD_DIR)/layout/$*/flow,$*,$(BUILD_DIR)/layout/$*/summary.txt)) || status=1; \
	cat $(BUILD_DIR)/layout/$*/summary.txt 2>/dev/null; exit $$status

pnr-summary-%:
	@$(call PNR_SUMMARY_CMD,$(BUILD_DIR)/layout/$*/flow,$*,$(BUILD_DIR)/layout/$*/summary.txt)

# Equivalence of the synthesized netlist (EQUIV_NETLIST=synth, with the synthesis stages as hints)
# or of the routed one (EQUIV_NETLIST=routed) against the RTL of each build.
EQUIV_NETLIST ?= synth
equiv_netlist.synth = $(BUILD_DIR)/layout/$(1)/synth/$(TOP).v
equiv_netlist.routed = $(BUILD_DIR)/layout/$(1)/flow/results/ihp-sg13g2/rbx_$(1)/base/6_final.v
equiv_stages.synth = $(BUILD_DIR)/layout/$(1)/synth/stages

equiv: $(addprefix equiv-,$(BUILDS) $(DUAL_BUILDS))

equiv-%:
	@test -n "$(build_code.$(call build_of,$*))" || { echo "unknown build $*"; exit 1; }
	@test -f $(call equiv_netlist.$(EQUIV_NETLIST),$*) || \
	  { echo "no $(EQUIV_NETLIST) netlist of $*: run make layout-synth-$* or pnr-$*"; exit 1; }
	@rm -f $(RESULTS)/equiv-$*-$(EQUIV_NETLIST).txt
	@start=$$(date +%s); \
	$(call check,equiv-$*-$(EQUIV_NETLIST),equivalence $(EQUIV_NETLIST) $*,$(BUILD_DIR)/equiv/$*-$(EQUIV_NETLIST).log,\
	  $(call EQUIV_CMD,rtl/rbx_$(call build_of,$*).f,$(TOP),$(build_code.$(call build_of,$*)),$(call equiv_netlist.$(EQUIV_NETLIST),$*),\
	  $(call equiv_stages.$(EQUIV_NETLIST),$*),$(BUILD_DIR)/equiv/$*-$(EQUIV_NETLIST),$(call channels_of,$*))); status=$$?; \
	echo "equivalence $(EQUIV_NETLIST) $*: $$(( $$(date +%s) - start )) s wall"; exit $$status

# Gate-level test of each build's synthesized netlist, with the simulation models of the SRAM macros.
# Synthesis names a second copy of a unit with a suffix (rbx_ddc$1), which the rename must keep.
GATE_TEST.regen = gate_lock
GATE_TEST.transp = gate_lock
GATE_TEST.cmdrx = gate_tc
GATE_TEST.regen2 = gate_dual_switch
GATE_TEST.cmdrx2 = gate_dual_tc
GATE_ARGS ?=

gate-sim: $(addprefix gate-sim-,$(BUILDS) $(DUAL_BUILDS))

gate-sim-%: $(BUILD_DIR)/layout/%/synth/$(TOP).v
	@rm -f $(RESULTS)/gate-sim-$*.txt
	@mkdir -p $(BUILD_DIR)/gate/$*
	@sed -e 's/^module rbx_/module gate_rbx_/' -e 's/^  rbx_\([a-z_0-9$$]* \)/  gate_rbx_\1/' $< > $(BUILD_DIR)/gate/$*/netlist.v
	@sed 's/^module $(TOP) /module $(TOP)_rtl /' rtl/$(TOP).v > $(BUILD_DIR)/gate/$*/$(TOP)_rtl.v
	@start=$$(date +%s); \
	$(call check,gate-sim-$*,gate-level $* $(GATE_TEST.$*),$(BUILD_DIR)/gate/$*/sim.log,\
	  $(call GATE_SIM_CMD,dv/gate/top_$*_gate_files.f,tb_top,1,+TEST=$(GATE_TEST.$*) $(GATE_ARGS),\
	  $(BUILD_DIR)/gate/$*/cache,$(BUILD_DIR)/gate/$*/$(TOP)_rtl.v $(BUILD_DIR)/gate/$*/netlist.v) && grep -q 'TEST PASSED' $(BUILD_DIR)/gate/$*/sim.log); \
	status=$$?; echo "gate-level $*: $$(( ($$(date +%s) - start) / 60 )) min wall"; exit $$status

model-check:
	@rm -f $(RESULTS)/model.txt
	@$(call check,model,model cross-check,$(BUILD_DIR)/model/crosscheck.log,\
	  $(MAKE) -C dv/bench/cpll crosscheck OUT=$(abspath $(BUILD_DIR))/model)

# Every check runs even when an earlier one fails. Each writes PASS, FAIL or
# KNOWN lines to $(RESULTS), and the last line counts them.
ci:
	@rm -rf $(RESULTS) $(BUILD_DIR)/ci-summary.txt; mkdir -p $(RESULTS)
	@$(MAKE) --no-print-directory check-tools || \
	  { echo "FAIL   tools missing" >>$(RESULTS)/tools.txt; }
	@$(MAKE) --no-print-directory -k lint elab test coverage formal mutants model-check; status=$$?; \
	echo; echo "== summary"; \
	cat $(RESULTS)/*.txt 2>/dev/null | grep -E '^(FAIL|KNOWN)'; \
	passed=$$(cat $(RESULTS)/*.txt 2>/dev/null | grep -c '^PASS'); \
	failed=$$(cat $(RESULTS)/*.txt 2>/dev/null | grep -c '^FAIL'); \
	if [ $$status != 0 ] && [ $$failed = 0 ]; then \
	  echo "FAIL   make ended with status $$status"; failed=1; \
	fi; \
	echo "$$passed passed, $$failed failed" | tee $(BUILD_DIR)/ci-summary.txt; \
	test $$failed = 0

clean:
	rm -rf $(BUILD_DIR)
