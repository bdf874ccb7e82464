# ==============================================================================
# tests.mk : top-level regression and long random runs
# ==============================================================================

# ------------------------------------------------------------------------------
# Settings
# ------------------------------------------------------------------------------
REGRESS_LIST       ?= dv/tests/regress.list
REGRESS_TIMEOUT    ?= 3600
TEST_PLUSARGS      ?=
TEST_RESULTS       ?=
TB_VERILATOR_LINES ?= none
KNOWN_FAILURES     ?= dv/tests/known_failures.list

# The instruction-set model and the reference decoder are compiled into
# every simulation, and the lines name programs by their build folder.
TB_C_SOURCES       := $(REF_DPI_SOURCES)
TB_PLUSARGS        := +program_dir=$(PROGRAMS_BUILD_DIR) $(TEST_PLUSARGS)
TB_SOURCES          = $(foreach build,$(BUILDS), \
                        --sources $(build)='$(RTL_SOURCES_$(build)) $(CHECKERS) $(TB_C_SOURCES)')

# Verilator runs the same testbench on request, for coverage and as a
# second simulator.
TB_VERILATOR_COMPILE := verilator --binary --timing --assert -Wno-lint -Wno-style \
                        --x-assign unique --x-initial unique --no-sched-zero-delay \
                        --build-jobs $(JOBS) \
                        -CFLAGS -O1 -LDFLAGS -lm \
                        --top-module {top} -Mdir {dir} -o simulation {sources}
TB_VERILATOR_RUN     := {dir}/simulation +verilator+seed+{seed} +verilator+rand+reset+2 \
                        +verilator+error+limit+100000 \
                        {plusargs}

# ------------------------------------------------------------------------------
# Targets
# ------------------------------------------------------------------------------
.PHONY: test regress

test: programs
	$(PYTHON) dv/run_tests.py --list $(REGRESSION) --build-dir $(BUILD_DIR) \
	  --jobs $(JOBS) --timeout $(TEST_TIMEOUT) --top $(TB_TOP) --dut $(TOP) \
	  --plusargs '$(TB_PLUSARGS)' --testbench '$(TESTBENCH)' --unit-dir dv/unit \
	  --known $(KNOWN_FAILURES) \
	  $(if $(TEST_RESULTS),--results $(TEST_RESULTS)) $(TB_SOURCES) \
	  --simulator $(SIM_NAME) --check '$(SIM_CHECK)' --compile '' \
	  --run '$(SIM_RUN)' --lines all \
	  --simulator verilator --check '' --compile '$(TB_VERILATOR_COMPILE)' \
	  --run '$(TB_VERILATOR_RUN)' --lines $(TB_VERILATOR_LINES)

# Long random lines, outside CI
regress: programs
	$(PYTHON) dv/run_tests.py --list $(REGRESS_LIST) --build-dir $(BUILD_DIR)/regress \
	  --jobs $(JOBS) --timeout $(REGRESS_TIMEOUT) --top $(TB_TOP) --dut $(TOP) \
	  --plusargs '$(TB_PLUSARGS)' --testbench '$(TESTBENCH)' --unit-dir dv/unit \
	  --known $(KNOWN_FAILURES) \
	  --results $(BUILD_DIR)/regress/results.tsv $(TB_SOURCES) \
	  --simulator $(SIM_NAME) --check '$(SIM_CHECK)' --compile '' \
	  --run '$(SIM_RUN)' --lines all
