# ==============================================================================
# Makefile : every check of every block
# ==============================================================================

.DEFAULT_GOAL := help
SHELL         := /bin/bash

BLOCKS := ebr els efe

# ------------------------------------------------------------------------------
# Checks of each block
# ------------------------------------------------------------------------------
# A target that a block does not have yet is named here, so that the run
# prints the gap instead of passing over it.
CHECKS         := lint elab mutants test coverage formal
CHECKS_ebr     := lint elab mutants test coverage formal
CHECKS_els     := lint elab mutants test coverage formal
CHECKS_efe     := lint elab mutants test

# The simulation checks of the blocks run side by side, each block's in
# order, so that one block's serial tail overlaps another's parallel work.
# The proofs run afterwards, one block at a time, because their tasks carry
# wall-clock limits that a loaded machine would eat into.
SIMULATION_CHECKS := lint elab mutants test coverage

.PHONY: help check $(CHECKS) $(addprefix simulation-,$(BLOCKS))

# Runs target $(2) in every block whose list $(1)_<block> names it, and
# prints message $(3) for each block that has no such target
in_blocks = status=0; \
  $(foreach block,$(BLOCKS),\
    $(if $(filter $(2),$($(1)_$(block))),\
      $(MAKE) -C $(block) $(2) || status=1;,\
      echo "$(block): $(3)";)) \
  exit $$status

help:
	@echo "make check   every check of every block, as CI runs it"
	@echo "make TARGET  one target in every block that has it: $(CHECKS)"
	@echo "Blocks: $(BLOCKS). Each block's own Makefile lists its other targets."

check:
	@status=0; \
	$(MAKE) --no-print-directory -k -j$(words $(BLOCKS)) \
	  $(addprefix simulation-,$(BLOCKS)) || status=1; \
	$(MAKE) --no-print-directory formal || status=1; \
	exit $$status

# Every line of a block's run carries the block's name
$(addprefix simulation-,$(BLOCKS)): simulation-%:
	@set -o pipefail; status=0; \
	for target in $(SIMULATION_CHECKS); do \
	  if [[ " $(CHECKS_$*) " == *" $$target "* ]]; then \
	    MAKEFLAGS= $(MAKE) --no-print-directory -C $* $$target 2>&1 | sed -u "s/^/[$*] /" || \
	      { echo "[$*] $$target failed"; status=1; }; \
	  else \
	    echo "[$*] no $$target target yet (see the block's README.rst)"; \
	  fi; \
	done; \
	exit $$status

$(CHECKS):
	@$(call in_blocks,CHECKS,$@,no $@ target yet (see the block's README.rst))

# Release and long-run targets, outside CI, in every block that has them
OUTSIDE_CI     := synth pnr gate model regress formal-deep
OUTSIDE_CI_ebr := synth pnr gate regress formal-deep
OUTSIDE_CI_els := synth pnr gate model regress formal-deep
OUTSIDE_CI_efe := synth pnr gate regress

.PHONY: $(OUTSIDE_CI)

$(OUTSIDE_CI):
	@$(call in_blocks,OUTSIDE_CI,$@,no $@ target)
