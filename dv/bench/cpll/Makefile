# Carrier PLL bench: full-length runs and the offline cross-check (both outside CI)
#
#   make -C dv/bench/cpll full        every case at full length, in the simulator
#   make -C dv/bench/cpll crosscheck  dump a bench run and compare it with the NumPy model
#   make -C dv/bench/cpll cases       regenerate the case table from the loop numerics

ROOT := $(abspath ../../..)
OUT ?= $(ROOT)/build/bench-cpll
ENGINES ?= sim
FULL_TIMEOUT ?= 3600

include $(ROOT)/tools/flow.mk

.PHONY: full crosscheck cases

full:
	cd $(ROOT) && TEST_LIST=dv/bench/cpll/full.list TEST_OUT=$(OUT)/full \
	  TEST_TIMEOUT=$(FULL_TIMEOUT) ENGINES="$(ENGINES)" dv/tests/run.sh
	grep -h '^CPLL_RESULT' $(OUT)/full/*/*.log

crosscheck:
	mkdir -p $(OUT)/crosscheck
	cd $(ROOT) && filelist=dv/bench/cpll/cpll_bench.f top=tb_cpll_bench dut=rbx_cpll seed=1 \
	  cache=$(OUT)/crosscheck/cache \
	  plusargs="+NAME=cpll_uplink_dump +MODE=dump +SEED=3 +DUMP=$(OUT)/crosscheck/dump.txt" \
	  bash -c 'eval "$$SIM_RUN"'
	cd $(ROOT)/dv/model && python3 check_uplink_dump.py $(OUT)/crosscheck/dump.txt

cases:
	cd $(ROOT)/dv/model && python3 cpll_bench_cases.py --write $(ROOT)/dv/tests/cases/cpll_bench_cases.svh
