# Commands of the team's own simulator and synthesis tools.
# The Makefile calls these through the variables below and never by name.

EVENT_SIM ?= poppy
SYNTH_TOOL ?= gatesyn
EQUIV_TOOL ?= eqcheck
ROUTER ?= laypnr

# Event-driven simulation: compile and run one test, DUT from a random
# two-state start, assertions on
EVENT_SIM_RUN = $(EVENT_SIM) sim --timescale 1ns/1ps -Irtl -Idv/model -Idv/tb \
	-GSET_W={setw} -f $(RTL_F) -f $(CHK_F) -f $(TB_F) --top tb_slc \
	--seed {seed} --two-state=random:{seed} --two-state-module atc_slc \
	+TEST={test} {args}

# The same for the home node, on the home node's file lists
HN_EVENT_SIM_RUN = $(EVENT_SIM) sim --timescale 1ns/1ps -Irtl -Idv/hn/model -Idv/hn/tb \
	-GSET_W={setw} -f $(HN_RTL_F) -f $(HN_CHK_F) -f $(HN_TB_F) --top tb_hn \
	--seed {seed} --two-state=random:{seed} --two-state-module atc_hn \
	+TEST={test} {args}

# The home node in front of the slice, on the merged file lists of both blocks
HN_SLC_EVENT_SIM_RUN = $(EVENT_SIM) sim --timescale 1ns/1ps -Irtl \
	-GSET_W={setw} -f $(HN_SLC_RTL_F) -f $(HN_SLC_CHK_F) -f $(HN_SLC_TB_F) \
	--top tb_hn_slc --seed {seed} --two-state=random:{seed} \
	--two-state-module atc_hn --two-state-module atc_slc +TEST={test} {args}

# Elaboration checks for the elab target
ELAB_RUN = $(SYNTH_TOOL) lint --top atc_slc --rules chip --no-latches -Irtl
HN_ELAB_RUN = $(SYNTH_TOOL) lint --top atc_hn --rules chip --no-latches -Irtl

# Synthesis at the ASAP7 slow corner with RAM macros, full size and SET_W 7
# FLOW_HOME must point at OpenROAD-flow-scripts for the platform files.
SYNTH_THREADS ?= $(JOBS)
SYNTH_CMD = $(SYNTH_TOOL) tools/synth.tcl RTL_F=$(RTL_F) SDC=syn/atc_slc.sdc \
	THREADS=$(SYNTH_THREADS)
SYNTH_RUN = $(SYNTH_CMD) SET_W=10 OUT=$(BUILD)/synth && cat $(BUILD)/synth/summary.rpt
SYNTH_SMALL_RUN = $(SYNTH_CMD) SET_W=7 OUT=$(BUILD)/synth_small && \
	cat $(BUILD)/synth_small/summary.rpt

# The home node at full size against its own constraints
SYNTH_HN_RUN = $(SYNTH_TOOL) tools/synth.tcl RTL_F=$(HN_RTL_F) SDC=syn/atc_hn.sdc \
	TOP=atc_hn SET_W=10 THREADS=$(SYNTH_THREADS) OUT=$(BUILD)/synth_hn && \
	cat $(BUILD)/synth_hn/summary.rpt

# Layout under OpenROAD-flow-scripts, with the router standing in for
# openroad. The flow's own synthesis is skipped through SYNTH_NETLIST_FILES.
ROUTER_EXE ?= $(shell command -v $(ROUTER))
LAYOUT_THREADS ?= 3
LAYOUT_RUN = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	OPENROAD_EXE=$(ROUTER_EXE) NUM_CORES=$(LAYOUT_THREADS)

# Equivalence of a routed or synthesized netlist with its RTL
EQUIV_RUN = $(PYTHON) tools/equiv.py --ref-tool $(SYNTH_TOOL) \
	--equiv-tool $(EQUIV_TOOL) --threads $(LAYOUT_THREADS)

# Gate-level run of the synthesized slice, from X, with the cell models of
# the platform and our macro models. Timing checks are off because the
# netlist carries no delays.
GLS_RUN = $(EVENT_SIM) sim --timescale 1ns/1ps -nospecify \
	--build-threads $(LAYOUT_THREADS) --threads $(LAYOUT_THREADS) \
	-Irtl -Idv/model -Idv/tb -GSET_W=$(PNR_SET_W) -f $(GLS_DIR)/files.f \
	--top tb_slc --seed $(GLS_SEED) +TEST=$(GLS_TEST) +SEED=$(GLS_SEED)
