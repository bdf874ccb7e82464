# ==============================================================================
# pnr.mk : layout, equivalence and gate-level runs
# ==============================================================================

# ------------------------------------------------------------------------------
# Settings
# ------------------------------------------------------------------------------
# The block's Makefile names its build, constraints, macros, the units that
# stay modules of their own, and the packages and reset testbench of the gate
# runs. GATE_TEST_SOURCES adds defines and C models that the block's test run
# needs beside its testbench.
PNR_BUILD         ?= large
PNR_CONFIG        ?= syn/config.mk
PNR_SDC           ?= syn/$(TOP).sdc
PNR_CORES         ?= 3
PNR_DIR           ?= $(abspath $(BUILD_DIR))/pnr
PNR_EQUIV_BUDGET  ?= 1800
PNR_MACROS        ?=
PNR_UNITS         ?=
PNR_CLOCKS        ?= clk_i
PNR_RESET         ?= rst_ni
PNR_MEMORY_LIMIT  ?=

GATE_BUILD        ?= $(PNR_BUILD)
GATE_PACKAGES     ?=
GATE_MACRO_MODELS ?=
GATE_RESET_TB     ?=
GATE_RESET_TOP    ?= $(basename $(notdir $(GATE_RESET_TB)))
GATE_TEST         ?=
GATE_SEED         ?= 1
GATE_CYCLES       ?= 10000
GATE_PLUSARGS     ?=
GATE_TEST_SOURCES ?=
GATE_TIMEOUT      ?= 3600
GATE_THREADS      ?= 1

comma             := ,
space             := $(subst ,, )

# ------------------------------------------------------------------------------
# Libraries
# ------------------------------------------------------------------------------
# Slow-corner RVT cells as in synth.tcl, then the macros, whose library is in
# nanoseconds and so must not come first.
PNR_LIB_DIR      := $(FLOW_HOME)/platforms/asap7/lib/NLDM
PNR_CELL_LIBS    := $(PNR_LIB_DIR)/asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz \
                    $(PNR_LIB_DIR)/asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz \
                    $(PNR_LIB_DIR)/asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz \
                    $(PNR_LIB_DIR)/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
                    $(PNR_LIB_DIR)/asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
PNR_MACRO_LIBS   := $(foreach macro,$(PNR_MACROS),$(PNR_LIB_DIR)/$(macro).lib)
CELL_MODEL_DIR   := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELL_MODELS      := $(wildcard $(CELL_MODEL_DIR)/asap7sc7p5t_*_RVT_*.v) \
                    $(CELL_MODEL_DIR)/empty.v

# ------------------------------------------------------------------------------
# Commands
# ------------------------------------------------------------------------------
# The same goal, cell choices and memory limit as synth.tcl: built for speed,
# with no fractional drives, scan flops or clock gates, and registers in their
# own polarity for the equivalence check. PNR_MEMORY_LIMIT raises the largest
# array built from registers (4,096 bits by default).
GATESYN_CELLS    := --threads $(PNR_CORES) --goal speed --same-polarity \
                    --reset $(PNR_RESET) --ignore-assertions \
                    --tie-cells TIELOx1_ASAP7_75t_R L TIEHIx1_ASAP7_75t_R H \
                    --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' \
                    --dont-use 'SDF*' --dont-use 'ICG*' \
                    $(addprefix --lib ,$(PNR_CELL_LIBS) $(PNR_MACRO_LIBS))
GATESYN_FLAGS    := --top $(TOP) $(GATESYN_CELLS) \
                    $(if $(PNR_MEMORY_LIMIT),--mem-max-bits $(PNR_MEMORY_LIMIT))

# Settings of laypnr itself. The virtual clock of the ports follows the
# arrival of the real clock at the registers (align_clocks.tcl), so that port
# budgets count from the neighbours' clock pins. The block's pre-CTS hook
# sources it from PRE_CTS_TOOL_TCL, and it is the hook ahead of routing and
# of the final report. signoff_report.tcl, the hook after the final report,
# counts unrouted nets, cells and area for check_layout.py. The environment
# variable PNR_ALIGN_VIRTUAL_CLOCKS=1 did not do this in the flow. The clock
# tree is built with a limit on skew, without which a tree of 55,000 sinks
# came out 6 to 14 levels deep, with 313 ps of skew and hold misses at most
# registers. With units, the design
# is linked with its hierarchy and keep_units.tcl keeps every module port
# from the floorplan on: the block's floorplan hook sources it from
# PRE_FLOORPLAN_TOOL_TCL, and it is the hook of each placement step.
PNR_CTS_MAX_SKEW ?= 60
PNR_ALIGN_HOOK   := $(TOOLS_DIR)/align_clocks.tcl
PNR_UNITS_HOOK   := $(TOOLS_DIR)/keep_units.tcl
PNR_UNITS_FLOW   := OPENROAD_HIERARCHICAL=1 PRE_FLOORPLAN_TOOL_TCL=$(PNR_UNITS_HOOK) \
                    PRE_GLOBAL_PLACE_SKIP_IO_TCL=$(PNR_UNITS_HOOK) \
                    PRE_GLOBAL_PLACE_TCL=$(PNR_UNITS_HOOK) PRE_RESIZE_TCL=$(PNR_UNITS_HOOK) \
                    PRE_REPAIR_TIMING_POST_PLACE_TCL=$(PNR_UNITS_HOOK) \
                    PRE_DETAIL_PLACE_TCL=$(PNR_UNITS_HOOK)
