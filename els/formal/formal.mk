# ==============================================================================
# formal.mk : queue proofs and their simulation run
# ==============================================================================

# ------------------------------------------------------------------------------
# Settings
# ------------------------------------------------------------------------------
FORMAL_DIR        ?= $(BUILD_DIR)/formal
FORMAL_JOBS       ?= $(JOBS)
FORMAL_SIM_SEEDS  ?= 1 2 3 4
FORMAL_SIM_CYCLES ?= 20000

# Every proof file of the folder takes part, each with the tasks of its own
# [tasks] section. A file without one is a single task.
FORMAL_FILES := $(sort $(notdir $(basename $(wildcard formal/*.sby))))

FORMAL_SIM_SOURCES := -f rtl/formal.f +define+ELS_FORMAL_SIM +define+ELS_STORE_MISS +define+ELS_IMMEDIATE \
                      $(CHECKERS) \
                      formal/els_formal_tb.sv formal/els_formal_sim.sv

# The simulator command comes from the tool include with its fields filled in
formal_sim_command = $(subst {sources},$(FORMAL_SIM_SOURCES),$(subst {top},els_formal_sim,$(subst \
                     {dir},$(FORMAL_DIR)/sim,$(subst {seed},$(1),$(subst {dut},els_top,$(subst \
                     {plusargs},+cycles=$(FORMAL_SIM_CYCLES),$(SIM_RUN)))))))

# One line per task: the proof file and the task name
formal_task_lines = cd formal && for file in $(FORMAL_FILES); do \
                      awk -v file=$$file '/^\[tasks\]/ { inside = 1; found = 1; next } \
                        /^\[/ { inside = 0 } \
                        inside && NF && $$1 !~ /^\#/ { sub(/:$$/, "", $$1); print file, $$1 } \
                        END { if (!found) print file }' $$file.sby; \
                    done

# Each task is its own run with its own folder, so that its time limit starts
# with the task and parallel runs of one file share no status database. The
# proof files name their sources relative to their own folder, so they run
# from there. Any failed, undecided or timed-out task gives a nonzero exit.
formal_run_tasks = ( $(formal_task_lines) ) | $(1) | \
                   xargs -r -P $(FORMAL_JOBS) -L 1 sh -c \
                     'cd formal && sby -f -d $(abspath $(FORMAL_DIR))/$$0_$$1 $$0.sby $$1'

# ------------------------------------------------------------------------------
# Targets
# ------------------------------------------------------------------------------
.PHONY: formal formal-proofs formal-sim formal-deep

formal: formal-proofs formal-sim

formal-proofs:
	mkdir -p $(FORMAL_DIR)
	$(call formal_run_tasks,{ grep -v '_deep$$' || true; })

# Tasks that take longer than CI allows
formal-deep:
	mkdir -p $(FORMAL_DIR)
	$(call formal_run_tasks,{ grep '_deep$$' || true; })

formal-sim:
	$(if $(SIM_RUN),,$(error formal-sim needs the simulator command SIM_RUN))
	mkdir -p $(FORMAL_DIR)/sim
	$(foreach seed,$(FORMAL_SIM_SEEDS),$(call formal_sim_command,$(seed)) &&) true
