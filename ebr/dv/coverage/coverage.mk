# ==============================================================================
# coverage.mk : line and branch coverage of the RTL
# ==============================================================================

# ------------------------------------------------------------------------------
# Settings
# ------------------------------------------------------------------------------
COVERAGE_DIR        ?= $(BUILD_DIR)/coverage
COVERAGE_GOAL       ?= 90
COVERAGE_LINES      ?= coverage
COVERAGE_EXCLUSIONS := dv/coverage/exclusions

# The exclusions file must come before the sources, because the simulator
# applies it only to files read after it. It turns off the line and branch
# points of testbench code but not its cover properties.
COVERAGE_COMPILE = $(subst {sources},--coverage-line --coverage-user \
                   $(COVERAGE_EXCLUSIONS) {sources},$(VERILATOR_COMPILE))
COVERAGE_RUN     = $(VERILATOR_RUN) \
                   +verilator+coverage+file+{dir}/logs/coverage_{seed}.dat

# ------------------------------------------------------------------------------
# Target
# ------------------------------------------------------------------------------
.PHONY: coverage

# The runs use the Verilator builds of make test, which are compiled with
# coverage on, and write their data beside them.
coverage: $(ISS_OBJECT) $(if $(PROGRAMS),programs)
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
	  --build-dir $(BUILD_DIR) --output $(COVERAGE_DIR) --unit-dir dv/unit \
	  --exclusions $(COVERAGE_EXCLUSIONS) \
	  $(foreach build,$(BUILDS),--file-list $(build)=rtl/$(build).f) \
	  --goal $(COVERAGE_GOAL) || status=1; \
	exit $$status
