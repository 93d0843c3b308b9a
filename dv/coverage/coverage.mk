# Line and branch coverage of the RTL over the top-level test list, and the
# test plan's cover points. Included from the top-level Makefile.

VERILATOR ?= verilator
PYTHON ?= python3
JOBS ?= $(shell nproc)
BUILD ?= build
RTL_F ?= rtl/atc_slc.f
CHK_F ?= dv/checkers.f
TB_F ?= dv/tb.f
TEST_LIST ?= dv/tests/list.txt
KNOWN ?= doc/known_issues.rst

COV_DIR := $(BUILD)/coverage
COV_MIN ?= 90

# Only the 128 KiB build is measured. The full-size tests of the list run in
# make test alone, because a second coverage build costs CI several minutes
# and reaches no line that the 128 KiB build misses.
COV_BUILDS ?= 7
COV_F := dv/coverage/cover.f
COV_VL_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -O2 --build-jobs $(JOBS) \
	-Irtl -Idv/model -Idv/tb --coverage-line --coverage-user
COV_SRCS := $(shell cat $(RTL_F) $(CHK_F) $(COV_F) $(TB_F) 2>/dev/null | grep -v '^[-+#]') \
	$(wildcard rtl/*.vh dv/model/*.svh dv/model/*.sv dv/tb/*.svh dv/tb/*.sv)

.PHONY: coverage

$(COV_DIR)/vl_%/Vtb_slc: $(COV_SRCS)
	@mkdir -p $(COV_DIR)/vl_$*
	$(VERILATOR) $(COV_VL_FLAGS) -GSET_W=$* -f $(RTL_F) -f $(CHK_F) -f $(COV_F) -f $(TB_F) \
	  --top-module tb_slc -Mdir $(COV_DIR)/vl_$* -o Vtb_slc > $(COV_DIR)/vl_$*/build.log 2>&1 \
	  || { tail -40 $(COV_DIR)/vl_$*/build.log; exit 1; }

coverage: $(foreach w,$(COV_BUILDS),$(COV_DIR)/vl_$(w)/Vtb_slc)
	$(PYTHON) dv/coverage/run.py --list $(TEST_LIST) --known $(KNOWN) --rtl-f $(RTL_F) \
	  --exclusions dv/coverage/exclusions.txt --out $(COV_DIR) --jobs $(JOBS) --min $(COV_MIN) \
	  --builds '$(strip $(COV_BUILDS))' --sim '$(COV_DIR)/vl_{setw}/Vtb_slc'
