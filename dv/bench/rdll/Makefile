# Ranging DLL jitter bench at full length (outside CI)
#
#   make -C dv/bench/rdll full        every case of full.list in the simulator

ROOT := $(abspath ../../..)
OUT ?= $(ROOT)/build/bench-rdll
ENGINES ?= sim
FULL_TIMEOUT ?= 3600

include $(ROOT)/tools/flow.mk

.PHONY: full

full:
	cd $(ROOT) && TEST_LIST=dv/bench/rdll/full.list TEST_OUT=$(OUT)/full \
	  TEST_TIMEOUT=$(FULL_TIMEOUT) ENGINES="$(ENGINES)" dv/tests/run.sh
	grep -h '^RDLL_RESULT\|^RNG_RESULT' $(OUT)/full/*/*.log