PNR_FLOW         := env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL PRE_CTS_TOOL_TCL=$(PNR_ALIGN_HOOK) \
                    $(if $(PNR_UNITS),$(PNR_UNITS_FLOW)) \
                    $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
                    DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) DESIGN_NAME=$(TOP) \
                    WORK_HOME=$(PNR_DIR)/flow \
                    OPENROAD_EXE=$(shell command -v laypnr) \
                    SYNTH_NETLIST_FILES=$(PNR_DIR)/synth/$(TOP).v \
                    NUM_CORES=$(PNR_CORES) \
                    CTS_ARGS='-sink_clustering_enable -repair_clock_nets -max_skew $(PNR_CTS_MAX_SKEW)' \
                    PRE_GLOBAL_ROUTE_TCL=$(PNR_ALIGN_HOOK) PRE_DETAIL_ROUTE_TCL=$(PNR_ALIGN_HOOK) \
                    PRE_FINAL_REPORT_TCL=$(PNR_ALIGN_HOOK) \
                    POST_FINAL_REPORT_TCL=$(TOOLS_DIR)/signoff_report.tcl

PNR_RESULTS      := $(PNR_DIR)/flow/results/asap7/$(TOP)/base
PNR_REPORTS      := $(PNR_DIR)/flow/reports/asap7/$(TOP)/base

GATE_NETLIST     := $(PNR_DIR)/gate/$(TOP).v
GATE_RTL         := $(shell sed -e 's://.*::' rtl/$(GATE_BUILD).f)
GATE_SOURCES     := $(GATE_PACKAGES) $(GATE_NETLIST) $(GATE_MACRO_MODELS) $(CELL_MODELS)
GATE_SIM         := poppy sim -nospecify --threads $(GATE_THREADS) --build-threads $(PNR_CORES)

# ------------------------------------------------------------------------------
# Targets
# ------------------------------------------------------------------------------
.PHONY: pnr pnr-synth pnr-layout pnr-check pnr-equiv pnr-unit gate gate-netlist \
        gate-test gate-reset

pnr: pnr-check pnr-equiv gate

# Netlist of the build, with the stages that guide the proof. Each unit stays
# a module with the ports of its text and is built in place, with the times
# of the whole design.
pnr-synth:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	rm -rf $(PNR_DIR)/synth
	mkdir -p $(PNR_DIR)/synth
	set -o pipefail; \
	gatesyn $(GATESYN_FLAGS) $(addprefix --keep ,$(PNR_UNITS)) $(if $(PNR_UNITS),--in-place) \
	  --sdc $(PNR_SDC) --stages $(PNR_DIR)/synth/stages \
	  --stat $(PNR_DIR)/synth/cells.rpt -o $(PNR_DIR)/synth/$(TOP).v \
	  -f rtl/$(PNR_BUILD).f 2>&1 | tee $(PNR_DIR)/synth/synth.log
	@test -s $(PNR_DIR)/synth/$(TOP).v || { echo "pnr: no netlist"; exit 1; }

# Both corners from the one configuration; every stage is redone
pnr-layout: pnr-synth
	rm -rf $(PNR_DIR)/flow
	mkdir -p $(PNR_DIR)/flow
	set -o pipefail; \
	$(PNR_FLOW) finish 2>&1 | tee $(PNR_DIR)/flow/flow.log

# Each corner is timed in a session of its own by corner_timing.tcl, run
# with the flow's settings. The flow's run step drops the tool's exit code,
# so old reports are removed first and a missing one fails the check.
PNR_CORNERS      ?= WC BC
PNR_CORNER_FILES := $(foreach corner,$(PNR_CORNERS),$(PNR_REPORTS)/6_corner_$(corner).rpt)

