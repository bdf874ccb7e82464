# ============================================================================
# els_formal.sby : store-side proofs on the formal build
# ============================================================================

# The proof front end takes a clocked assert property of one expression, so
# the checkers read here write an implication as !a || b and a next-cycle
# one with $past. Each property task keeps its own harness obligation and
# drops the checker assertions, which the checkers tasks prove on their own.
# Each inv_ task proves one store-side invariant in one step of induction
# from all of them held in the cycle before, so together they are
# inductive. The store_entries, drain_progress and drain tasks take the
# same step for their obligations, which makes them unbounded. The four
# invariants of the store payload, the pipe stages, their reports and the
# replay flops each take minutes, so they run outside CI as _deep tasks.
# The bounded tasks assume the invariants, which prunes no reachable state
# and speeds the search. A store-queue wraparound first comes at step 14,
# past the CI depth of checkers, so checkers_deep repeats it at depth 15
# outside CI.

[tasks]
environment        cover
inv_reset          unbounded
inv_pointers       unbounded
inv_live           unbounded
inv_entries        unbounded
inv_commit         unbounded
inv_rob            unbounded
inv_restore        unbounded
inv_drain          unbounded
inv_sequencer      unbounded
inv_payload_deep   unbounded long
inv_stages_deep    unbounded long
inv_reports_deep   unbounded long
inv_replay_deep    unbounded long
inv_drain_register unbounded
store_entries      unbounded
drain_progress     unbounded
drain              unbounded property
checkers           bounded on_checkers
forward_deep       bounded property on_forward
checkers_deep      bounded deep on_checkers

[options]
timeout 600
cover:     mode cover
cover:     depth 16
unbounded: mode prove
unbounded: depth 1
bounded:   mode bmc
checkers:  depth 13
forward_deep: depth 9
forward_deep: timeout 3600
deep:      depth 15
deep:      timeout 86400
long:      timeout 3600

[engines]
cover:     smtbmc yices
unbounded: smtbmc yices
bounded:   abc bmc3

