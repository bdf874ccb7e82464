# ============================================================================
# els_formal.sby : store-side proofs on the formal build
# ============================================================================

# The proof front end takes a clocked assert property of one expression, so
# the checkers read here write an implication as !a || b and a next-cycle
# one with $past. Each property task keeps its own harness obligation and
# drops the checker assertions, which the checkers tasks prove on their own.
# Every task is bounded. The CI tasks stop short of a queue wraparound,
# which the environment task first reaches at step 14, so the _deep tasks
# repeat them at depth 16 outside CI. The end-to-end forward check needs
# step 8, the first in which a load can write back forwarded data, and
# takes longer than CI allows even there.

[tasks]
environment        cover
store_entries      bounded property on_entries
drain              bounded property on_drain
checkers           bounded on_checkers
forward_deep       bounded property on_forward
store_entries_deep bounded deep property on_entries
drain_deep         bounded deep property on_drain
checkers_deep      bounded deep on_checkers

[options]
timeout 600
cover:     mode cover
cover:     depth 16
bounded:   mode bmc
forward_deep: depth 9
forward_deep: timeout 3600
store_entries: depth 10
drain:     depth 11
checkers:  depth 9
deep:      depth 16
deep:      timeout 14400

[engines]
cover:     smtbmc yices
bounded:   abc bmc3

[script]
environment: read_slang -D FORMAL -D ELS_COVER_ENVIRONMENT -f rtl/formal.f checkers/els_store_queue_checker.sv checkers/els_store_pipe_checker.sv checkers/els_load_pipe_checker.sv els_formal_tb.sv --top els_formal_tb
on_forward:  read_slang -D FORMAL -D ELS_PROPERTY_FORWARD -f rtl/formal.f checkers/els_store_queue_checker.sv checkers/els_store_pipe_checker.sv checkers/els_load_pipe_checker.sv els_formal_tb.sv --top els_formal_tb
on_entries:  read_slang -D FORMAL -D ELS_PROPERTY_STORE_ENTRIES -f rtl/formal.f checkers/els_store_queue_checker.sv checkers/els_store_pipe_checker.sv checkers/els_load_pipe_checker.sv els_formal_tb.sv --top els_formal_tb
on_drain:    read_slang -D FORMAL -D ELS_PROPERTY_DRAIN -f rtl/formal.f checkers/els_store_queue_checker.sv checkers/els_store_pipe_checker.sv checkers/els_load_pipe_checker.sv els_formal_tb.sv --top els_formal_tb
on_checkers: read_slang -D FORMAL -f rtl/formal.f checkers/els_store_queue_checker.sv checkers/els_store_pipe_checker.sv checkers/els_load_pipe_checker.sv els_formal_tb.sv --top els_formal_tb
prep -top els_formal_tb
property:  chformal -assert -remove els_*_checker
cover:     chformal -assert -remove
memory_map
opt -fast

[files]
../rtl
../dv/checkers
els_formal_tb.sv