pnr-check: pnr-layout
	rm -f $(PNR_CORNER_FILES)
	for corner in $(PNR_CORNERS); do \
	  $(PNR_FLOW) run RUN_SCRIPT=$(TOOLS_DIR)/corner_timing.tcl \
	    RUN_LOG_NAME_STEM=6_corner_$$corner TIMING_CORNER=$$corner || exit 1; \
	done
	$(PYTHON) $(TOOLS_DIR)/check_layout.py $(addprefix --corner ,$(PNR_CORNERS)) \
	  --drc $(PNR_REPORTS)/5_route_drc.rpt $(PNR_REPORTS)/6_signoff.rpt $(PNR_CORNER_FILES)

# equiv_units.py proves the top with every unit a box, compared at its pins
# like the macros, and then each unit against its own text, with the units
# inside it boxed alike, with the control rule on in every job.
# PNR_EQUIV_NETLIST picks another netlist, such as the synthesized one, and
# PNR_EQUIV_ONLY runs the named jobs alone.
PNR_EQUIV_NETLIST ?= $(PNR_RESULTS)/6_final.v
PNR_EQUIV_DIR     ?= $(PNR_DIR)/equiv
PNR_EQUIV_ONLY    ?=
PNR_EQUIV         := $(PYTHON) $(TOOLS_DIR)/equiv_units.py --top $(TOP) \
                     --file-list rtl/$(PNR_BUILD).f --dir $(PNR_EQUIV_DIR) \
                     --threads $(PNR_CORES) --budget $(PNR_EQUIV_BUDGET) \
                     $(addprefix --lib ,$(PNR_CELL_LIBS) $(PNR_MACRO_LIBS)) \
                     $(addprefix --unit ,$(PNR_UNITS)) $(addprefix --clock ,$(PNR_CLOCKS)) \
                     $(foreach job,$(PNR_EQUIV_ONLY),--only '$(job)')

pnr-equiv: pnr-layout
	rm -rf $(PNR_EQUIV_DIR)
	mkdir -p $(PNR_EQUIV_DIR)
	set -o pipefail; \
	$(PNR_EQUIV) --netlist $(PNR_EQUIV_NETLIST) 2>&1 | tee $(PNR_EQUIV_DIR)/equiv.log

# One unit laid out alone, at full size, from the block's configuration and
# constraints, then checked and proved like the block (make pnr-unit
# PNR_UNIT=module). It stands in where the whole block does not close.
PNR_UNIT          ?=

pnr-unit:
	@test -n "$(PNR_UNIT)" || { echo "pnr-unit: PNR_UNIT is not set"; exit 1; }
	$(MAKE) --no-print-directory -k pnr-check pnr-equiv TOP=$(PNR_UNIT) PNR_UNITS= \
	  PNR_SDC=$(PNR_SDC) PNR_DIR=$(PNR_DIR)/unit/$(PNR_UNIT)

# ------------------------------------------------------------------------------
# Gate level
# ------------------------------------------------------------------------------
gate: gate-test gate-reset

gate-netlist: $(GATE_NETLIST)

$(GATE_NETLIST): $(GATE_RTL) rtl/$(GATE_BUILD).f $(SYNTH_SDC)
	@test -n "$(FLOW_HOME)" || { echo "gate: FLOW_HOME is not set"; exit 1; }
	rm -f $@
	mkdir -p $(@D)
	set -o pipefail; \
	gatesyn $(GATESYN_FLAGS) --sdc $(SYNTH_SDC) --stat $(@D)/cells.rpt \
	  -o $@ -f rtl/$(GATE_BUILD).f 2>&1 | tee $(@D)/synth.log
	@test -s $@ || { echo "gate: no netlist"; exit 1; }

gate-test: gate-netlist
	set -o pipefail; \
	timeout $(GATE_TIMEOUT) $(GATE_SIM) $(GATE_SOURCES) $(ISS_DEFINES) $(TESTBENCH) \
	  $(ISS_SOURCES) $(GATE_TEST_SOURCES) --top $(TB_TOP) --seed $(GATE_SEED) \
	  --cache $(PNR_DIR)/gate/cache_test \
	  +test=$(GATE_TEST) +seed=$(GATE_SEED) +cycles=$(GATE_CYCLES) $(GATE_PLUSARGS) \
	  2>&1 | tee $(PNR_DIR)/gate/test.log

gate-reset: gate-netlist
	set -o pipefail; \
	timeout $(GATE_TIMEOUT) $(GATE_SIM) $(GATE_SOURCES) $(GATE_RESET_TB) \
	  --top $(GATE_RESET_TOP) --cache $(PNR_DIR)/gate/cache_reset \
	  2>&1 | tee $(PNR_DIR)/gate/reset.log
