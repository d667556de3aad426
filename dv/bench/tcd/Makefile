# Telecommand bench at full length (outside CI)
#
#   make -C dv/bench/tcd full    every run of full.list in the simulator
#   make -C dv/bench/tcd cases   regenerate the case table from BPSK theory and the loop numerics
#   make -C dv/bench/tcd jitter-4bps   Costas and DTTL jitter at 4 bit/s and the Eb/N0 loss from them

ROOT := $(abspath ../../..)
OUT ?= $(ROOT)/build/bench-tcd
ENGINES ?= sim
FULL_TIMEOUT ?= 14400

include $(ROOT)/tools/flow.mk

.PHONY: full cases jitter-4bps

full:
	cd $(ROOT) && TEST_LIST=dv/bench/tcd/full.list TEST_OUT=$(OUT)/full \
	  TEST_TIMEOUT=$(FULL_TIMEOUT) ENGINES="$(ENGINES)" dv/tests/run.sh
	grep -h '^TCD_' $(OUT)/full/*/*.log

cases:
	cd $(ROOT)/dv/model && python3 tcd_bench_cases.py --write $(ROOT)/dv/tests/cases/tcd_bench_cases.svh

# The figures are read even when a run fails its bit check, and the target fails then too.
jitter-4bps:
	cd $(ROOT) && TEST_LIST=dv/bench/tcd/jitter4.list TEST_OUT=$(OUT)/jitter4 \
	  TEST_TIMEOUT=$(FULL_TIMEOUT) ENGINES=sim dv/tests/run.sh; status=$$?; \
	python3 $(ROOT)/dv/bench/tcd/tcd_jitter_loss.py $(OUT)/jitter4/*/sim.log || status=1; \
	exit $$status
