# ==============================================================================
# pnr.mk : layout, equivalence and gate-level runs
# ==============================================================================

# ------------------------------------------------------------------------------
# Settings
# ------------------------------------------------------------------------------
PNR_BUILD        ?= layout
PNR_CONFIG       ?= syn/config.mk
PNR_SDC          ?= syn/ebr_top.sdc
PNR_CORES        ?= 3
PNR_DIR          ?= $(abspath $(BUILD_DIR))/pnr
PNR_EQUIV_BUDGET ?= 3600

GATE_BUILD       ?= large
GATE_TEST        ?= measure_recovery
GATE_SEED        ?= 601
GATE_CYCLES      ?= 20000
GATE_PLUSARGS    ?= +ebr_early_model
GATE_TIMEOUT     ?= 3600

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
PNR_MACRO_LIBS   := $(PNR_LIB_DIR)/fakeregfile_32x46.lib \
                    $(PNR_LIB_DIR)/fakeram7_256x32.lib
PNR_MACROS       := fakeregfile_32x46 fakeram7_256x32
CELL_MODEL_DIR   := $(FLOW_HOME)/platforms/asap7/verilog/stdcell
CELL_MODELS      := $(wildcard $(CELL_MODEL_DIR)/asap7sc7p5t_*_RVT_*.v) \
                    $(CELL_MODEL_DIR)/empty.v

# ------------------------------------------------------------------------------
# Commands
# ------------------------------------------------------------------------------
# The same cell choices as synth.tcl: no fractional drives, scan flops or clock
# gates, registers in their own polarity for the equivalence check.
GATESYN_FLAGS    := --top $(TOP) --threads $(PNR_CORES) --same-polarity \
                    --reset rst_ni --ignore-assertions \
                    --tie-cells TIELOx1_ASAP7_75t_R L TIEHIx1_ASAP7_75t_R H \
                    --dont-use '*x1p*_ASAP7*' --dont-use '*xp*_ASAP7*' \
                    --dont-use 'SDF*' --dont-use 'ICG*' \
                    $(addprefix --lib ,$(PNR_CELL_LIBS) $(PNR_MACRO_LIBS))

PNR_FLOW         := env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL \
                    $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
                    DESIGN_CONFIG=$(abspath $(PNR_CONFIG)) \
                    WORK_HOME=$(PNR_DIR)/flow \
                    OPENROAD_EXE=$(shell command -v laypnr) \
                    SYNTH_NETLIST_FILES=$(PNR_DIR)/synth/$(TOP).v \
                    NUM_CORES=$(PNR_CORES)

PNR_RESULTS      := $(PNR_DIR)/flow/results/asap7/$(TOP)/base
PNR_REPORTS      := $(PNR_DIR)/flow/reports/asap7/$(TOP)/base

GATE_NETLIST     := $(PNR_DIR)/gate/$(TOP).v
GATE_RTL         := $(shell sed -e 's://.*::' rtl/$(GATE_BUILD).f)
GATE_SOURCES     := rtl/config/$(GATE_BUILD)/ebr_config_pkg.sv rtl/pkg/ebr_pkg.sv \
                    $(GATE_NETLIST) $(MACRO_MODELS_large) $(CELL_MODELS)
GATE_SIM         := poppy sim -nospecify --threads 1 --build-threads $(PNR_CORES)

# ------------------------------------------------------------------------------
# Targets
# ------------------------------------------------------------------------------
.PHONY: pnr pnr-synth pnr-layout pnr-check pnr-equiv gate gate-netlist \
        gate-test gate-reset

pnr: pnr-check pnr-equiv gate

# Netlist of the layout build, with the stages that guide the proof
pnr-synth:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	rm -rf $(PNR_DIR)/synth
	mkdir -p $(PNR_DIR)/synth
	set -o pipefail; \
	gatesyn $(GATESYN_FLAGS) --sdc $(PNR_SDC) --stages $(PNR_DIR)/synth/stages \
	  --stat $(PNR_DIR)/synth/cells.rpt -o $(PNR_DIR)/synth/$(TOP).v \
	  -f rtl/$(PNR_BUILD).f 2>&1 | tee $(PNR_DIR)/synth/synth.log
	@test -s $(PNR_DIR)/synth/$(TOP).v || { echo "pnr: no netlist"; exit 1; }

