# ==============================================================================
# Makefile : lint, elaboration, regression and mutant targets
# ==============================================================================

.DEFAULT_GOAL := help
SHELL         := /bin/bash

# ------------------------------------------------------------------------------
# Settings
# ------------------------------------------------------------------------------
BUILD_DIR       ?= build
BUILDS          ?= large small
TOP             ?= ebr_top
TB_TOP          ?= ebr_tb
REGRESSION      ?= dv/tests/regression.list
JOBS            ?= $(shell nproc)
TEST_TIMEOUT    ?= 900
TEST_PLUSARGS   ?=
TEST_RESULTS    ?=
VERILATOR_LINES ?= first
PYTHON          ?= python3
CC              := gcc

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

include tools/flow.mk
include formal/formal.mk
include tools/synth.mk
include sw/regs.mk
-include dv/fetch/programs.mk
include dv/coverage/coverage.mk

# ------------------------------------------------------------------------------
# Lint waivers
# ------------------------------------------------------------------------------
VERILATOR_WAIVERS := rtl/lint/ebr_waivers.vlt
SLANG_FLAGS       := -Wextra -Wpedantic -Werror
# Width casts that do nothing in one build are needed in another
SLANG_FLAGS       += -Wno-useless-cast

# ------------------------------------------------------------------------------
# Verilator testbench build
# ------------------------------------------------------------------------------
# Lint and style warnings are the lint target's job, so the testbench build
# stops only on warnings that change what is simulated. The testbench's
# initial process holds every test task inline and takes the C++ compiler
# many minutes when optimized, so the model is built at -O0 in split files.
VERILATOR_COMPILE := verilator --binary --timing --assert -Wno-lint -Wno-style \
                     --x-assign unique --x-initial unique --build-jobs 4 \
                     --output-split 20000 -CFLAGS -O0 \
                     --top-module {top} -Mdir {dir} -o simulation \
                     {sources} $(ISS_OBJECT)
VERILATOR_RUN     := {dir}/simulation +verilator+seed+{seed} \
                     +verilator+rand+reset+2 {plusargs}

# ------------------------------------------------------------------------------
# Targets
# ------------------------------------------------------------------------------
.PHONY: help lint elab test mutants

help:
	@echo "make lint     Verilator -Wall and slang on every build"
	@echo "make elab     synthesis lint: no latch, loop, undriven or multiply driven net"
	@echo "make test     regression on the simulator, a subset on Verilator"
	@echo "make mutants  mutant rows whose unit tests run in CI"
	@echo "make synth    synthesis and timing of the large build"
	@echo "make coverage line and branch coverage of the RTL, Verilator builds"
	@echo "make formal   proofs on the formal build and their simulation run"
	@echo "make mutant-proofs  equivalence proofs of mutant rows"
	@echo "Settings: BUILD_DIR=$(BUILD_DIR) BUILDS='$(BUILDS)' JOBS=$(JOBS)"

lint: $(addprefix lint-,$(BUILDS))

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

test: regs-check formal-sim $(ISS_OBJECT) $(if $(PROGRAMS),programs)
	$(PYTHON) dv/run_tests.py --list $(REGRESSION) --build-dir $(BUILD_DIR) \
	  --jobs $(JOBS) --timeout $(TEST_TIMEOUT) --top $(TB_TOP) --dut $(TOP) \
	  --plusargs '$(TEST_PLUSARGS)' --testbench '$(TESTBENCH)' --unit-dir dv/unit \
	  $(if $(TEST_RESULTS),--results $(TEST_RESULTS)) \
	  $(foreach build,$(BUILDS),--sources $(build)='$(RTL_SOURCES_$(build)) $(CHECKERS)') \
	  --simulator $(SIM_NAME) --check '$(SIM_CHECK)' --compile '' \
	  --run '$(SIM_RUN)' --lines all \
	  --simulator verilator --check '' --compile '$(VERILATOR_COMPILE)' \
	  --run '$(VERILATOR_RUN)' --lines $(VERILATOR_LINES)

mutants:
	$(PYTHON) dv/mutants/run.py --table dv/mutants/mutants.csv \
	  --regression $(REGRESSION) --build-dir $(BUILD_DIR)/mutants --jobs $(JOBS)
