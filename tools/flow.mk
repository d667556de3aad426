# Tool command lines, included by the top Makefile
FLOW_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# tools that must be on PATH
FLOW_TOOLS := poppy gatesyn laypnr eqcheck
OPEN_TOOLS := verilator slang verible-verilog-format sby

# lint: $(1) file list, $(2) top, $(3) BUILD value, $(4) CHANNELS value
LINT_VERILATOR = verilator --lint-only -Wall -Irtl/include -f rtl/rbx_ram_models.f -f $(1) --top-module $(2) \
  -GBUILD=$(3) -GCHANNELS=$(4)
LINT_SLANG = slang -q -Wextra -Werror -Irtl/include -f rtl/rbx_ram_models.f -f $(1) --top $(2) \
  -G BUILD=$(3) -G CHANNELS=$(4)

# synthesis lint: refuses latches, loops, undriven and multiply driven nets; same arguments as lint
ELAB_BLACKBOX ?= $(shell grep -rhoE '^\s*module\s+RM_IHPSG13_[A-Za-z0-9_]+' rtl 2>/dev/null | awk '{print $$2}' | sort -u)
ELAB_CMD = gatesyn lint --top $(2) --rules chip --no-latches \
  $(foreach m,$(ELAB_BLACKBOX),--blackbox $(m)) -I rtl/include -G BUILD=$(3) -G CHANNELS=$(4) \
  -f rtl/rbx_ram_models.f -f $(1)

# synthesis: $(1) file list, $(2) top, $(3) BUILD value, $(4) output folder, $(5) build name,
# $(6) CHANNELS value.
# The folder is cleared first, so that a report that the run did not write is missing, not stale.
SYNTH_THREADS ?= 4
SYNTH_CMD = rm -rf $(4) && mkdir -p $(4) && \
  gatesyn --run-record $(4)/run.json tools/synth.tcl $(2) $(3) $(1) $(SYNTH_SDC) $(4) \
    '$(SYNTH_UNITS)' '$(ELAB_BLACKBOX)' $(SYNTH_THREADS) $(6) && \
  python3 tools/synth_summary.py $(4) $(5) $(2)

# formal proof: $(1) .sby file in dv/formal, $(2) work folder (replaced)
FORMAL_CMD = sby -f $(1) -d $(2)

# Per-test commands for dv/tests/run.sh. They are shell text that the runner
# evaluates after setting filelist, top, dut, seed, plusargs, cache, obj and covfile.
SIM_RUN = poppy sim --cache "$$cache" -f "$$filelist" --top "$$top" --seed "$$seed" \
  --two-state=random:$$seed --two-state-module "$$dut" $$plusargs
SIM_ELAB = poppy elab -f "$$filelist" --top "$$top"
# The generated C++ is compiled at -O1, which takes a fifth less time than the default -Os and
# runs as fast; the coverage counts are the same. The runtime library is compiled once a run
# (dv/tests/runtime_cache.sh).
VLT_BUILD = verilator --binary --timing --assert --coverage-line --coverage-user -Wno-fatal \
  --x-assign unique --x-initial unique \
  -MAKEFLAGS "OPT_FAST=-O1 OBJCACHE=$(FLOW_ROOT)/dv/tests/runtime_cache.sh" \
  -j $(VLT_BUILD_JOBS) -f "$$filelist" --top-module "$$top" -Mdir "$$obj" -o Vtb
VLT_RUN = "$$obj/Vtb" +verilator+seed+$$seed +verilator+rand+reset+2 +verilator+coverage+file+$$covfile $$plusargs
VLT_BUILD_JOBS ?= 2
export SIM_RUN SIM_ELAB VLT_BUILD VLT_RUN

# versions, one line each
tool-versions:
	@for t in $(FLOW_TOOLS) verilator slang sby; do \
	  printf '%-24s %s\n' $$t "$$($$t --version 2>&1 | head -n 1)"; \
	done
	@printf '%-24s %s\n' verible-verilog-format "$$(verible-verilog-format --version 2>&1 | sed -n 's/^Commit-Timestamp\t//p')"
