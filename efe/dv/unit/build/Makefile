# ==============================================================================
# Makefile : build-path bring-up tests on Verilator
# ==============================================================================

BUILD      ?= large
BUILD_DIR  ?= build/build-path
SEED       ?= 1
JOBS       ?= 2
OUT        := $(BUILD_DIR)/$(BUILD)

SOURCES := rtl/config/$(BUILD)/efe_config_pkg.sv rtl/pkg/efe_pkg.sv rtl/fetch/efe_fetch_pkg.sv \
           rtl/fetch/efe_fetch_align.sv rtl/fetch/efe_fetch.sv rtl/decode/efe_rvc_expand.sv \
           rtl/decode/efe_decode_slot.sv rtl/decode/efe_decode.sv
REFERENCE := $(abspath dv/ref/efe_ref_decoder.c)
VERILATOR := verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Idv/ref \
             -CFLAGS -I$(abspath dv/ref) -j $(JOBS)

.PHONY: build-path-decode build-path-fetch

# Every compressed encoding and random 32-bit ones against the reference decoder
build-path-decode:
	$(VERILATOR) --top-module efe_decode_compare_tb -Mdir $(OUT)/decode $(SOURCES) \
	  dv/unit/build/efe_decode_compare_tb.sv $(REFERENCE)
	$(OUT)/decode/Vefe_decode_compare_tb

# Fetch and decode with a model of the FTQ and the memory side
build-path-fetch:
	$(VERILATOR) --top-module efe_build_path_tb -Mdir $(OUT)/fetch $(SOURCES) \
	  dv/checkers/efe_fetch_checker.sv dv/checkers/efe_decode_checker.sv \
	  dv/unit/build/efe_build_path_tb.sv $(REFERENCE)
	$(OUT)/fetch/Vefe_build_path_tb +seed=$(SEED)
