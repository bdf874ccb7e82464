# ==============================================================================
# regs.mk : register header regeneration check
# ==============================================================================

BUILD_DIR ?= build
PYTHON    ?= python3
REGS_CC   ?= gcc

REGS_HEADER := sw/include/ebr_regs.h
REGS_DIR     = $(BUILD_DIR)/sw

.PHONY: regs-check

# The committed header must equal a fresh one from the script's table
regs-check:
	mkdir -p $(REGS_DIR)
	$(PYTHON) sw/gen_regs.py --output $(REGS_DIR)/ebr_regs.h
	@diff -u $(REGS_HEADER) $(REGS_DIR)/ebr_regs.h || \
	  { echo "$(REGS_HEADER) is stale, regenerate it with sw/gen_regs.py"; exit 1; }
	$(REGS_CC) -std=c11 -Wall -Wextra -Werror -Isw/include -c sw/test/regs_check.c \
	  -o $(REGS_DIR)/regs_check.o
