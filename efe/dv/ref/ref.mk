# ==========================================================================
# ref.mk : reference models, DPI object and their self-checks
# ==========================================================================

# --------------------------------------------------------------------------
# Settings
# --------------------------------------------------------------------------
BUILD_DIR           ?= build
REF_BUILD_DIR       ?= $(BUILD_DIR)/ref
REF_DIR             ?= dv/ref
REF_CC              ?= gcc
RISCV_PREFIX        ?= riscv64-unknown-elf-
PYTHON              ?= python3
REF_CFLAGS          := -std=c99 -O2 -Wall -Wextra -I$(REF_DIR)

# svdpi.h comes with the simulator that links the object
SVDPI_INCLUDE       ?= $(shell verilator --getenv VERILATOR_ROOT 2>/dev/null)/include/vltstd

REF_ISS_SOURCES     := $(REF_DIR)/efe_iss.c
REF_DECODER_SOURCES := $(REF_DIR)/efe_ref_decoder.c
REF_HEADERS         := $(wildcard $(REF_DIR)/*.h)
REF_DPI_SOURCES     := $(REF_ISS_SOURCES) $(REF_DECODER_SOURCES)
REF_DPI_OBJECT      := $(REF_BUILD_DIR)/efe_ref_dpi.o
ISS_CHECK           := $(REF_BUILD_DIR)/iss_check
DECODER_CHECK       := $(REF_BUILD_DIR)/decoder_check

# --------------------------------------------------------------------------
# Targets
# --------------------------------------------------------------------------
.PHONY: ref-dpi iss-check iss-regress decoder-check ref-check

ref-dpi: $(REF_DPI_OBJECT)

$(REF_BUILD_DIR)/%.o: $(REF_DIR)/%.c $(REF_HEADERS)
	mkdir -p $(@D)
	$(REF_CC) $(REF_CFLAGS) -fPIC -I$(SVDPI_INCLUDE) -c $< -o $@

# One relocatable object holds every DPI function of the models
$(REF_DPI_OBJECT): $(REF_DPI_SOURCES:$(REF_DIR)/%.c=$(REF_BUILD_DIR)/%.o)
	ld -r -o $@ $^

$(ISS_CHECK): $(REF_DIR)/iss_check.c $(REF_ISS_SOURCES) $(REF_HEADERS)
	mkdir -p $(@D)
	$(REF_CC) $(REF_CFLAGS) -o $@ $(REF_DIR)/iss_check.c $(REF_ISS_SOURCES) -lm

# The decoder check links without a simulator, so svBitVecVal is defined there
$(DECODER_CHECK): $(REF_DIR)/decoder_check.c $(REF_DPI_SOURCES) $(REF_HEADERS)
	mkdir -p $(@D)
	$(REF_CC) $(REF_CFLAGS) -DEFE_REF_NO_SVDPI -o $@ $(REF_DIR)/decoder_check.c $(REF_DPI_SOURCES) -lm

# Every 16-bit encoding and 100,000 random 32-bit ones must get the same
# legality and registers from the decoder and the model, and each legal one
# the unit, op and modifiers that the disassembler's name for it implies
decoder-check: $(DECODER_CHECK)
	$(DECODER_CHECK) --dump $(REF_BUILD_DIR)/decoder_fields.txt
	$(PYTHON) $(REF_DIR)/decoder_names.py --objdump $(RISCV_PREFIX)objdump \
	    $(REF_BUILD_DIR)/decoder_fields.txt

ref-check: iss-check decoder-check

# Every program's committed trace and register writes on the model must equal
# the reference simulator's
iss-check: $(ISS_CHECK) programs
	$(ISS_CHECK) $(PROGRAMS:%=$(PROGRAMS_BUILD_DIR)/%)

# The same check over 100 random streams, outside CI
ISS_REGRESS_SEEDS   ?= $(shell seq 1 100)

iss-regress:
	$(MAKE) iss-check RANDOM_SEEDS="$(ISS_REGRESS_SEEDS)"
