# ==============================================================================
# Makefile : lint, elaboration, regression and model targets
# ==============================================================================

.DEFAULT_GOAL := help
SHELL         := /bin/bash

# ------------------------------------------------------------------------------
# Settings
# ------------------------------------------------------------------------------
BUILD_DIR        ?= build
BUILDS           ?= large small
TOP              ?= els_top
TB_TOP           ?= els_tb
REGRESSION       ?= dv/tests/regression.list
REGRESS_LIST     ?= dv/tests/regress.list
JOBS             ?= $(shell nproc)
TEST_TIMEOUT     ?= 900
REGRESS_TIMEOUT  ?= 3600
TEST_PLUSARGS    ?=
TEST_RESULTS     ?=
VERILATOR_LINES  ?= none
VERILATOR_GROUPS ?= 16
PYTHON           ?= python3
CC               := gcc
TOOLS_DIR        := $(abspath ../tools)

# ------------------------------------------------------------------------------
# Sources
# ------------------------------------------------------------------------------
RTL_SOURCES_large := -f rtl/large.f
RTL_SOURCES_small := -f rtl/small.f
RTL_SOURCES_formal := -f rtl/formal.f

# The simulator commands of the shared flow take these, and this block has
# no instruction-set model of its own in the testbench.
ISS_SOURCES :=
ISS_OBJECT  :=
ISS_DEFINES :=
CHECKERS    := $(sort $(wildcard dv/checkers/*.sv))
TESTBENCH   := -f dv/tb.f

include $(TOOLS_DIR)/flow.mk
include sw/regs.mk

# Program traces sit in one place for every build folder, because the
# regression lines name them.
PROGRAMS_BUILD_DIR := build/programs
SPIKE_VENV         := build/venv
include dv/programs/programs.mk
include model/model.mk
include dv/coverage/coverage.mk
include formal/formal.mk

# ------------------------------------------------------------------------------
# Lint waivers
# ------------------------------------------------------------------------------
VERILATOR_WAIVERS := rtl/lint/els_waivers.vlt
FORMAT_FLAGS      := rtl/lint/verible_format.flags
FORMAT_SOURCES    := $(sort $(wildcard rtl/*/*.sv rtl/config/*/*.sv dv/checkers/*.sv))
SLANG_FLAGS       := -Wextra -Wpedantic -Werror
# Width casts that do nothing in one build are needed in another
SLANG_FLAGS       += -Wno-useless-cast

# ------------------------------------------------------------------------------
# Verilator testbench build
# ------------------------------------------------------------------------------
# Lint and style warnings are the lint target's job, so the testbench build
# stops only on warnings that change what is simulated.
VERILATOR_OPT     := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
VERILATOR_COMPILE := verilator --binary --timing --assert -Wno-lint -Wno-style \
                     --x-assign unique --x-initial unique --build-jobs $(JOBS) \
                     --output-split 20000 --output-groups $(VERILATOR_GROUPS) \
                     -MAKEFLAGS "$(VERILATOR_OPT)" \
                     --top-module {top} -Mdir {dir} -o simulation \
                     {sources}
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
	@echo "make test     regression on the simulator"
	@echo "make regress  long lines on the simulator, outside CI"
	@echo "make model    the two ordering models, outside CI"
	@echo "make mutants  mutant rows, each against its own test"
	@echo "make coverage line and branch coverage of the RTL, Verilator builds"
	@echo "make formal   queue proofs in CI time, then the harness in the simulator"
	@echo "make formal-deep  proof tasks that run past the CI limit, outside CI"
	@echo "make synth    synthesis and timing of the large build"
	@echo "make pnr      layout at both corners, equivalence and gate-level runs"
	@echo "make gate     gate-level test and reset run of the large build"
	@echo "Settings: BUILD_DIR=$(BUILD_DIR) BUILDS='$(BUILDS)' JOBS=$(JOBS)"

lint: lint-format $(addprefix lint-,$(BUILDS) formal)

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
	$(SYNTH_LINT) --top $(TOP) -f rtl/$*.f

# make coverage runs the first line of each build and test on Verilator, so
# make test leaves Verilator out by default to keep CI within its time.
# VERILATOR_LINES=first adds those lines here, on the coverage build.
test: regs-check programs
	$(PYTHON) dv/run_tests.py --list $(REGRESSION) --build-dir $(BUILD_DIR) \
	  --jobs $(JOBS) --timeout $(TEST_TIMEOUT) --top $(TB_TOP) --dut $(TOP) \
	  --plusargs '$(TEST_PLUSARGS)' --testbench '$(TESTBENCH)' --unit-dir dv/unit \
	  $(if $(TEST_RESULTS),--results $(TEST_RESULTS)) \
	  $(foreach build,$(BUILDS),--sources $(build)='$(RTL_SOURCES_$(build)) $(CHECKERS)') \
	  --simulator $(SIM_NAME) --check '$(SIM_CHECK)' --compile '' \
	  --run '$(SIM_RUN)' --lines all \
	  --simulator verilator --check '' --compile '$(COVERAGE_COMPILE)' \
	  --run '$(COVERAGE_RUN)' --lines $(VERILATOR_LINES)

# Long lines, outside CI
regress: programs
	$(PYTHON) dv/run_tests.py --list $(REGRESS_LIST) --build-dir $(BUILD_DIR)/regress \
	  --jobs $(JOBS) --timeout $(REGRESS_TIMEOUT) --top $(TB_TOP) --dut $(TOP) \
	  --plusargs '$(TEST_PLUSARGS)' --testbench '$(TESTBENCH)' --unit-dir dv/unit \
	  --results $(BUILD_DIR)/regress/results.tsv \
	  $(foreach build,$(BUILDS),--sources $(build)='$(RTL_SOURCES_$(build)) $(CHECKERS)') \
	  --simulator $(SIM_NAME) --check '$(SIM_CHECK)' --compile '' \
	  --run '$(SIM_RUN)' --lines all

# ------------------------------------------------------------------------------
# Mutants
# ------------------------------------------------------------------------------
mutants: programs
	$(PYTHON) dv/mutants/run.py --table dv/mutants/mutants.csv \
	  --regression $(REGRESSION) --build-dir $(BUILD_DIR)/mutants \
	  --tools-dir $(TOOLS_DIR) --simulator $(SIM_NAME) --jobs $(JOBS) --timeout $(TEST_TIMEOUT)

# ------------------------------------------------------------------------------
# Synthesis
# ------------------------------------------------------------------------------
SYNTH_TOP           := els_top
SYNTH_SDC           := syn/els_top.sdc
SYNTH_UNITS_els_top := els_dispatch els_load_queue els_store_queue els_load_pipe \
                       els_store_pipe els_order els_atomic els_csr

# Instance prefix of each unit in the flattened netlist, as module and prefix
# pairs. Each load and store-address pipe is reported under its module name.
SYNTH_UNIT_PATHS_els_top := els_dispatch    u_dispatch.    els_load_queue  u_load_queue. \
                            els_store_queue u_store_queue. els_load_pipe   g_load_pipe   \
                            els_store_pipe  g_store_pipe   els_order       u_order.      \
                            els_atomic      u_atomic.      els_csr         u_csr.

include $(TOOLS_DIR)/synth.mk

# ------------------------------------------------------------------------------
# Layout and gate-level settings
# ------------------------------------------------------------------------------
PNR_BUILD         := large
PNR_UNITS         := els_reset_sync els_dispatch els_load_queue els_store_queue \
                     els_load_pipe els_store_pipe els_order els_atomic els_csr \
                     els_load_queue_entries els_load_queue_park els_load_queue_search \
                     els_load_queue_limit els_store_search
GATE_PACKAGES      = rtl/config/$(GATE_BUILD)/els_config_pkg.sv rtl/pkg/els_pkg.sv
GATE_RESET_TB     := dv/gate/els_gate_reset_tb.sv

# Two harts with other writers, AMOs, LR and SC, register traffic and kills
GATE_TEST         ?= random
GATE_SEED         ?= 101
GATE_CYCLES       ?= 100000

# The line runs two netlists, one per hart, so it is given longer than the
# default and a second simulator thread.
GATE_TIMEOUT      ?= 14400
GATE_THREADS      ?= 2

include $(TOOLS_DIR)/pnr.mk
