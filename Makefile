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
LONG_LIST := dv/tests/long.txt
KNOWN := doc/known_issues.rst
EVENT_LONG := dv/tests/event_long.txt
EVENT_LIST := $(BUILD)/event_list.txt
LONG_EVENT_LIST := $(BUILD)/long_event_list.txt

# Set counts of the shipped builds: full size and the 128 KiB layout build
BUILDS := 10 7

# Home node
HN_RTL_F := rtl/atc_hn.f
HN_CHK_F := dv/hn/checkers.f
HN_TB_F := dv/hn/tb.f
HN_TEST_LIST := dv/hn/tests/list.txt
HN_BUILDS := 10 7

# A home node test without @N runs on the two-bit filter, where
# back-invalidation happens all the time
HN_DEFAULT_SETW ?= 2
HN_TEST_SETW := $(sort $(HN_DEFAULT_SETW) $(patsubst @%,%,$(filter @%, \
	$(shell sed 's/#.*//' $(HN_TEST_LIST) 2>/dev/null))))

# Home node in front of the slice. Both blocks share the RAM and ECC
# modules, and their checkers share one module too, so their file lists are
# merged without repeats.
HN_SLC_TB_F := dv/hn_slc/tb.f
HN_SLC_TEST_LIST := dv/hn_slc/tests/list.txt
HN_SLC_RTL_F := $(BUILD)/hn_slc_rtl.f
HN_SLC_CHK_F := $(BUILD)/hn_slc_chk.f
HN_SLC_TEST_SETW := $(sort $(HN_DEFAULT_SETW) $(patsubst @%,%,$(filter @%, \
	$(shell sed 's/#.*//' $(HN_SLC_TEST_LIST) 2>/dev/null))))

include tools/tools.mk
include dv/coverage/coverage.mk
include dv/formal/formal.mk
include dv/mutants/mutants.mk

VERILATOR ?= verilator
SLANG ?= slang
VL_WARN := -Wall -Wno-DECLFILENAME
VL_FLAGS := --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style \
	--x-assign unique --x-initial unique -O2 --build-jobs $(JOBS) -Irtl
VL_TB_FLAGS := $(VL_FLAGS) -Idv/model -Idv/tb
# The home node testbench compiles without C++ optimization: the build is
# three times faster, and its short tests run about three times slower
VL_HN_FLAGS := $(VL_FLAGS) -Idv/hn/model -Idv/hn/tb \
	-MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"
# The same holds for the home node in front of the slice, where the build
# at -Os takes more than 20 minutes
VL_HN_SLC_FLAGS := $(VL_FLAGS) -MAKEFLAGS "OPT_FAST=-O0 OPT_SLOW=-O0 OPT_GLOBAL=-O0"

.PHONY: all lint test test-slice test-hn test-long test-verilator test-event \
	test-hn-verilator test-hn-event test-long-verilator test-long-event check-hn-list \
	test-hn-slc test-hn-slc-verilator test-hn-slc-event check-hn-slc-list \
	unit elab model synth synth-small synth-hn pnr equiv gls clean help

all: lint test elab

help:
	@echo "make lint | test | test-slice | test-hn | test-hn-slc | test-long | unit | elab | coverage"
	@echo "     formal | mutants | model | synth | synth-small | synth-hn | pnr | equiv | gls | clean"

# Lint every shipped build with Verilator and slang
lint:
	@set -e; for w in $(BUILDS); do \
	  echo "lint: verilator atc_slc SET_W=$$w"; \
	  $(VERILATOR) --lint-only $(VL_WARN) -Irtl -GSET_W=$$w -f $(RTL_F) --top-module atc_slc; \
	  echo "lint: slang atc_slc SET_W=$$w"; \
	  $(SLANG) -q -Irtl -GSET_W=$$w -f $(RTL_F) --top atc_slc; \
	done
	@set -e; for w in $(HN_BUILDS); do \
	  echo "lint: verilator atc_hn SET_W=$$w"; \
	  $(VERILATOR) --lint-only $(VL_WARN) -Irtl -GSET_W=$$w -f $(HN_RTL_F) --top-module atc_hn; \
	  echo "lint: slang atc_hn SET_W=$$w"; \
	  $(SLANG) -q -Irtl -GSET_W=$$w -f $(HN_RTL_F) --top atc_hn; \
	done
	@echo "lint: passed"

