# ============================================================================
# els_load.sby : load-side proofs on the formal build
# ============================================================================

# Each task keeps the assertions or covers of one group of the bound
# checkers and removes every other one, while the harness assumptions stay.
# The load-queue bookkeeping of lq_prove is proved unbounded by property
# directed reachability. The entry, dispatch and commit tasks are bounded at
# 10 steps, and the wrap task reaches a load queue that went round once and
# is full again at step 9. The wake bound is checked to 14 steps in CI, which
# does not reach a wait of the full bound. The deep tasks try to prove it
# unbounded and to reach a load that enters L1 exactly at the bound.

[tasks]
lq_prove         prove check
lq_entries       bounded check
dispatch         bounded check
commit           bounded check
wake             wake_bounded check
wrap             witness reach
wake_deep        prove check deep
wake_exact_deep  witness_deep reach deep

[options]
prove:        mode prove
bounded:      mode bmc
bounded:      depth 10
wake_bounded: mode bmc
wake_bounded: depth 14
witness:      mode cover
witness:      depth 12
witness_deep: mode cover
witness_deep: depth 24
~deep:        timeout 600
deep:         timeout 3600

[engines]
prove:        abc pdr
~prove:       smtbmc yices

[script]
read_slang -D FORMAL -f rtl/formal.f els_dispatch_checker.sv els_load_queue_checker.sv els_order_checker.sv els_top_checker.sv els_formal_tb.sv --top els_formal_tb
prep -top els_formal_tb
flatten

# Assertions kept per task
lq_prove:   select -set keep els_formal_tb/*u_load_queue.u_checker.a_accepted_kept els_formal_tb/*u_load_queue.u_checker.a_allocate_every_slot els_formal_tb/*u_load_queue.u_checker.a_commit_head els_formal_tb/*u_load_queue.u_checker.a_entry_allocated els_formal_tb/*u_load_queue.u_checker.a_entry_kept els_formal_tb/*u_load_queue.u_checker.a_fence_live els_formal_tb/*u_load_queue.u_checker.a_fence_onehot els_formal_tb/*u_load_queue.u_checker.a_head_step els_formal_tb/*u_load_queue.u_checker.a_irrevocable_kept els_formal_tb/*u_load_queue.u_checker.a_limit_live els_formal_tb/*u_load_queue.u_checker.a_restore_after_squash els_formal_tb/*u_load_queue.u_checker.a_restore_range els_formal_tb/*u_load_queue.u_checker.a_sequencer_onehot els_formal_tb/*u_load_queue.u_checker.a_slot_reserved els_formal_tb/*u_load_queue.u_checker.a_squash_exact els_formal_tb/*u_load_queue.u_checker.a_taken_once els_formal_tb/*u_load_queue.u_checker.a_taken_result
lq_entries: select -set keep els_formal_tb/*u_load_queue.u_checker.a_allocate_free_entry els_formal_tb/*u_load_queue.u_checker.a_commit_live els_formal_tb/*u_load_queue.u_checker.a_commit_performed els_formal_tb/*u_load_queue.u_checker.a_valid_after_head els_formal_tb/*u_load_queue.u_checker.a_valid_contiguous els_formal_tb/*u_load_queue.u_checker.a_head_range els_formal_tb/*u_load_queue.u_checker.a_parked_unperformed els_formal_tb/*u_load_queue.u_checker.a_replay_parked els_formal_tb/*u_top_checker.a_load_*
dispatch:   select -set keep els_formal_tb/*u_dispatch.u_checker.a_* els_formal_tb/*u_top_checker.a_store_*
commit:     select -set keep els_formal_tb/*u_top_checker.a_commit_* els_formal_tb/*a_unbound_replayed els_formal_tb/*u_load_queue.u_checker.a_commit_unchecked els_formal_tb/*a_commit_unviolated els_formal_tb/*u_order.u_checker.a_*
wake:       select -set keep els_formal_tb/*a_wake_bound
wake_deep:  select -set keep els_formal_tb/*a_wake_bound
wrap:       select -set keep els_formal_tb/*c_load_wrap
wake_exact_deep: select -set keep els_formal_tb/*c_wake_bound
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
