# ==============================================================================
# Makefile : lint, elaboration and regression targets
# ==============================================================================

.DEFAULT_GOAL := help
SHELL         := /bin/bash

# ------------------------------------------------------------------------------
# Settings
# ------------------------------------------------------------------------------
BUILD_DIR        ?= build
BUILDS           ?= large small
TOP              ?= efe_top
TB_TOP           ?= efe_tb
REGRESSION       ?= dv/tests/regression.list
JOBS             ?= $(shell nproc)
TEST_TIMEOUT     ?= 900
PYTHON           ?= python3
CC               := gcc
TOOLS_DIR        := $(abspath ../tools)

# ------------------------------------------------------------------------------
# Sources
# ------------------------------------------------------------------------------
RTL_SOURCES_large  := -f rtl/large.f -f dv/macros.f
RTL_SOURCES_small  := -f rtl/small.f
RTL_SOURCES_formal := -f rtl/formal.f

MACRO_MODELS_large = $(shell sed -e 's://.*::' dv/macros.f)
MACRO_CELLS_large  = $(basename $(notdir $(MACRO_MODELS_large)))

CHECKERS  := $(sort $(wildcard dv/checkers/*.sv))
TESTBENCH := -f dv/tb.f

ISS_SOURCES :=
ISS_OBJECT  :=
ISS_DEFINES :=

include $(TOOLS_DIR)/flow.mk
include sw/regs.mk
-include dv/ref/ref.mk
-include dv/programs/programs.mk
-include dv/tests/tests.mk
-include dv/unit/unit.mk

# ------------------------------------------------------------------------------
# Lint waivers
# ------------------------------------------------------------------------------
VERILATOR_WAIVERS := rtl/lint/efe_waivers.vlt
FORMAT_FLAGS      := rtl/lint/verible_format.flags
FORMAT_SOURCES    := $(sort $(wildcard rtl/*/*.sv rtl/config/*/*.sv dv/checkers/*.sv))
SLANG_FLAGS       := -Wextra -Wpedantic -Werror
# Width casts that do nothing in one build are needed in another
SLANG_FLAGS       += -Wno-useless-cast

# ------------------------------------------------------------------------------
# Mutants
# ------------------------------------------------------------------------------
# Every row builds a copy of the tree and runs its line there. The reference
# models and compiled programs of this tree serve every row.
.PHONY: mutants

mutants: programs
	$(PYTHON) dv/mutants/run.py --table dv/mutants/mutants.csv \
	  --regression $(REGRESSION) --build-dir $(BUILD_DIR)/mutants \
	  --tools-dir $(TOOLS_DIR) --reference-dir $(abspath $(REF_BUILD_DIR)) \
	  --simulator $(SIM_NAME) --jobs $(JOBS) --timeout $(TEST_TIMEOUT)

# ------------------------------------------------------------------------------
# Synthesis
# ------------------------------------------------------------------------------
SYNTH_TOP           := efe_top
SYNTH_SDC           := syn/efe_top.sdc
SYNTH_MACROS        := fakeregfile_64x64 fakeregfile_128x64 fakeram7_64x256 fakeram7_256x256
SYNTH_UNITS_efe_top := efe_predict efe_btb efe_direction efe_target efe_train efe_ftq \
                       efe_fetch efe_decode efe_uop_cache efe_uop_queue efe_csr

# Instance prefix of each unit in the flattened netlist, as module and prefix
# pairs
SYNTH_UNIT_PATHS_efe_top := efe_predict   u_predict.           efe_btb       u_predict.u_btb.       \
                            efe_direction u_predict.u_direction. efe_target  u_predict.u_target.    \
                            efe_train     u_train.             efe_ftq       u_ftq.                 \
                            efe_fetch     u_fetch.             efe_decode    u_decode.              \
                            efe_uop_cache u_uop_cache.         efe_uop_queue u_uop_queue.           \
                            efe_csr       u_csr.

# The micro-op queue and the FTQ are written and read several entries per
# cycle, so they are flop arrays past the default memory limit in every build.
# The small build also keeps its tables in flops.
SYNTH_MEMORY_LIMIT := 65536

include $(TOOLS_DIR)/synth.mk

# ------------------------------------------------------------------------------
# Layout settings
# ------------------------------------------------------------------------------
# The layout starts from the same build, macros and memory limit as synthesis.
# Every unit and the reset synchronizer stay modules of their own.
PNR_BUILD         := large
PNR_MACROS        := $(SYNTH_MACROS)
PNR_MEMORY_LIMIT  := $(SYNTH_MEMORY_LIMIT)
PNR_UNITS         := efe_reset_sync $(SYNTH_UNITS_efe_top)

# ------------------------------------------------------------------------------
# Targets
# ------------------------------------------------------------------------------
.PHONY: help lint lint-format format elab

help:
	@echo "make lint     formatter check, Verilator -Wall and slang on every build"
	@echo "make format   format every RTL file and bound checker in place"
	@echo "make elab     synthesis lint: no latch, loop, undriven or multiply driven net"
	@echo "make test     regression on the simulator"
	@echo "make mutants  mutant rows, each against its own test"
	@echo "make synth    synthesis and timing (SYNTH_BUILD=large or small)"
	@echo "make pnr      layout at both corners, equivalence and gate-level runs"
	@echo "make pnr-unit layout, check and proof of one unit (PNR_UNIT=module)"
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
	$(SYNTH_LINT) --top $(TOP) \
	  $(call synth_lint_macros,$(MACRO_MODELS_$*),$(MACRO_CELLS_$*)) -f rtl/$*.f

# ------------------------------------------------------------------------------
# Gate-level settings
# ------------------------------------------------------------------------------
GATE_PACKAGES       = rtl/config/$(GATE_BUILD)/efe_config_pkg.sv rtl/pkg/efe_pkg.sv
GATE_MACRO_MODELS   = $(MACRO_MODELS_large)
GATE_RESET_TB      := dv/gate/efe_gate_reset_tb.sv

# A random program to its end, with mispredicts, early recoveries, flushes,
# misses, cancels, prefetches and a register read
GATE_TEST          ?= random
GATE_SEED          ?= 101
GATE_CYCLES        ?= 300000
GATE_PLUSARGS      ?= +program=random_1 +program_dir=$(PROGRAMS_BUILD_DIR)

# The testbench probes of the fetch unit's ports are left out, because the flat
# netlist has no such unit. The reference models are compiled in as in every
# top-level run.
GATE_TEST_SOURCES   = +define+EFE_GATE_LEVEL $(TB_C_SOURCES)

# The program ends near cycle 17,600 and the run takes under a minute
GATE_TIMEOUT       ?= 1800
GATE_THREADS       ?= 2

gate-test: programs

include $(TOOLS_DIR)/pnr.mk
