# ==============================================================================
# Makefile : lint, elaboration, regression and mutant targets
# ==============================================================================

.DEFAULT_GOAL := help
SHELL         := /bin/bash

# ------------------------------------------------------------------------------
# Settings
# ------------------------------------------------------------------------------
BUILD_DIR        ?= build
BUILDS           ?= large small
TOP              ?= ebr_top
TB_TOP           ?= ebr_tb
REGRESSION       ?= dv/tests/regression.list
REGRESS_LIST     ?= dv/tests/regress.list
JOBS             ?= $(shell nproc)
TEST_TIMEOUT     ?= 900
REGRESS_TIMEOUT  ?= 3600
TEST_PLUSARGS    ?=
TEST_RESULTS     ?=
VERILATOR_LINES  ?= first
VERILATOR_GROUPS ?= 16
PYTHON           ?= python3
CC               := gcc
TOOLS_DIR        := $(abspath ../tools)

# ------------------------------------------------------------------------------
# Sources
# ------------------------------------------------------------------------------
RTL_SOURCES_large := -f rtl/large.f -f dv/macros.f
RTL_SOURCES_small := -f rtl/small.f
MACRO_MODELS_large = $(shell sed -e 's://.*::' dv/macros.f)
MACRO_CELLS_large  = $(basename $(notdir $(MACRO_MODELS_large)))

