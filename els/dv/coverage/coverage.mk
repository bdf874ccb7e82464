# ==============================================================================
# coverage.mk : line and branch coverage of the RTL
# ==============================================================================

# ------------------------------------------------------------------------------
# Settings
# ------------------------------------------------------------------------------
COVERAGE_DIR              ?= $(BUILD_DIR)/coverage
COVERAGE_GOAL             ?= 90
COVERAGE_LINES            ?= coverage
COVERAGE_EXCLUSIONS       := dv/coverage/exclusions
COVERAGE_BUILD_EXCLUSIONS := dv/coverage/exclusions_{build}
COVERAGE_KNOWN_MISSES     := dv/coverage/known_misses

# The exclusion files must come before the sources, because Verilator applies
# them only to files read after them. They turn off the line and branch points
# of testbench code but not its cover properties.
# Branch coverage puts a counter into a package function called inside $past,
# and Verilator flags that counter as a side effect. It changes only the
# count, so the warning is off in this build.
COVERAGE_COMPILE = $(subst {sources},--coverage-line --coverage-user -Wno-SIDEEFFECT \
                   $(COVERAGE_EXCLUSIONS) $(COVERAGE_BUILD_EXCLUSIONS) {sources}, \
                   $(VERILATOR_COMPILE))
COVERAGE_RUN     = $(VERILATOR_RUN) \
                   +verilator+coverage+file+{dir}/logs/coverage_{test}_{seed}.dat

# ------------------------------------------------------------------------------
# Target
# ------------------------------------------------------------------------------
.PHONY: coverage

# The runs use the Verilator builds of make test, which are compiled with
# coverage on, and write their data beside them.
coverage: regs-check programs
	rm -rf $(COVERAGE_DIR)
	mkdir -p $(COVERAGE_DIR)
	find $(BUILD_DIR)/verilator -name 'coverage_*.dat' -delete 2>/dev/null || true
	status=0; \
	$(PYTHON) dv/run_tests.py --list $(REGRESSION) --build-dir $(BUILD_DIR) \
	  --jobs $(JOBS) --timeout $(TEST_TIMEOUT) --top $(TB_TOP) --dut $(TOP) \
	  --plusargs '$(TEST_PLUSARGS)' --testbench '$(TESTBENCH)' --unit-dir dv/unit \
	  --results $(COVERAGE_DIR)/results.tsv \
	  $(foreach build,$(BUILDS),--sources $(build)='$(RTL_SOURCES_$(build)) $(CHECKERS)') \
	  --simulator verilator --check '' --compile '$(COVERAGE_COMPILE)' \
	  --run '$(COVERAGE_RUN)' --lines $(COVERAGE_LINES) || status=1; \
	$(PYTHON) dv/coverage/report.py --results $(COVERAGE_DIR)/results.tsv \
	  --build-dir $(BUILD_DIR) --output $(COVERAGE_DIR) \
	  --exclusions $(COVERAGE_EXCLUSIONS) --known-misses $(COVERAGE_KNOWN_MISSES) \
	  $(foreach build,$(BUILDS),--build-exclusions \
	    $(build)=$(subst {build},$(build),$(COVERAGE_BUILD_EXCLUSIONS))) \
	  $(foreach build,$(BUILDS),--file-list $(build)=rtl/$(build).f) \
	  --goal $(COVERAGE_GOAL) || status=1; \
	exit $$status
