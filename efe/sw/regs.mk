# ==============================================================================
# regs.mk : register header regeneration and offset check
# ==============================================================================

BUILD_DIR ?= build
PYTHON    ?= python3
REGS_CC   ?= gcc

REGS_HEADER := sw/include/efe_regs.h
REGS_DIR     = $(BUILD_DIR)/sw

.PHONY: regs-check

# A fresh header must equal the committed one, and the header must agree
# with the generator's map both when compiled and when run.
regs-check:
	mkdir -p $(REGS_DIR)
	$(PYTHON) sw/gen_regs.py --output $(REGS_DIR)/efe_regs.h \
	  --table $(REGS_DIR)/efe_regs_table.inc
	@diff -u $(REGS_HEADER) $(REGS_DIR)/efe_regs.h || \
	  { echo "$(REGS_HEADER) is stale, regenerate it with sw/gen_regs.py"; exit 1; }
	$(REGS_CC) -std=c11 -O1 -Wall -Wextra -Werror -Isw/include -I$(REGS_DIR) \
	  sw/test/regs_check.c -o $(REGS_DIR)/regs_check
	$(REGS_DIR)/regs_check
