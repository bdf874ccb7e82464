# ============================================================================
# els_formal.sby : store-side proofs on the formal build
# ============================================================================

# The proof front end takes a clocked assert property of one expression, so
# the checkers read here write an implication as !a || b and a next-cycle
# one with $past. Each property task keeps its own harness obligation and
# drops the checker assertions, which the checkers task proves on its own.
# Every task is bounded at the depth given below.

[tasks]
environment   cover
forward       bounded property
store_entries bounded property
drain         bounded property
checkers      bounded

[options]
cover:    mode cover
cover:    depth 14
bounded:  mode bmc
forward:  depth 8
store_entries: depth 10
drain:    depth 10
checkers: depth 8
timeout 600

[engines]
cover:   smtbmc yices
bounded: abc bmc3

[script]
environment:   read_slang -D FORMAL -D ELS_COVER_ENVIRONMENT -f rtl/formal.f checkers/els_store_queue_checker.sv checkers/els_store_pipe_checker.sv checkers/els_load_pipe_checker.sv els_formal_tb.sv --top els_formal_tb
forward:       read_slang -D FORMAL -D ELS_PROPERTY_FORWARD -f rtl/formal.f checkers/els_store_queue_checker.sv checkers/els_store_pipe_checker.sv checkers/els_load_pipe_checker.sv els_formal_tb.sv --top els_formal_tb
store_entries: read_slang -D FORMAL -D ELS_PROPERTY_STORE_ENTRIES -f rtl/formal.f checkers/els_store_queue_checker.sv checkers/els_store_pipe_checker.sv checkers/els_load_pipe_checker.sv els_formal_tb.sv --top els_formal_tb
drain:         read_slang -D FORMAL -D ELS_PROPERTY_DRAIN -f rtl/formal.f checkers/els_store_queue_checker.sv checkers/els_store_pipe_checker.sv checkers/els_load_pipe_checker.sv els_formal_tb.sv --top els_formal_tb
checkers:      read_slang -D FORMAL -f rtl/formal.f checkers/els_store_queue_checker.sv checkers/els_store_pipe_checker.sv checkers/els_load_pipe_checker.sv els_formal_tb.sv --top els_formal_tb
prep -top els_formal_tb
property:      chformal -assert -remove els_*_checker
cover:         chformal -assert -remove
memory_map
opt -fast

[files]
../rtl
../dv/checkers
els_formal_tb.sv
