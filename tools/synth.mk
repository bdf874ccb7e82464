# ==============================================================================
# synth.mk : synthesis and timing of each build
# ==============================================================================

# ------------------------------------------------------------------------------
# Settings
# ------------------------------------------------------------------------------
SYNTH_TOP       ?= ebr_top
SYNTH_BUILD     ?= large
SYNTH_SDC       ?= syn/ebr_top.sdc
SYNTH_DIR       ?= $(BUILD_DIR)/synth$(if $(filter-out large,$(SYNTH_BUILD)),/$(SYNTH_BUILD))/$(SYNTH_TOP)
SYNTH_SCRIPT    := $(TOOLS_DIR)/synth.tcl
SYNTH_COMMAND   := gatesyn $(SYNTH_SCRIPT)
SYNTH_THREADS   ?= 8
SYNTH_UNIT_PATHS ?= $(SYNTH_UNIT_PATHS_$(SYNTH_TOP))
SYNTH_MACROS    ?= $(PNR_MACROS)

# The small build keeps its tables in flops. The largest, the indirect-target
# table of 256 x 64 bits, is over gatesyn's default memory limit of 4,096 bits.
SYNTH_MEMORY_LIMIT_small := 16384
SYNTH_MEMORY_LIMIT       ?= $(SYNTH_MEMORY_LIMIT_$(SYNTH_BUILD))

# Every section that the script must leave behind
SYNTH_UNITS_ebr_top    := ebr_boq ebr_checkpoint_store ebr_walker ebr_rename_log \
                          ebr_resolve ebr_frontend_repair ebr_event_collector \
                          ebr_early_recovery ebr_csr
SYNTH_UNITS_ebr_walker := ebr_walker ebr_rename_log
SYNTH_UNITS            := $(or $(SYNTH_UNITS_$(SYNTH_TOP)),$(SYNTH_TOP))
SYNTH_REPORTS          := results cells area summary timing_$(SYNTH_TOP) \
                          $(addprefix timing_,$(SYNTH_UNITS))

# ------------------------------------------------------------------------------
# Targets
# ------------------------------------------------------------------------------
.PHONY: synth

# The tool's exit code is kept through the pipe, and a missing or empty report
# fails the target even when the tool ended well.
synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	rm -rf $(SYNTH_DIR)
	mkdir -p $(SYNTH_DIR)
	set -o pipefail; \
	SYNTH_MEMORY_LIMIT=$(SYNTH_MEMORY_LIMIT) \
	SYNTH_THREADS=$(SYNTH_THREADS) SYNTH_UNIT_PATHS='$(SYNTH_UNIT_PATHS)' \
	SYNTH_MACROS='$(SYNTH_MACROS)' \
	$(SYNTH_COMMAND) $(SYNTH_TOP) rtl/$(SYNTH_BUILD).f $(SYNTH_SDC) $(SYNTH_DIR) \
	  2>&1 | tee $(SYNTH_DIR)/synth.log
	@for report in $(SYNTH_REPORTS); do \
	  test -s $(SYNTH_DIR)/$$report.rpt || \
	    { echo "synth: report $$report.rpt is missing"; exit 1; }; \
	done
	@grep -h 'FLOW-040' $(SYNTH_DIR)/synth.log || \
	  { echo "synth: the layout estimate is missing from the log"; exit 1; }
	@cat $(SYNTH_DIR)/summary.rpt
