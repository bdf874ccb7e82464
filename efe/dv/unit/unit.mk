# ==============================================================================
# unit.mk : decode and direction predictor unit testbenches
# ==============================================================================

# ------------------------------------------------------------------------------
# Settings
# ------------------------------------------------------------------------------
UNIT_BUILD_DIR ?= $(BUILD_DIR)/unit
UNIT_BUILDS    ?= large small formal
UNIT_TESTS     ?= decode direction
UNIT_JOBS      ?= 2
UNIT_SEED      ?= 1
UNIT_PLUSARGS  ?=
UNIT_KNOWN     ?= dv/unit/known_failures.list

# sim runs the simulator of the tool flow, verilator runs Verilator
UNIT_SIMULATOR ?= sim

UNIT_TOP_decode    := efe_decode_unit_tb
UNIT_TOP_direction := efe_direction_unit_tb
UNIT_DUT_decode    := efe_decode
UNIT_DUT_direction := efe_direction

UNIT_SOURCES_decode    := +incdir+dv/ref dv/checkers/efe_decode_checker.sv \
                          dv/unit/decode/efe_decode_unit_tb.sv dv/ref/efe_ref_decoder.c
UNIT_SOURCES_direction := dv/checkers/efe_direction_checker.sv \
                          dv/unit/direction/efe_direction_model.sv \
                          dv/unit/direction/efe_direction_unit_tb.sv

# Lint and style warnings are the lint target's job. Each compile takes one
# job, so that UNIT_JOBS runs build side by side.
UNIT_VERILATOR_OPT := OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O1
UNIT_VERILATOR     := verilator --binary --timing --assert -Wno-lint -Wno-style \
                      --x-assign unique --x-initial unique --build-jobs 1 \
                      -MAKEFLAGS "$(UNIT_VERILATOR_OPT)" -CFLAGS -I$(abspath dv/ref)

UNIT_RUNS    := $(foreach test,$(UNIT_TESTS),$(foreach build,$(UNIT_BUILDS),$(test)-$(build)))
UNIT_RESULTS := $(UNIT_RUNS:%=$(UNIT_BUILD_DIR)/%/result)

# ------------------------------------------------------------------------------
# Run commands
# ------------------------------------------------------------------------------
# $(1) test, $(2) build, $(3) run folder
unit_files = $(RTL_SOURCES_$(2)) $(UNIT_SOURCES_$(1))
unit_plusargs = +seed=$(UNIT_SEED) $(UNIT_PLUSARGS)

unit_command_sim = $(subst {sources},$(call unit_files,$(1),$(2)),$(subst {top},$(UNIT_TOP_$(1)),\
                   $(subst {dir},$(3)/cache,$(subst {seed},$(UNIT_SEED),$(subst {dut},$(UNIT_DUT_$(1)),\
                   $(subst {plusargs},$(unit_plusargs),$(SIM_RUN)))))))

unit_command_verilator = $(UNIT_VERILATOR) --top-module $(UNIT_TOP_$(1)) -Mdir $(3)/obj \
                         -o simulation $(call unit_files,$(1),$(2)) && \
                         $(3)/obj/simulation +verilator+seed+$(UNIT_SEED) \
                         +verilator+rand+reset+2 +verilator+error+limit+100000 \
                         $(unit_plusargs)

# ------------------------------------------------------------------------------
# Targets
# ------------------------------------------------------------------------------
.PHONY: unit unit-clean

# Each run writes pass or fail into its result file and the summary counts
# them, so one failing run does not hide the others. A run passes only when
# the simulation exits cleanly, its testbench printed PASS and no error was
# printed, because Verilator goes on past an assertion here. A failed run
# that the known-failure list explains is counted as failed but does not fail
# the target.
unit:
	@rm -f $(UNIT_RESULTS)
	@$(MAKE) --no-print-directory -k -j$(UNIT_JOBS) $(UNIT_RESULTS) || true
	@passed=0; failed=0; known=0; \
	for run in $(UNIT_RUNS); do \
	  log=$(UNIT_BUILD_DIR)/$$run/log; \
	  if grep -qx pass $(UNIT_BUILD_DIR)/$$run/result 2>/dev/null; then \
	    passed=$$((passed + 1)); continue; \
	  fi; \
	  failed=$$((failed + 1)); \
	  entry=$$(grep -v '^#' $(UNIT_KNOWN) | awk -v run=$$run '$$1 == run'); \
	  pattern=$$(echo "$$entry" | sed -E 's/^[^ ]+ +[^ ]+ +//'); \
	  if [ -n "$$entry" ] && grep -qx PASS $$log && grep -qE '(^ERROR|%Error)' $$log && \
	     ! grep -E '(^ERROR|%Error|%Fatal)' $$log | grep -qEv "$$pattern"; then \
	    known=$$((known + 1)); \
	    echo "unit: $$run failed, known case $$(echo $$entry | cut -d' ' -f2)"; \
	  else \
	    echo "unit: $$run failed, see $$log"; \
	  fi; \
	done; \
	echo "unit: $$passed passed, $$failed failed ($$known known)"; \
	test $$failed -eq $$known

# The block's regression runs the unit testbenches too
test: unit

unit-clean:
	rm -rf $(UNIT_BUILD_DIR)

define unit_run_rule
$(UNIT_BUILD_DIR)/$(1)-$(2)/result: $(filter %.sv %.c,$(UNIT_SOURCES_$(1)))
	@rm -rf $$(@D) && mkdir -p $$(@D)
	@if ( $(call unit_command_$(UNIT_SIMULATOR),$(1),$(2),$$(@D)) ) > $$(@D)/log 2>&1 && \
	    grep -qx PASS $$(@D)/log && ! grep -qE '(^ERROR|%Error|%Fatal)' $$(@D)/log; then \
	  echo pass > $$@; echo "unit: $(1)-$(2) passed"; \
	else \
	  echo fail > $$@; echo "unit: $(1)-$(2) failed"; \
	fi
endef

$(foreach test,$(UNIT_TESTS),$(foreach build,$(UNIT_BUILDS),\
  $(eval $(call unit_run_rule,$(test),$(build)))))
