# ==============================================================================
# flow.mk : simulator and synthesis commands
# ==============================================================================

# ------------------------------------------------------------------------------
# Simulator
# ------------------------------------------------------------------------------
# Compiling and running are one command, so the first line of each build runs
# alone and fills the compile cache for the others. The check step only finds
# build errors, because it keeps nothing.
SIM_NAME    := poppy
SIM_CHECK   := poppy sim {sources} $(ISS_SOURCES) --top {top} --lint-only
SIM_RUN     := poppy sim {sources} $(ISS_SOURCES) --top {top} --cache {dir} \
               --threads 1 --build-threads 2 --seed {seed} \
               --two-state=random:{seed} --two-state-module {dut} {plusargs}

# ------------------------------------------------------------------------------
# Synthesis lint
# ------------------------------------------------------------------------------
# The design holds no clock gate, so no gate module is named. Macro models are
# read as trusted files and their cells stay black boxes.
SYNTH_LINT  := gatesyn lint --rules chip --no-latches

synth_lint_macros = $(foreach file,$(1),--ours $(file)) \
                    $(foreach cell,$(2),--blackbox $(cell))