[script]
environment:    read_slang -D FORMAL -D ELS_STORE_MISS -D ELS_REGISTERS -D ELS_IMMEDIATE -D ELS_COVER_ENVIRONMENT -f rtl/formal.f checkers/els_store_queue_checker.sv checkers/els_store_pipe_checker.sv checkers/els_load_pipe_checker.sv els_formal_tb.sv --top els_formal_tb
inv_reset:      read_slang -D FORMAL -D ELS_STORE_MISS -D ELS_REGISTERS -D ELS_IMMEDIATE -D ELS_STORE_INVARIANTS -D ELS_STORE_INVARIANT_SELECT=0 -f rtl/formal.f els_formal_tb.sv --top els_formal_tb
inv_pointers:   read_slang -D FORMAL -D ELS_STORE_MISS -D ELS_REGISTERS -D ELS_IMMEDIATE -D ELS_STORE_INVARIANTS -D ELS_STORE_INVARIANT_SELECT=1 -f rtl/formal.f els_formal_tb.sv --top els_formal_tb
inv_live:       read_slang -D FORMAL -D ELS_STORE_MISS -D ELS_REGISTERS -D ELS_IMMEDIATE -D ELS_STORE_INVARIANTS -D ELS_STORE_INVARIANT_SELECT=2 -f rtl/formal.f els_formal_tb.sv --top els_formal_tb
inv_entries:    read_slang -D FORMAL -D ELS_STORE_MISS -D ELS_REGISTERS -D ELS_IMMEDIATE -D ELS_STORE_INVARIANTS -D ELS_STORE_INVARIANT_SELECT=3 -f rtl/formal.f els_formal_tb.sv --top els_formal_tb
inv_commit:     read_slang -D FORMAL -D ELS_STORE_MISS -D ELS_REGISTERS -D ELS_IMMEDIATE -D ELS_STORE_INVARIANTS -D ELS_STORE_INVARIANT_SELECT=4 -f rtl/formal.f els_formal_tb.sv --top els_formal_tb
inv_rob:        read_slang -D FORMAL -D ELS_STORE_MISS -D ELS_REGISTERS -D ELS_IMMEDIATE -D ELS_STORE_INVARIANTS -D ELS_STORE_INVARIANT_SELECT=5 -f rtl/formal.f els_formal_tb.sv --top els_formal_tb
inv_restore:    read_slang -D FORMAL -D ELS_STORE_MISS -D ELS_REGISTERS -D ELS_IMMEDIATE -D ELS_STORE_INVARIANTS -D ELS_STORE_INVARIANT_SELECT=6 -f rtl/formal.f els_formal_tb.sv --top els_formal_tb
inv_drain:      read_slang -D FORMAL -D ELS_STORE_MISS -D ELS_REGISTERS -D ELS_IMMEDIATE -D ELS_STORE_INVARIANTS -D ELS_STORE_INVARIANT_SELECT=7 -f rtl/formal.f els_formal_tb.sv --top els_formal_tb
inv_sequencer:  read_slang -D FORMAL -D ELS_STORE_MISS -D ELS_REGISTERS -D ELS_IMMEDIATE -D ELS_STORE_INVARIANTS -D ELS_STORE_INVARIANT_SELECT=8 -f rtl/formal.f els_formal_tb.sv --top els_formal_tb
inv_payload_deep:    read_slang -D FORMAL -D ELS_STORE_MISS -D ELS_REGISTERS -D ELS_IMMEDIATE -D ELS_STORE_INVARIANTS -D ELS_STORE_INVARIANT_SELECT=9 -f rtl/formal.f els_formal_tb.sv --top els_formal_tb
inv_stages_deep:     read_slang -D FORMAL -D ELS_STORE_MISS -D ELS_REGISTERS -D ELS_IMMEDIATE -D ELS_STORE_INVARIANTS -D ELS_STORE_INVARIANT_SELECT=10 -f rtl/formal.f els_formal_tb.sv --top els_formal_tb
inv_reports_deep:    read_slang -D FORMAL -D ELS_STORE_MISS -D ELS_REGISTERS -D ELS_IMMEDIATE -D ELS_STORE_INVARIANTS -D ELS_STORE_INVARIANT_SELECT=11 -f rtl/formal.f els_formal_tb.sv --top els_formal_tb
inv_replay_deep:     read_slang -D FORMAL -D ELS_STORE_MISS -D ELS_REGISTERS -D ELS_IMMEDIATE -D ELS_STORE_INVARIANTS -D ELS_STORE_INVARIANT_SELECT=12 -f rtl/formal.f els_formal_tb.sv --top els_formal_tb
inv_drain_register: read_slang -D FORMAL -D ELS_STORE_MISS -D ELS_REGISTERS -D ELS_IMMEDIATE -D ELS_STORE_INVARIANTS -D ELS_STORE_INVARIANT_SELECT=13 -f rtl/formal.f els_formal_tb.sv --top els_formal_tb
store_entries:  read_slang -D FORMAL -D ELS_STORE_MISS -D ELS_REGISTERS -D ELS_IMMEDIATE -D ELS_STORE_INVARIANTS -D ELS_PROPERTY_STORE_ENTRIES -f rtl/formal.f els_formal_tb.sv --top els_formal_tb
drain_progress: read_slang -D FORMAL -D ELS_STORE_MISS -D ELS_REGISTERS -D ELS_IMMEDIATE -D ELS_STORE_INVARIANTS -D ELS_PROPERTY_DRAIN_PROGRESS -f rtl/formal.f els_formal_tb.sv --top els_formal_tb
drain:          read_slang -D FORMAL -D ELS_STORE_MISS -D ELS_REGISTERS -D ELS_IMMEDIATE -D ELS_STORE_INVARIANTS -D ELS_PROPERTY_DRAIN -f rtl/formal.f els_formal_tb.sv --top els_formal_tb
on_forward:     read_slang -D FORMAL -D ELS_STORE_MISS -D ELS_IMMEDIATE -D ELS_STORE_INVARIANTS -D ELS_PROPERTY_FORWARD -f rtl/formal.f checkers/els_store_queue_checker.sv checkers/els_store_pipe_checker.sv checkers/els_load_pipe_checker.sv els_formal_tb.sv --top els_formal_tb
on_checkers:    read_slang -D FORMAL -D ELS_STORE_MISS -D ELS_REGISTERS -D ELS_IMMEDIATE -D ELS_STORE_INVARIANTS -f rtl/formal.f checkers/els_store_queue_checker.sv checkers/els_store_pipe_checker.sv checkers/els_load_pipe_checker.sv els_formal_tb.sv --top els_formal_tb
prep -top els_formal_tb
# The checkers are flattened into the harness by the reader
property:  chformal -assert -remove els_formal_tb/*_checker.*
cover:     chformal -assert -remove
memory_map
opt -fast

[files]
../rtl
../dv/checkers
els_formal_tb.sv
