# ============================================================================
# ebr_formal.sby : branch-stream proofs on the formal build
# ============================================================================

# Proofs of order, squash, reuse and restore are bounded. Reset takes steps
# 0 to 2, so a depth of 8 steps leaves 5 cycles of traffic, enough for a
# group, its result, the kill and a restore from a checkpoint. A depth of 11
# or 12 adds a second mispredict during the walk. The progress bound needs an
# unbounded engine.

[tasks]
oldest   bounded deep
squash   bounded shallow
reuse    bounded deep
restore  bounded short
progress unbounded

[options]
bounded:   mode bmc
short:     depth 8
shallow:   depth 11
deep:      depth 12
unbounded: mode prove
timeout 900

[engines]
bounded:   abc bmc3
unbounded: abc pdr

[script]
oldest:   read_slang -D FORMAL -D EBR_PROPERTY_OLDEST   -f rtl/formal.f ebr_formal_tb.sv --top ebr_formal_tb
squash:   read_slang -D FORMAL -D EBR_PROPERTY_SQUASH   -f rtl/formal.f ebr_formal_tb.sv --top ebr_formal_tb
reuse:    read_slang -D FORMAL -D EBR_PROPERTY_REUSE    -f rtl/formal.f ebr_formal_tb.sv --top ebr_formal_tb
restore:  read_slang -D FORMAL -D EBR_PROPERTY_RESTORE  -f rtl/formal.f ebr_formal_tb.sv --top ebr_formal_tb
progress: read_slang -D FORMAL -D EBR_PROPERTY_PROGRESS -D EBR_FORMAL_FAIR -f rtl/formal.f ebr_formal_tb.sv --top ebr_formal_tb
prep -top ebr_formal_tb

[files]
../rtl
ebr_formal_tb.sv
