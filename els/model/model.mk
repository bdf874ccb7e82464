# ==============================================================================
# model.mk : Murphi models of the memory-ordering rules
# ==============================================================================

# ------------------------------------------------------------------------------
# Settings
# ------------------------------------------------------------------------------
MODEL_DIR     ?= $(BUILD_DIR)/model
MODELS        ?= els_message els_pipeline els_pipeline_wait
MODEL_CC      ?= cc
MODEL_CFLAGS  ?= -O2 -mcx16
MODEL_TIMEOUT ?= 300

# One checker thread, so that the wall time is that of one core
RUMUR_FLAGS   ?= --threads 1

MODEL_CHECKERS := $(addprefix $(MODEL_DIR)/,$(MODELS))

# ------------------------------------------------------------------------------
# Targets
# ------------------------------------------------------------------------------
.PHONY: model model-tool

model-tool:
	@command -v rumur > /dev/null || { echo "model: rumur is not installed (apt package rumur)"; exit 1; }

$(MODEL_DIR)/%.c: model/%.m | model-tool
	mkdir -p $(MODEL_DIR)
	rumur $(RUMUR_FLAGS) --output $@ $<

$(MODEL_DIR)/%: $(MODEL_DIR)/%.c
	$(MODEL_CC) $(MODEL_CFLAGS) -o $@ $< -lpthread

# Keep the generated C between runs
.SECONDARY: $(addsuffix .c,$(MODEL_CHECKERS))

# A run passes only when the checker ends by itself, reports no error (a
# deadlock counts as one) and prints its state count.
model: $(MODEL_CHECKERS)
	@status=0; \
	for checker in $(MODEL_CHECKERS); do \
	  name=$$(basename $$checker); \
	  start=$$(date +%s); \
	  ( TIMEFORMAT=%U; time timeout $(MODEL_TIMEOUT) $$checker > $$checker.log 2>&1 ) 2> $$checker.cpu; \
	  code=$$?; \
	  seconds=$$(( $$(date +%s) - start )); \
	  states=$$(grep -oE '[0-9]+ states, [0-9]+ rules fired' $$checker.log); \
	  if [ $$code -eq 0 ] && grep -q 'No error found' $$checker.log && [ -n "$$states" ]; then \
	    echo "model: $$name passed, $$states, wall $$seconds s, cpu $$(cat $$checker.cpu) s"; \
	  else \
	    echo "model: $$name FAILED (exit $$code after $$seconds s), see $$checker.log"; \
	    grep -m 3 -E 'error|deadlock|Assertion|invariant' $$checker.log; \
	    status=1; \
	  fi; \
	done; \
	exit $$status
