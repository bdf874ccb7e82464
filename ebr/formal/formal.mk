# ==============================================================================
# formal.mk : branch-stream proofs and their simulation run
# ==============================================================================

# ------------------------------------------------------------------------------
# Settings
# ------------------------------------------------------------------------------
FORMAL_DIR        ?= $(BUILD_DIR)/formal
FORMAL_TASKS      ?= lemmas inv_reset inv_idle inv_setup inv_tag_range inv_rob_entries \
                     inv_rob_tags inv_rob_links inv_rob_pairs inv_rob_back inv_result_age \
                     inv_shadow_pipe inv_queue inv_records inv_candidates inv_progress \
                     inv_kill inv_log oldest squash reuse restore progress wraps life_bound life
RESTORE_TASKS     ?= restore_map restore_tags restore_rob restore_rob_tags restore_rob_links \
                     restore_rob_pairs \
                     restore_log restore_chain restore_chain_tags restore_rename \
                     restore_checkpoints restore_covers_pointer restore_covers_owned \
                     restore_covers_tags restore_walker_block restore_walker_base \
                     restore_walker_walk restore_depth
FORMAL_JOBS       ?= $(JOBS)
FORMAL_SIM_SEEDS  ?= 1 2 3 4
FORMAL_SIM_CYCLES ?= 20000

FORMAL_SIM_SOURCES  := -f rtl/formal.f +define+EBR_FORMAL_SIM +define+EBR_FORMAL_FAIR \
                       $(filter-out +define+%,$(CHECKERS)) formal/ebr_formal_tb.sv formal/ebr_formal_sim.sv
RESTORE_SIM_SOURCES := -f rtl/formal.f $(filter-out +define+%,$(CHECKERS)) \
                       formal/ebr_restore_tb.sv formal/ebr_restore_sim.sv

# The simulator command comes from the tool include with its fields filled in.
# The fetch model's C source belongs to the top-level testbench only.
formal_sim_command = $(subst {sources},$(FORMAL_SIM_SOURCES),$(subst {top},ebr_formal_sim,$(subst \
                     {dir},$(FORMAL_DIR)/sim,$(subst {seed},$(1),$(subst {dut},ebr_top,$(subst \
                     {plusargs},+cycles=$(FORMAL_SIM_CYCLES),$(filter-out $(ISS_SOURCES),$(SIM_RUN))))))))
restore_sim_command = $(subst {sources},$(RESTORE_SIM_SOURCES),$(subst {top},ebr_restore_sim,$(subst \
                      {dir},$(FORMAL_DIR)/restore_sim,$(subst {seed},$(1),$(subst {dut},ebr_walker,$(subst \
                      {plusargs},+cycles=$(FORMAL_SIM_CYCLES),$(filter-out $(ISS_SOURCES),$(SIM_RUN))))))))

# ------------------------------------------------------------------------------
# Targets
# ------------------------------------------------------------------------------
.PHONY: formal formal-proofs formal-sim formal-deep mutant-proofs

formal: formal-proofs formal-sim

# Any failed, undecided or timed-out task gives a nonzero exit. The proof
# files name their sources relative to their own folder, so they run from
# there. Each task is its own run in a folder of its own, so that its time
# limit starts with the task and parallel runs share no status database.
sby_tasks = cd formal && printf '%s\n' $(2) | \
            xargs -P $(FORMAL_JOBS) -I{} sby -f -d $(abspath $(FORMAL_DIR))/$(1)_{} $(1).sby {}

formal-proofs:
	mkdir -p $(FORMAL_DIR)
	$(call sby_tasks,ebr_formal,$(FORMAL_TASKS))

# The restore path proofs take longer than CI allows and run outside it
formal-deep:
	mkdir -p $(FORMAL_DIR)
	$(call sby_tasks,ebr_restore,$(RESTORE_TASKS))

formal-sim:
	$(if $(SIM_RUN),,$(error formal-sim needs the simulator command SIM_RUN))
	mkdir -p $(FORMAL_DIR)/sim $(FORMAL_DIR)/restore_sim
	$(foreach seed,$(FORMAL_SIM_SEEDS),$(call formal_sim_command,$(seed)) &&) true
	$(foreach seed,$(FORMAL_SIM_SEEDS),$(call restore_sim_command,$(seed)) &&) true

# Mutant rows proved equal to the design, each on a mutated copy of its
# files in the build folder
mutant-proofs:
	$(PYTHON) formal/mutants/prepare.py --row 13 --out $(FORMAL_DIR)/mutants/row13 \
	  --files rtl/common/ebr_ram_1rw.sv rtl/early/ebr_early_recovery.sv \
	  --rename ebr_ram_1rw ebr_early_recovery --proof formal/mutants/ebr_ram_mutant.sby
	cd $(FORMAL_DIR)/mutants/row13 && sby -f ebr_ram_mutant.sby
