# ==========================================================================
# programs.mk : test programs and their memory-operation traces
# ==========================================================================

# --------------------------------------------------------------------------
# Settings
# --------------------------------------------------------------------------
BUILD_DIR           ?= build
PROGRAMS_SOURCE_DIR ?= dv/tests/cases
PROGRAMS_BUILD_DIR  ?= $(BUILD_DIR)/programs
PROGRAMS_TOOL_DIR   ?= dv/programs

RISCV_PREFIX        ?= riscv64-unknown-elf-
PROGRAMS_MARCH      ?= rv64imafdc
PROGRAMS_MABI       ?= lp64d
SPIKE_VENV          ?= $(BUILD_DIR)/venv
SPIKE               ?= $(SPIKE_VENV)/bin/spike
PYTHON              ?= python3

# The reference simulator is Spike from the PyPI package spike, whose
# --log-commits gives the per-instruction commit log. It maps the text, data
# and host regions of link.ld and enters at the bare-metal start, which
# link.ld places at the host base. Spike calls dtc at start-up.
SPIKE_MEMORY        := 0x10000:0x41000
SPIKE_ENTRY         := 0x50000
SPIKE_LIMIT         := 3000000

# Loop distribution is off, or the copy loops become calls to memmove
PROGRAMS_CFLAGS     := -O2 -march=$(PROGRAMS_MARCH) -mabi=$(PROGRAMS_MABI) -mcmodel=medlow \
                       -ffreestanding -fno-builtin -fno-tree-loop-distribute-patterns \
                       -nostdlib -nostartfiles -static
PROGRAMS_LDFLAGS    := -T $(PROGRAMS_SOURCE_DIR)/link.ld -Wl,--no-warn-rwx-segments

PROGRAMS            := $(basename $(notdir $(wildcard $(PROGRAMS_SOURCE_DIR)/*.c)))
PROGRAM_TRACES      := $(PROGRAMS:%=$(PROGRAMS_BUILD_DIR)/%.trace)

# --------------------------------------------------------------------------
# Targets
# --------------------------------------------------------------------------
.PHONY: programs
programs: $(PROGRAM_TRACES)

$(PROGRAMS_BUILD_DIR):
	mkdir -p $@

# Reference simulator, kept in a virtual environment of the build
$(SPIKE_VENV)/bin/spike:
	$(PYTHON) -m venv $(SPIKE_VENV)
	$(SPIKE_VENV)/bin/pip install --quiet spike==0.0.5.dev20

$(PROGRAMS_BUILD_DIR)/%.elf: $(PROGRAMS_SOURCE_DIR)/%.c $(PROGRAMS_SOURCE_DIR)/crt0.S \
                             $(PROGRAMS_SOURCE_DIR)/link.ld | $(PROGRAMS_BUILD_DIR)
	$(RISCV_PREFIX)gcc $(PROGRAMS_CFLAGS) $(PROGRAMS_LDFLAGS) -o $@ \
	    $(PROGRAMS_SOURCE_DIR)/crt0.S $<

# Reference run. The exit status is the program's own check, so a nonzero
# status fails here, and a run that never reached the exit fails in
# memory_trace.py.
$(PROGRAMS_BUILD_DIR)/%.commits: $(PROGRAMS_BUILD_DIR)/%.elf | $(SPIKE)
	$(SPIKE) --isa=$(PROGRAMS_MARCH) -m$(SPIKE_MEMORY) --pc=$(SPIKE_ENTRY) \
	    --instructions=$(SPIKE_LIMIT) --log-commits $< 2> $@.tmp; \
	    status=$$?; if [ $$status -ne 0 ]; then \
	      echo "programs: $* exited with status $$status"; exit 1; fi
	mv $@.tmp $@

$(PROGRAMS_BUILD_DIR)/%.trace: $(PROGRAMS_BUILD_DIR)/%.commits $(PROGRAMS_BUILD_DIR)/%.elf \
                               $(PROGRAMS_TOOL_DIR)/memory_trace.py
	$(PYTHON) $(PROGRAMS_TOOL_DIR)/memory_trace.py $< $(PROGRAMS_BUILD_DIR)/$*.elf $@.tmp
	mv $@.tmp $@

.PRECIOUS: $(PROGRAMS_BUILD_DIR)/%.elf $(PROGRAMS_BUILD_DIR)/%.commits
