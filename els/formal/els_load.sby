# ============================================================================
# els_load.sby : load-side proofs on the formal build
# ============================================================================

# Each task keeps the assertions or covers of one group of the bound
# checkers and removes every other one, while the harness assumptions stay.
# The environment here is the wider one: AMO, LR, SC and I/O accesses with
# non-speculative answers, store translation misses and I/O, register
# writes and reads, and a free immediate on a 64-bit base. The load-queue
# bookkeeping of lq_prove is proved unbounded by property directed
# reachability, and every other check is bounded.

# Each bounded depth holds the witness of its check and the load queue's
# first wraparound at step 9 (wrap). Outside CI, wake_tight_deep asserts
# that no wait reaches the full wake bound, so that a failure is a witness
# of the bound, and environment_load_deep covers what the environment
# reaches.

[tasks]
environment_load_deep environment_reach reach deep
lq_prove         prove check plain
lq_entries       bounded check plain
dispatch         bounded check plain
commit           commit_bounded check plain
commit_witness   commit_reach reach plain
wake             wake_bounded check plain
wake_invariants  bounded check plain
wake_witness     wake_reach reach plain
wrap             witness reach plain
wake_tight_deep  wake_bounded check deep

[options]
environment_reach: mode cover
environment_reach: depth 16
prove:          mode prove
bounded:        mode bmc
bounded:        depth 10
commit_bounded: mode bmc
commit_bounded: depth 12
commit_reach:   mode cover
commit_reach:   depth 12
wake_bounded:   mode bmc
wake_bounded:   depth 18
wake_reach:     mode cover
wake_reach:     depth 16
witness:        mode cover
witness:        depth 12
wake_tight_deep: depth 17
~deep:          timeout 600
deep:           timeout 3600

[engines]
prove:          abc pdr
bounded:        abc bmc3
commit_bounded: abc bmc3
wake_bounded:   abc bmc3
reach:          smtbmc yices

[script]
plain: read_slang -D FORMAL -D ELS_STORE_MISS -D ELS_ATOMICS -D ELS_REGISTERS -D ELS_IMMEDIATE -f rtl/formal.f els_dispatch_checker.sv els_load_queue_checker.sv els_order_checker.sv els_top_checker.sv els_formal_tb.sv --top els_formal_tb
environment_load_deep: read_slang -D FORMAL -D ELS_STORE_MISS -D ELS_ATOMICS -D ELS_REGISTERS -D ELS_IMMEDIATE -D ELS_COVER_ENVIRONMENT -f rtl/formal.f els_dispatch_checker.sv els_load_queue_checker.sv els_order_checker.sv els_top_checker.sv els_formal_tb.sv --top els_formal_tb
wake_tight_deep: read_slang -D FORMAL -D ELS_STORE_MISS -D ELS_ATOMICS -D ELS_REGISTERS -D ELS_IMMEDIATE -D ELS_WAKE_TIGHT -f rtl/formal.f els_dispatch_checker.sv els_load_queue_checker.sv els_order_checker.sv els_top_checker.sv els_formal_tb.sv --top els_formal_tb
prep -top els_formal_tb
flatten

# Assertions kept per task
lq_prove:   select -set keep els_formal_tb/*u_load_queue.u_checker.a_accepted_kept els_formal_tb/*u_load_queue.u_checker.a_allocate_every_slot els_formal_tb/*u_load_queue.u_checker.a_commit_head els_formal_tb/*u_load_queue.u_checker.a_entry_allocated els_formal_tb/*u_load_queue.u_checker.a_entry_kept els_formal_tb/*u_load_queue.u_checker.a_fence_live els_formal_tb/*u_load_queue.u_checker.a_fence_onehot els_formal_tb/*u_load_queue.u_checker.a_head_step els_formal_tb/*u_load_queue.u_checker.a_irrevocable_kept els_formal_tb/*u_load_queue.u_checker.a_limit_live els_formal_tb/*u_load_queue.u_checker.a_restore_after_squash els_formal_tb/*u_load_queue.u_checker.a_restore_range els_formal_tb/*u_load_queue.u_checker.a_sequencer_onehot els_formal_tb/*u_load_queue.u_checker.a_slot_reserved els_formal_tb/*u_load_queue.u_checker.a_squash_exact els_formal_tb/*u_load_queue.u_checker.a_taken_once els_formal_tb/*u_load_queue.u_checker.a_taken_result
lq_entries: select -set keep els_formal_tb/*u_load_queue.u_checker.a_allocate_free_entry els_formal_tb/*u_load_queue.u_checker.a_commit_live els_formal_tb/*u_load_queue.u_checker.a_commit_performed els_formal_tb/*u_load_queue.u_checker.a_valid_after_head els_formal_tb/*u_load_queue.u_checker.a_valid_contiguous els_formal_tb/*u_load_queue.u_checker.a_head_range els_formal_tb/*u_load_queue.u_checker.a_parked_unperformed els_formal_tb/*u_load_queue.u_checker.a_replay_parked els_formal_tb/*u_top_checker.a_load_*
dispatch:   select -set keep els_formal_tb/*u_dispatch.u_checker.a_* els_formal_tb/*u_top_checker.a_store_*
commit:     select -set keep els_formal_tb/*u_top_checker.a_commit_* els_formal_tb/*a_unbound_replayed els_formal_tb/*u_load_queue.u_checker.a_commit_unchecked els_formal_tb/*a_commit_unviolated els_formal_tb/*u_order.u_checker.a_*
wake:       select -set keep els_formal_tb/*a_wake_bound
wake_invariants: select -set keep els_formal_tb/*a_wake_ready els_formal_tb/*a_retry_age
wake_tight_deep: select -set keep els_formal_tb/t:$check els_formal_tb/*_checker.* %d
wrap:       select -set keep els_formal_tb/*c_load_wrap
commit_witness: select -set keep els_formal_tb/*u_top_checker.c_unbound els_formal_tb/*u_top_checker.c_unbound_replayed els_formal_tb/*u_top_checker.c_replayed_held
wake_witness: select -set keep els_formal_tb/*g_wake?3?.c_wake_replays
environment_load_deep: select -set keep els_formal_tb/t:$check els_formal_tb/*_checker.* %d
check: chformal -assert -remove els_formal_tb/t:$check @keep %d
check: chformal -cover -remove els_formal_tb/t:$check
reach: chformal -assert -remove els_formal_tb/t:$check
reach: chformal -cover -remove els_formal_tb/t:$check @keep %d

memory_map
opt -fast
opt_clean

[files]
../rtl
els_formal_tb.sv
../dv/checkers/els_dispatch_checker.sv
../dv/checkers/els_load_queue_checker.sv
../dv/checkers/els_order_checker.sv
../dv/checkers/els_top_checker.sv