# Self-checking tests in both simulators. test-slice and test-hn run one
# block's list, test-hn-slc the home node in front of the slice, and
# test-long the slice's long runs, which CI leaves out.
test: test-slice test-hn test-hn-slc

test-slice: test-verilator test-event

test-hn: test-hn-verilator test-hn-event

test-hn-slc: test-hn-slc-verilator test-hn-slc-event

test-long: test-long-verilator test-long-event

$(BUILD)/vl_%/Vtb_slc: $(shell cat $(RTL_F) $(CHK_F) $(TB_F) 2>/dev/null | grep -v '^[-+#]') $(wildcard rtl/*.vh dv/model/*.svh dv/model/*.sv dv/tb/*.svh dv/tb/*.sv)
	@mkdir -p $(BUILD)/vl_$*
	$(VERILATOR) $(VL_TB_FLAGS) -GSET_W=$* -f $(RTL_F) -f $(CHK_F) -f $(TB_F) \
	  --top-module tb_slc -Mdir $(BUILD)/vl_$* -o Vtb_slc > $(BUILD)/vl_$*/build.log 2>&1 \
	  || { tail -40 $(BUILD)/vl_$*/build.log; exit 1; }

# Tests of a build that coverage measures run on its coverage binary, and the
# coverage step merges the data they leave (dv/coverage/coverage.mk)
test-verilator: $(foreach w,$(COV_BUILDS),$(COV_DIR)/slice/vl_$(w)/Vtb_slc) \
	$(foreach w,$(filter-out $(COV_BUILDS),$(BUILDS)),$(BUILD)/vl_$(w)/Vtb_slc)
	$(PYTHON) dv/run_tests.py --label verilator --list $(TEST_LIST) --known $(KNOWN) \
	  --logdir $(BUILD)/logs_vl --jobs $(JOBS) $(COV_SLICE_RUN_OPTS) \
	  $(foreach w,$(COV_BUILDS),--build-command '$(w)=$(COV_SLICE_RUN)') -- \
	  '$(BUILD)/vl_{setw}/Vtb_slc +TEST={test} {args} +verilator+seed+{seed} +verilator+rand+reset+2'

# The slice tests of EVENT_LONG run in Verilator only in CI, and in the
# event simulator with the long runs. LIST_PICK keeps the entries of a list
# whose name is in EVENT_LONG (KEEP=1) or is not (KEEP=0).
LIST_PICK = awk -v keep=$(1) 'NR == FNR { sub(/\#.*/, ""); if (NF) named[$$1] = 1; next } \
	{ line = $$0; sub(/\#.*/, "", line); n = split(line, word); \
	  if (keep ? (n > 0 && (word[1] in named)) : (n == 0 || !(word[1] in named))) print }' \
	$(EVENT_LONG) $(TEST_LIST)

$(BUILD)/event_list.txt: $(TEST_LIST) $(EVENT_LONG)
	@mkdir -p $(@D)
	@$(call LIST_PICK,0) > $@

$(BUILD)/long_event_list.txt: $(TEST_LIST) $(EVENT_LONG) $(LONG_LIST)
	@mkdir -p $(@D)
	@{ $(call LIST_PICK,1); cat $(LONG_LIST); } > $@

test-event: $(EVENT_LIST)
	$(PYTHON) dv/run_tests.py --label event --list $(EVENT_LIST) --known $(KNOWN) \
	  --logdir $(BUILD)/logs_ev --jobs $(JOBS) -- '$(EVENT_SIM_RUN)'

# Long runs of the slice, outside CI. A test may take up to an hour.
LONG_TIMEOUT ?= 3600

test-long-verilator: $(BUILD)/vl_7/Vtb_slc $(BUILD)/vl_10/Vtb_slc
	$(PYTHON) dv/run_tests.py --label long-verilator --list $(LONG_LIST) --known $(KNOWN) \
	  --logdir $(BUILD)/logs_long_vl --jobs $(JOBS) --timeout $(LONG_TIMEOUT) -- \
	  '$(BUILD)/vl_{setw}/Vtb_slc +TEST={test} {args} +verilator+seed+{seed} +verilator+rand+reset+2'

test-long-event: $(LONG_EVENT_LIST)
	$(PYTHON) dv/run_tests.py --label long-event --list $(LONG_EVENT_LIST) --known $(KNOWN) \
	  --logdir $(BUILD)/logs_long_ev --jobs $(JOBS) --timeout $(LONG_TIMEOUT) -- '$(EVENT_SIM_RUN)'

# Home node tests. A missing or empty list fails before anything is built.
check-hn-list:
	@sed 's/#.*//' $(HN_TEST_LIST) 2>/dev/null | grep -q '[^[:space:]]' \
	  || { echo "test-hn: FAILED: no tests in $(HN_TEST_LIST)"; exit 1; }

$(BUILD)/vl_hn_%/Vtb_hn: $(shell cat $(HN_RTL_F) $(HN_CHK_F) $(HN_TB_F) 2>/dev/null | grep -v '^[-+#]') \
	$(wildcard rtl/*.vh dv/hn/model/*.sv dv/hn/tb/*.svh dv/hn/tb/*.sv dv/hn/checkers/*.sv) | check-hn-list
	@mkdir -p $(BUILD)/vl_hn_$*
	$(VERILATOR) $(VL_HN_FLAGS) -GSET_W=$* -f $(HN_RTL_F) -f $(HN_CHK_F) -f $(HN_TB_F) \
	  --top-module tb_hn -Mdir $(BUILD)/vl_hn_$* -o Vtb_hn > $(BUILD)/vl_hn_$*/build.log 2>&1 \
	  || { tail -40 $(BUILD)/vl_hn_$*/build.log; exit 1; }

test-hn-verilator: check-hn-list $(foreach w,$(COV_HN_BUILDS),$(COV_DIR)/hn/vl_$(w)/Vtb_hn) \
	$(foreach w,$(filter-out $(COV_HN_BUILDS),$(HN_TEST_SETW)),$(BUILD)/vl_hn_$(w)/Vtb_hn)
	$(PYTHON) dv/run_tests.py --label hn-verilator --list $(HN_TEST_LIST) --known $(KNOWN) \
	  --default-setw $(HN_DEFAULT_SETW) --logdir $(BUILD)/logs_hn_vl --jobs $(JOBS) \
	  $(COV_HN_RUN_OPTS) $(foreach w,$(COV_HN_BUILDS),--build-command '$(w)=$(COV_HN_RUN)') -- \
	  '$(BUILD)/vl_hn_{setw}/Vtb_hn +TEST={test} {args} +verilator+seed+{seed} +verilator+rand+reset+2'

test-hn-event: check-hn-list
	$(PYTHON) dv/run_tests.py --label hn-event --list $(HN_TEST_LIST) --known $(KNOWN) \
	  --default-setw $(HN_DEFAULT_SETW) --logdir $(BUILD)/logs_hn_ev --jobs $(JOBS) -- \
	  '$(HN_EVENT_SIM_RUN)'

# Home node in front of the slice
check-hn-slc-list:
	@sed 's/#.*//' $(HN_SLC_TEST_LIST) 2>/dev/null | grep -q '[^[:space:]]' \
	  || { echo "test-hn-slc: FAILED: no tests in $(HN_SLC_TEST_LIST)"; exit 1; }

$(HN_SLC_RTL_F): $(RTL_F) $(HN_RTL_F)
	@mkdir -p $(@D)
	@awk '!seen[$$0]++' $(RTL_F) $(HN_RTL_F) > $@

$(HN_SLC_CHK_F): $(CHK_F) $(HN_CHK_F)
	@mkdir -p $(@D)
	@awk '!seen[$$0]++' $(CHK_F) $(HN_CHK_F) > $@

$(BUILD)/vl_hn_slc_%/Vtb_hn_slc: $(HN_SLC_RTL_F) $(HN_SLC_CHK_F) \
	$(shell cat $(RTL_F) $(HN_RTL_F) $(CHK_F) $(HN_CHK_F) $(HN_SLC_TB_F) 2>/dev/null | grep -v '^[-+#]') \
	$(wildcard rtl/*.vh dv/model/*.svh dv/hn/tb/*.svh dv/hn_slc/*.sv) | check-hn-slc-list
	@mkdir -p $(BUILD)/vl_hn_slc_$*
	$(VERILATOR) $(VL_HN_SLC_FLAGS) -GSET_W=$* -f $(HN_SLC_RTL_F) -f $(HN_SLC_CHK_F) \
	  -f $(HN_SLC_TB_F) --top-module tb_hn_slc -Mdir $(BUILD)/vl_hn_slc_$* -o Vtb_hn_slc \
	  > $(BUILD)/vl_hn_slc_$*/build.log 2>&1 \
	  || { tail -40 $(BUILD)/vl_hn_slc_$*/build.log; exit 1; }

test-hn-slc-verilator: check-hn-slc-list $(foreach w,$(HN_SLC_TEST_SETW),$(BUILD)/vl_hn_slc_$(w)/Vtb_hn_slc)
	$(PYTHON) dv/run_tests.py --label hn-slc-verilator --list $(HN_SLC_TEST_LIST) --known $(KNOWN) \
	  --default-setw $(HN_DEFAULT_SETW) --logdir $(BUILD)/logs_hn_slc_vl --jobs $(JOBS) -- \
	  '$(BUILD)/vl_hn_slc_{setw}/Vtb_hn_slc +TEST={test} {args} +verilator+seed+{seed} +verilator+rand+reset+2'

test-hn-slc-event: check-hn-slc-list $(HN_SLC_RTL_F) $(HN_SLC_CHK_F)
	$(PYTHON) dv/run_tests.py --label hn-slc-event --list $(HN_SLC_TEST_LIST) --known $(KNOWN) \
	  --default-setw $(HN_DEFAULT_SETW) --logdir $(BUILD)/logs_hn_slc_ev --jobs $(JOBS) -- \
	  '$(HN_SLC_EVENT_SIM_RUN)'

# Unit testbenches of dv/unit and dv/hn/unit, each built by the command on its
# first line. They share JOBS compile jobs, two to a bench.
UNIT_TIMEOUT ?= 300

unit:
	$(PYTHON) dv/unit/run.py --build $(BUILD)/unit --jobs $(JOBS) \
	  --timeout $(UNIT_TIMEOUT) --verilator $(VERILATOR)

# Elaboration checks: no latch, loop, undriven or multiply driven net
elab:
	@set -e; for w in $(BUILDS); do \
	  echo "elab: atc_slc SET_W=$$w"; \
	  $(ELAB_RUN) -GSET_W=$$w -f $(RTL_F); \
	done
	@set -e; for w in $(HN_BUILDS); do \
	  echo "elab: atc_hn SET_W=$$w"; \
	  $(HN_ELAB_RUN) -GSET_W=$$w -f $(HN_RTL_F); \
	done
	@echo "elab: passed"

# Murphi models of the ordering and replay rules (outside CI)
model:
	$(MAKE) -C model

synth:
	$(SYNTH_RUN)

synth-small:
	$(SYNTH_SMALL_RUN)

# Home node at full size (outside CI)
synth-hn:
	$(SYNTH_HN_RUN)

# Layout, equivalence and gate-level sign-off of the 128 KiB build (outside CI)
# PNR_TOPS names the blocks to lay out, each from syn/config.mk and
# syn/atc_slc.sdc. The slice is laid out unit by unit, because the whole slice
# (PNR_TOPS=atc_slc) does not route. Each block is synthesized into
# build/pnr/<top>/synth, laid out in build/pnr/<top> and its routed netlist
# proved equal to its RTL in build/pnr/<top>/equiv. The gate-level test runs
# on the synthesized slice in build/gls. make -k pnr goes on past a unit that
# fails.
PNR_SET_W ?= 7
PNR_UNITS := atc_learn atc_tagpipe atc_data atc_mshr atc_frontend atc_wbb atc_resp \
	atc_memif atc_regs atc_maint atc_replay
PNR_TOPS ?= $(PNR_UNITS)
PNR_DIR := $(BUILD)/pnr
GLS_DIR := $(BUILD)/gls
GLS_TEST ?= smoke
GLS_SEED ?= 1
RTL_SOURCES := $(shell grep -v '^[-+#]' $(RTL_F) 2>/dev/null) $(wildcard rtl/*.vh)
CELL_MODELS = $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v)) \
	$(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v

.PRECIOUS: $(PNR_DIR)/%/synth/done

pnr: $(foreach top,$(PNR_TOPS),$(PNR_DIR)/$(top)/signoff.txt $(PNR_DIR)/$(top)/equiv.txt) \
	$(GLS_DIR)/result.txt
	@$(PYTHON) syn/pnr_report.py --summary $(filter %/signoff.txt,$^)
	@cat $(filter %/equiv.txt,$^) $(GLS_DIR)/result.txt

equiv: $(foreach top,$(PNR_TOPS),$(PNR_DIR)/$(top)/equiv.txt)

gls: $(GLS_DIR)/result.txt

$(PNR_DIR)/%/synth/done: $(RTL_SOURCES) syn/atc_slc.sdc tools/synth.tcl
	@mkdir -p $(@D)
	$(SYNTH_CMD) THREADS=$(LAYOUT_THREADS) SET_W=$(PNR_SET_W) TOP=$* OUT=$(@D) \
	  > $(@D)/synth.log 2>&1 || { tail -20 $(@D)/synth.log; exit 1; }
	@touch $@

# A block whose figures miss still gets its signoff.txt, so that the summary
# lists every block. A missing or unreadable report leaves none.
$(PNR_DIR)/%/signoff.txt: $(PNR_DIR)/%/synth/done syn/config.mk syn/report.tcl
	@rm -rf $@ $(addprefix $(PNR_DIR)/$*/,logs objects reports results)
	$(LAYOUT_RUN) DESIGN_CONFIG=$(CURDIR)/syn/config.mk DESIGN_NAME=$* \
	  WORK_HOME=$(CURDIR)/$(PNR_DIR)/$* \
	  SYNTH_NETLIST_FILES=$(CURDIR)/$(PNR_DIR)/$*/synth/$*.v \
	  > $(PNR_DIR)/$*/layout.log 2>&1 || { tail -30 $(PNR_DIR)/$*/layout.log; exit 1; }
	@$(PYTHON) syn/pnr_report.py --top $* --work $(PNR_DIR)/$* > $@.tmp; \
	  status=$$?; cat $@.tmp; \
	  if [ $$status -le 1 ]; then mv $@.tmp $@; fi; [ $$status -le 1 ]

$(PNR_DIR)/%/equiv.txt: $(PNR_DIR)/%/signoff.txt
	@rm -f $@
	@$(EQUIV_RUN) --top $* --set-w $(PNR_SET_W) \
	  --netlist $(PNR_DIR)/$*/results/asap7/$*/base/6_final.v \
	  --stages $(PNR_DIR)/$*/synth/stages --work $(PNR_DIR)/$*/equiv > $@.tmp; \
	  status=$$?; cat $@.tmp; \
	  if [ $$status -eq 0 ]; then mv $@.tmp $@; fi; [ $$status -eq 0 ]

$(GLS_DIR)/result.txt: $(PNR_DIR)/atc_slc/synth/done dv/gls/wrap.py $(shell cat $(TB_F)) \
	$(wildcard dv/model/*.svh dv/tb/*.svh)
	@rm -f $@
	@mkdir -p $(GLS_DIR)
	$(PYTHON) dv/gls/wrap.py --rtl rtl/atc_slc.v --netlist $(PNR_DIR)/atc_slc/synth/atc_slc.v \
	  --out $(GLS_DIR)
	@{ echo +incdir+rtl; grep -v '^[-+#]' $(RTL_F) | grep -v '^rtl/atc_slc.v$$'; \
	  echo $(GLS_DIR)/atc_slc_rtl.v; echo $(GLS_DIR)/atc_slc_gates.v; \
	  echo $(GLS_DIR)/atc_slc_gls.sv; ls syn/models/*.v; \
	  for model in $(CELL_MODELS); do echo $$model; done; cat $(TB_F); } > $(GLS_DIR)/files.f
	$(GLS_RUN) > $(GLS_DIR)/$(GLS_TEST).log 2>&1 || { tail -20 $(GLS_DIR)/$(GLS_TEST).log; exit 1; }
	@grep "^TEST\|^gate level:" $(GLS_DIR)/$(GLS_TEST).log > $@.tmp; cat $@.tmp
	@grep -q "^TEST $(GLS_TEST) PASSED" $@.tmp \
	  && grep -q "^gate level: .* 0 unknown values after reset, 0 lockstep mismatches" $@.tmp \
	  || { echo "gls: no pass line in $(GLS_DIR)/$(GLS_TEST).log"; exit 1; }
	@mv $@.tmp $@

clean:
	rm -rf $(BUILD)