# Both corners from the one configuration; every stage is redone
pnr-layout: pnr-synth
	rm -rf $(PNR_DIR)/flow
	mkdir -p $(PNR_DIR)/flow
	set -o pipefail; \
	$(PNR_FLOW) finish 2>&1 | tee $(PNR_DIR)/flow/flow.log

pnr-check: pnr-layout
	$(PYTHON) syn/check_layout.py --corner WC --corner BC \
	  $(PNR_REPORTS)/6_signoff.rpt $(PNR_REPORTS)/5_route_drc.rpt

# The checker refuses inputs in its working folder and paths through links,
# so it runs in the real folder with its inputs one level below. The job
# with the control rule decides the target. The second job, without the rule
# on pulses at clears and clocks, only reports whether the logic is equal
# while the first one stops at the reset synchronizer.
pnr-equiv: pnr-layout
	rm -rf $(PNR_DIR)/equiv
	mkdir -p $(PNR_DIR)/equiv/in
	cp $(PNR_RESULTS)/6_final.v $(PNR_DIR)/equiv/in/$(TOP)_routed.v
	cp -r $(PNR_DIR)/synth/stages $(PNR_DIR)/equiv/in/stages
	cp $(PNR_CELL_LIBS) $(PNR_MACRO_LIBS) $(PNR_DIR)/equiv/in/
	gatesyn ref --top $(TOP) --ignore-assertions \
	  $(addprefix --lib ,$(PNR_CELL_LIBS) $(PNR_MACRO_LIBS)) \
	  --findings $(PNR_DIR)/equiv/in/ref.findings \
	  -o $(PNR_DIR)/equiv/in/ref.v -f rtl/$(PNR_BUILD).f
	{ echo "input_paths:"; \
	  echo "  - ['in/ref.v', 'in/ref.v.boxes']"; \
	  echo "  - ['in/$(TOP)_routed.v', 'in/ref.v.boxes']"; \
	  echo "verilog_design1_top: '$(TOP)'"; \
	  echo "verilog_design2_top: '$(TOP)'"; \
	  echo "liberty_files:"; \
	  for lib in $(notdir $(PNR_CELL_LIBS) $(PNR_MACRO_LIBS)); do echo "  - 'in/$$lib'"; done; \
	  echo "mode: replace"; \
	  echo "golden_x: free"; \
	  echo "coarse_cells: true"; \
	  echo "clock: ['clk_i']"; \
	  echo "hints: ['in/stages']"; \
	  echo "budget_wall_s: $(PNR_EQUIV_BUDGET)"; \
	  echo "threads: $(PNR_CORES)"; \
	  echo "report_json: 'equiv.json'"; \
	} > $(PNR_DIR)/equiv/job.yaml
	{ sed -e 's/equiv.json/equiv_no_control_rule.json/' $(PNR_DIR)/equiv/job.yaml; \
	  echo "control_rule: off"; } > $(PNR_DIR)/equiv/job_no_control_rule.yaml
	cd $$(realpath $(PNR_DIR)/equiv) && set -o pipefail; \
	  eqcheck --config job.yaml 2>&1 | tee equiv.log; full=$$?; \
	  eqcheck --config job_no_control_rule.yaml 2>&1 | tee equiv_no_control_rule.log; \
	  echo "pnr-equiv: exit $$full with the control rule, $$? without it"; \
	  exit $$full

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
	  $(ISS_SOURCES) --top $(TB_TOP) --seed $(GATE_SEED) --cache $(PNR_DIR)/gate/cache_test \
	  +test=$(GATE_TEST) +seed=$(GATE_SEED) +cycles=$(GATE_CYCLES) $(GATE_PLUSARGS) \
	  2>&1 | tee $(PNR_DIR)/gate/test.log

gate-reset: gate-netlist
	set -o pipefail; \
	timeout $(GATE_TIMEOUT) $(GATE_SIM) $(GATE_SOURCES) dv/gate/ebr_gate_reset_tb.sv \
	  --top ebr_gate_reset_tb --cache $(PNR_DIR)/gate/cache_reset \
	  2>&1 | tee $(PNR_DIR)/gate/reset.log