ISS_SOURCES := $(wildcard dv/fetch/ebr_iss.c)
ISS_OBJECT  := $(if $(ISS_SOURCES),$(abspath $(BUILD_DIR)/verilator/ebr_iss.o))
ISS_DEFINES := $(if $(ISS_SOURCES),+define+EBR_FETCH_ISS)
CHECKERS    := $(ISS_DEFINES) $(sort $(wildcard dv/checkers/*.sv))
TESTBENCH   := -f dv/tb.f

# ------------------------------------------------------------------------------
# Layout and gate-level settings
# ------------------------------------------------------------------------------
PNR_BUILD         := large
PNR_MACROS        := fakeregfile_32x46 fakeram7_256x32
PNR_UNITS         := ebr_reset_sync ebr_boq ebr_boq_bank ebr_checkpoint_store ebr_walker \
                     ebr_rename_log ebr_resolve ebr_frontend_repair ebr_event_collector \
                     ebr_early_recovery ebr_csr
GATE_PACKAGES      = rtl/config/$(GATE_BUILD)/ebr_config_pkg.sv rtl/pkg/ebr_pkg.sv
GATE_MACRO_MODELS  = $(MACRO_MODELS_large)
GATE_RESET_TB     := dv/gate/ebr_gate_reset_tb.sv

# A regression line with walks, early recoveries and trap flushes
GATE_TEST         ?= csr_traffic
GATE_SEED         ?= 839
GATE_CYCLES       ?= 100000
GATE_PLUSARGS     ?= +ebr_early_model

include $(TOOLS_DIR)/flow.mk
include formal/formal.mk
include $(TOOLS_DIR)/synth.mk
include $(TOOLS_DIR)/pnr.mk
include sw/regs.mk
-include dv/fetch/programs.mk
include dv/coverage/coverage.mk

# ------------------------------------------------------------------------------
# Lint waivers
# ------------------------------------------------------------------------------
VERILATOR_WAIVERS := rtl/lint/ebr_waivers.vlt
FORMAT_FLAGS      := rtl/lint/verible_format.flags
FORMAT_SOURCES    := $(sort $(wildcard rtl/*/*.sv rtl/config/*/*.sv dv/checkers/*.sv))
SLANG_FLAGS       := -Wextra -Wpedantic -Werror
# Width casts that do nothing in one build are needed in another
SLANG_FLAGS       += -Wno-useless-cast

# ------------------------------------------------------------------------------
# Verilator testbench build
# ------------------------------------------------------------------------------
# Lint and style warnings are the lint target's job, so the testbench build
# stops only on warnings that change what is simulated. The model is built at
# -O1, except the slow-path code (constructors and initial setup), which runs
# once and is built at -O0 to save compile time. The runner gives each build
# its share of the jobs.
VERILATOR_OPT     := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
VERILATOR_COMPILE := verilator --binary --timing --assert -Wno-lint -Wno-style \
                     --x-assign unique --x-initial unique --build-jobs {jobs} \
                     --output-split 20000 --output-groups $(VERILATOR_GROUPS) \
                     -MAKEFLAGS "$(VERILATOR_OPT)" \
                     --top-module {top} -Mdir {dir} -o simulation \
                     {sources} $(ISS_OBJECT)
VERILATOR_RUN     := {dir}/simulation +verilator+seed+{seed} \
                     +verilator+rand+reset+2 {plusargs}

# ------------------------------------------------------------------------------
# Targets
# ------------------------------------------------------------------------------
.PHONY: help lint lint-format format elab test regress mutants

help:
	@echo "make lint     formatter check, Verilator -Wall and slang on every build"
	@echo "make format   format every RTL file and bound checker in place"
	@echo "make elab     synthesis lint: no latch, loop, undriven or multiply driven net"
	@echo "make test     regression on the simulator, a subset on Verilator"
	@echo "make regress  long random lines on the simulator, outside CI"
	@echo "make mutants  mutant rows whose unit tests run in CI"
	@echo "make synth    synthesis and timing of the large build"
	@echo "make pnr      layout at both corners, equivalence and gate-level runs"
	@echo "make gate     gate-level test and reset run of the large build"
	@echo "make coverage line and branch coverage of the RTL, Verilator builds"
	@echo "make formal   proofs on the formal build and their simulation run"
	@echo "make mutant-proofs  equivalence proofs of mutant rows"
	@echo "Settings: BUILD_DIR=$(BUILD_DIR) BUILDS='$(BUILDS)' JOBS=$(JOBS)"

lint: lint-format $(addprefix lint-,$(BUILDS))

# Every RTL file and bound checker must be left unchanged by the formatter
lint-format:
	@status=0; \
	for file in $(FORMAT_SOURCES); do \
	  verible-verilog-format --flagfile=$(FORMAT_FLAGS) --verify $$file >/dev/null 2>&1 || \
	    { echo "lint: $$file is not formatted (make format)"; status=1; }; \
	done; \
	exit $$status

format:
	verible-verilog-format --flagfile=$(FORMAT_FLAGS) --inplace $(FORMAT_SOURCES)

lint-%:
	verilator --lint-only -Wall --top-module $(TOP) $(VERILATOR_WAIVERS) $(RTL_SOURCES_$*)
	slang --top $(TOP) $(SLANG_FLAGS) $(RTL_SOURCES_$*)

elab: $(addprefix elab-,$(BUILDS))

elab-%:
	$(SYNTH_LINT) --top $(TOP) \
	  $(call synth_lint_macros,$(MACRO_MODELS_$*),$(MACRO_CELLS_$*)) -f rtl/$*.f

ifneq ($(ISS_OBJECT),)
$(ISS_OBJECT): $(ISS_SOURCES)
	mkdir -p $(@D)
	$(CC) -O2 -c $< -o $@
endif

# The Verilator lines use the coverage build, so that make coverage finds
# every build done and compiles nothing again.
test: regs-check formal-sim $(ISS_OBJECT) $(if $(PROGRAMS),programs)
	$(PYTHON) dv/run_tests.py --list $(REGRESSION) --build-dir $(BUILD_DIR) \
	  --jobs $(JOBS) --timeout $(TEST_TIMEOUT) --top $(TB_TOP) --dut $(TOP) \
	  --plusargs '$(TEST_PLUSARGS)' --testbench '$(TESTBENCH)' --unit-dir dv/unit \
	  $(if $(TEST_RESULTS),--results $(TEST_RESULTS)) \
	  $(foreach build,$(BUILDS),--sources $(build)='$(RTL_SOURCES_$(build)) $(CHECKERS)') \
	  --simulator $(SIM_NAME) --check '$(SIM_CHECK)' --compile '' \
	  --run '$(SIM_RUN)' --lines all \
	  --simulator verilator --check '' --compile '$(COVERAGE_COMPILE)' \
	  --run '$(COVERAGE_RUN)' --lines $(VERILATOR_LINES)

# Long random lines, outside CI
regress: $(ISS_OBJECT) $(if $(PROGRAMS),programs)
	$(PYTHON) dv/run_tests.py --list $(REGRESS_LIST) --build-dir $(BUILD_DIR)/regress \
	  --jobs $(JOBS) --timeout $(REGRESS_TIMEOUT) --top $(TB_TOP) --dut $(TOP) \
	  --plusargs '$(TEST_PLUSARGS)' --testbench '$(TESTBENCH)' --unit-dir dv/unit \
	  --results $(BUILD_DIR)/regress/results.tsv \
	  $(foreach build,$(BUILDS),--sources $(build)='$(RTL_SOURCES_$(build)) $(CHECKERS)') \
	  --simulator $(SIM_NAME) --check '$(SIM_CHECK)' --compile '' \
	  --run '$(SIM_RUN)' --lines all

mutants:
	$(PYTHON) dv/mutants/run.py --table dv/mutants/mutants.csv \
	  --regression $(REGRESSION) --build-dir $(BUILD_DIR)/mutants --jobs $(JOBS)
