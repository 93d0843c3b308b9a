# atacamite-slc build and test entry points

SHELL := /bin/bash
PYTHON ?= python3
JOBS ?= $(shell nproc)
BUILD ?= build
SEED ?= 1

RTL_F := rtl/atc_slc.f
CHK_F := dv/checkers.f
TB_F := dv/tb.f
TEST_LIST := dv/tests/list.txt
KNOWN := doc/known_issues.rst
EVENT_LIST := $(TEST_LIST)

# Set counts of the shipped builds: full size and the 128 KiB layout build
BUILDS := 10 7

include tools/tools.mk
include dv/coverage/coverage.mk
include dv/formal/formal.mk
include dv/mutants/mutants.mk

VERILATOR ?= verilator
SLANG ?= slang
VL_WARN := -Wall -Wno-DECLFILENAME
VL_TB_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -O2 --build-jobs $(JOBS) \
	-Irtl -Idv/model -Idv/tb

.PHONY: all lint test test-verilator test-event elab model synth synth-small clean help

all: lint test elab

help:
	@echo "make lint | test | elab | coverage | formal | mutants | model | synth | synth-small | clean"

# Lint every shipped build with Verilator and slang
lint:
	@set -e; for w in $(BUILDS); do \
	  echo "lint: verilator SET_W=$$w"; \
	  $(VERILATOR) --lint-only $(VL_WARN) -Irtl -GSET_W=$$w -f $(RTL_F) --top-module atc_slc; \
	  echo "lint: slang SET_W=$$w"; \
	  $(SLANG) -q -Irtl -GSET_W=$$w -f $(RTL_F) --top atc_slc; \
	done
	@echo "lint: passed"

# Self-checking tests in both simulators
test: test-verilator test-event

$(BUILD)/vl_%/Vtb_slc: $(shell cat $(RTL_F) $(CHK_F) $(TB_F) 2>/dev/null | grep -v '^[-+#]') $(wildcard rtl/*.vh dv/model/*.svh dv/model/*.sv dv/tb/*.svh dv/tb/*.sv)
	@mkdir -p $(BUILD)/vl_$*
	$(VERILATOR) $(VL_TB_FLAGS) -GSET_W=$* -f $(RTL_F) -f $(CHK_F) -f $(TB_F) \
	  --top-module tb_slc -Mdir $(BUILD)/vl_$* -o Vtb_slc > $(BUILD)/vl_$*/build.log 2>&1 \
	  || { tail -40 $(BUILD)/vl_$*/build.log; exit 1; }

test-verilator: $(BUILD)/vl_7/Vtb_slc $(BUILD)/vl_10/Vtb_slc
	$(PYTHON) dv/run_tests.py --label verilator --list $(TEST_LIST) --known $(KNOWN) \
	  --logdir $(BUILD)/logs_vl --jobs $(JOBS) -- \
	  '$(BUILD)/vl_{setw}/Vtb_slc +TEST={test} {args} +verilator+seed+{seed} +verilator+rand+reset+2'

test-event:
	$(PYTHON) dv/run_tests.py --label event --list $(EVENT_LIST) --known $(KNOWN) \
	  --logdir $(BUILD)/logs_ev --jobs $(JOBS) -- '$(EVENT_SIM_RUN)'

# Elaboration checks: no latch, loop, undriven or multiply driven net
elab:
	@set -e; for w in $(BUILDS); do \
	  echo "elab: SET_W=$$w"; \
	  $(ELAB_RUN) -GSET_W=$$w -f $(RTL_F); \
	done
	@echo "elab: passed"

# Murphi models of the ordering and replay rules (outside CI)
model:
	$(MAKE) -C model

synth:
	$(SYNTH_RUN)

synth-small:
	$(SYNTH_SMALL_RUN)

clean:
	rm -rf $(BUILD)
