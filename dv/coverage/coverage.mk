# Line and branch coverage of the RTL over the top-level test lists, and the
# test plan's cover points, for the slice and the home node. Included from the
# top-level Makefile. Each block is built, run and reported on its own, so
# make -j2 coverage runs the two side by side.
#
# make test runs the tests of the measured builds on the coverage binaries and
# records what ran. The coverage targets merge that data when the record
# matches the list, the binary and the data files as they are now, and run the
# tests again otherwise.

VERILATOR ?= verilator
PYTHON ?= python3
JOBS ?= $(shell nproc)
BUILD ?= build
RTL_F ?= rtl/atc_slc.f
CHK_F ?= dv/checkers.f
TB_F ?= dv/tb.f
TEST_LIST ?= dv/tests/list.txt
HN_RTL_F ?= rtl/atc_hn.f
HN_CHK_F ?= dv/hn/checkers.f
HN_TB_F ?= dv/hn/tb.f
HN_TEST_LIST ?= dv/hn/tests/list.txt
KNOWN ?= doc/known_issues.rst

COV_DIR := $(BUILD)/coverage
COV_MIN ?= 90
COV_EXCLUSIONS := dv/coverage/exclusions.txt
COV_VL_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -O2 --build-jobs $(JOBS) -Irtl \
	--coverage-line --coverage-user

# Slice
# Only the 128 KiB build is measured. The full-size tests of the list run in
# make test alone, because a second coverage build costs CI several minutes
# and reaches no line that the 128 KiB build misses.
COV_BUILDS ?= 7
COV_F := dv/coverage/cover.f
COV_SRCS := $(shell cat $(RTL_F) $(CHK_F) $(COV_F) $(TB_F) 2>/dev/null | grep -v '^[-+#]') \
	$(wildcard rtl/*.vh dv/model/*.svh dv/model/*.sv dv/tb/*.svh dv/tb/*.sv)

# Home node
# Only the SET_W 2 build is measured, where back-invalidation is frequent.
# The evaluation code is compiled at -O1 and the rest at -O0. Against the
# test build's -O0 this doubles the build and makes the coverage tests five
# times faster, about a sixth less processor time in all.
COV_HN_BUILDS ?= 2
COV_HN_F := dv/coverage/cover_hn.f
COV_HN_SRCS := $(shell cat $(HN_RTL_F) $(HN_CHK_F) $(COV_HN_F) $(HN_TB_F) 2>/dev/null | grep -v '^[-+#]') \
	$(wildcard rtl/*.vh dv/hn/model/*.sv dv/hn/tb/*.svh dv/hn/tb/*.sv)

# Test command of a coverage binary, shared by make test and the coverage run
COV_RUN_ARGS := +TEST={test} {args} +verilator+seed+{seed} +verilator+rand+reset+2 \
	+verilator+coverage+file+{data}
COV_SLICE_RUN := $(COV_DIR)/slice/vl_{setw}/Vtb_slc $(COV_RUN_ARGS)
COV_HN_RUN := $(COV_DIR)/hn/vl_{setw}/Vtb_hn $(COV_RUN_ARGS)
COV_SLICE_RUN_OPTS = --data-dir $(COV_DIR)/slice/data --record $(COV_DIR)/slice/run.json
COV_HN_RUN_OPTS = --data-dir $(COV_DIR)/hn/data --record $(COV_DIR)/hn/run.json

.PHONY: coverage coverage-slice coverage-hn

# A block that fails must not stop the other's run, so both go to a make -k.
# Test targets named in the same make call write the same data, so they go first.
coverage: | $(filter test test-slice test-hn test-verilator test-hn-verilator,$(MAKECMDGOALS))
	$(MAKE) -k coverage-slice coverage-hn

$(COV_DIR)/slice/vl_%/Vtb_slc: $(COV_SRCS)
	@mkdir -p $(@D)
	$(VERILATOR) $(COV_VL_FLAGS) -Idv/model -Idv/tb -GSET_W=$* \
	  -f $(RTL_F) -f $(CHK_F) -f $(COV_F) -f $(TB_F) \
	  --top-module tb_slc -Mdir $(@D) -o Vtb_slc > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

$(COV_DIR)/hn/vl_%/Vtb_hn: $(COV_HN_SRCS) | check-hn-list
	@mkdir -p $(@D)
	$(VERILATOR) $(COV_VL_FLAGS) -Idv/hn/model -Idv/hn/tb \
	  -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O0" -GSET_W=$* \
	  -f $(HN_RTL_F) -f $(HN_CHK_F) -f $(COV_HN_F) -f $(HN_TB_F) \
	  --top-module tb_hn -Mdir $(@D) -o Vtb_hn > $(@D)/build.log 2>&1 \
	  || { tail -40 $(@D)/build.log; exit 1; }

coverage-slice: $(foreach w,$(COV_BUILDS),$(COV_DIR)/slice/vl_$(w)/Vtb_slc)
	$(PYTHON) dv/coverage/run.py --block slice --list $(TEST_LIST) --known $(KNOWN) \
	  --rtl-f $(RTL_F) --count 'rtl/*.v' --skip 'rtl/atc_hn*.v' --cover-source atc_cover.sv \
	  --exclusions $(COV_EXCLUSIONS) --out $(COV_DIR)/slice --jobs $(JOBS) --min $(COV_MIN) \
	  --builds '$(strip $(COV_BUILDS))' $(COV_SLICE_RUN_OPTS) --command '$(COV_SLICE_RUN)'

coverage-hn: $(foreach w,$(COV_HN_BUILDS),$(COV_DIR)/hn/vl_$(w)/Vtb_hn)
	$(PYTHON) dv/coverage/run.py --block hn --list $(HN_TEST_LIST) --known $(KNOWN) \
	  --rtl-f $(HN_RTL_F) --count 'rtl/atc_hn*.v' --cover-source atc_hn_cover.sv \
	  --exclusions $(COV_EXCLUSIONS) --out $(COV_DIR)/hn --jobs $(JOBS) --min $(COV_MIN) \
	  --builds '$(strip $(COV_HN_BUILDS))' --default-setw $(HN_DEFAULT_SETW) \
	  $(COV_HN_RUN_OPTS) --command '$(COV_HN_RUN)'
