# ============================================================================
# ebr_formal.sby : branch-stream proofs on the formal build
# ============================================================================

# The lemma task proves that the early candidate stays idle and that the
# walker blocks rename only while the queue tail sits right after the last
# kill. The other tasks assume both, and the invariant, order, squash and
# reuse tasks cut the two nets free. Each inv_ task proves one invariant in
# one step of induction from all of them held in the cycle before, so
# together they are inductive. Restore and progress are bounded at 9 steps,
# which reach no tag wraparound. The wraps task finds two tag wraparounds
# with a walk in progress first at step 16. The life_bound task proves the
# tag-life bound on the environment and shadow model alone, with the
# block's rename status cut free, and the life task carries it over to the
# block's live bits.

[tasks]
lemmas           lemma
inv_reset        unbounded invariant cut
inv_idle         unbounded invariant cut
inv_setup        unbounded invariant cut
inv_tag_range    unbounded invariant cut
inv_rob_entries  unbounded invariant cut
inv_rob_tags     unbounded invariant cut
inv_rob_links    unbounded invariant cut
inv_result_age   unbounded invariant cut
inv_shadow_pipe  unbounded invariant cut
inv_queue        unbounded invariant cut
inv_records      unbounded invariant cut
inv_candidates   unbounded invariant cut
inv_progress     unbounded invariant cut
inv_kill         unbounded invariant cut
inv_log          unbounded invariant cut
inv_rob_pairs    unbounded invariant cut
inv_rob_back     unbounded invariant cut
oldest           unbounded invariant cut
squash           unbounded invariant cut
reuse            unbounded invariant cut
restore          bounded invariant
progress         bounded invariant
wraps            witness invariant
life_bound       unbounded shadow
life             unbounded invariant cut

[options]
lemma:     mode prove
lemma:     depth 4
unbounded: mode prove
unbounded: depth 1
bounded:   mode bmc
bounded:   depth 9
witness:   mode cover
witness:   depth 17
timeout 600

[engines]
smtbmc yices

[script]
lemmas:          read_slang -D FORMAL -D EBR_PROPERTY_LEMMAS -f rtl/formal.f ebr_formal_tb.sv --top ebr_formal_tb
inv_reset:       read_slang -D FORMAL -D EBR_INVARIANTS -D EBR_INVARIANT_SELECT=0 -f rtl/formal.f ebr_formal_tb.sv --top ebr_formal_tb
inv_idle:        read_slang -D FORMAL -D EBR_INVARIANTS -D EBR_INVARIANT_SELECT=1 -f rtl/formal.f ebr_formal_tb.sv --top ebr_formal_tb
inv_setup:       read_slang -D FORMAL -D EBR_INVARIANTS -D EBR_INVARIANT_SELECT=2 -f rtl/formal.f ebr_formal_tb.sv --top ebr_formal_tb
inv_tag_range:   read_slang -D FORMAL -D EBR_INVARIANTS -D EBR_INVARIANT_SELECT=3 -f rtl/formal.f ebr_formal_tb.sv --top ebr_formal_tb
inv_rob_entries: read_slang -D FORMAL -D EBR_INVARIANTS -D EBR_INVARIANT_SELECT=4 -f rtl/formal.f ebr_formal_tb.sv --top ebr_formal_tb
inv_rob_tags:    read_slang -D FORMAL -D EBR_INVARIANTS -D EBR_INVARIANT_SELECT=5 -f rtl/formal.f ebr_formal_tb.sv --top ebr_formal_tb
inv_rob_links:   read_slang -D FORMAL -D EBR_INVARIANTS -D EBR_INVARIANT_SELECT=6 -f rtl/formal.f ebr_formal_tb.sv --top ebr_formal_tb
inv_result_age:  read_slang -D FORMAL -D EBR_INVARIANTS -D EBR_INVARIANT_SELECT=7 -f rtl/formal.f ebr_formal_tb.sv --top ebr_formal_tb
inv_shadow_pipe: read_slang -D FORMAL -D EBR_INVARIANTS -D EBR_INVARIANT_SELECT=8 -f rtl/formal.f ebr_formal_tb.sv --top ebr_formal_tb
inv_queue:       read_slang -D FORMAL -D EBR_INVARIANTS -D EBR_INVARIANT_SELECT=9 -f rtl/formal.f ebr_formal_tb.sv --top ebr_formal_tb
inv_records:     read_slang -D FORMAL -D EBR_INVARIANTS -D EBR_INVARIANT_SELECT=10 -f rtl/formal.f ebr_formal_tb.sv --top ebr_formal_tb
inv_candidates:  read_slang -D FORMAL -D EBR_INVARIANTS -D EBR_INVARIANT_SELECT=11 -f rtl/formal.f ebr_formal_tb.sv --top ebr_formal_tb
inv_progress:    read_slang -D FORMAL -D EBR_INVARIANTS -D EBR_INVARIANT_SELECT=12 -f rtl/formal.f ebr_formal_tb.sv --top ebr_formal_tb
inv_kill:        read_slang -D FORMAL -D EBR_INVARIANTS -D EBR_INVARIANT_SELECT=13 -f rtl/formal.f ebr_formal_tb.sv --top ebr_formal_tb
inv_log:         read_slang -D FORMAL -D EBR_INVARIANTS -D EBR_INVARIANT_SELECT=14 -f rtl/formal.f ebr_formal_tb.sv --top ebr_formal_tb
inv_rob_pairs:   read_slang -D FORMAL -D EBR_INVARIANTS -D EBR_INVARIANT_SELECT=15 -f rtl/formal.f ebr_formal_tb.sv --top ebr_formal_tb
inv_rob_back:    read_slang -D FORMAL -D EBR_INVARIANTS -D EBR_INVARIANT_SELECT=16 -f rtl/formal.f ebr_formal_tb.sv --top ebr_formal_tb
oldest:          read_slang -D FORMAL -D EBR_INVARIANTS -D EBR_PROPERTY_OLDEST -f rtl/formal.f ebr_formal_tb.sv --top ebr_formal_tb
squash:          read_slang -D FORMAL -D EBR_INVARIANTS -D EBR_PROPERTY_SQUASH -f rtl/formal.f ebr_formal_tb.sv --top ebr_formal_tb
reuse:           read_slang -D FORMAL -D EBR_INVARIANTS -D EBR_PROPERTY_REUSE -f rtl/formal.f ebr_formal_tb.sv --top ebr_formal_tb
restore:         read_slang -D FORMAL -D EBR_INVARIANTS -D EBR_PROPERTY_RESTORE -f rtl/formal.f ebr_formal_tb.sv --top ebr_formal_tb
progress:        read_slang -D FORMAL -D EBR_INVARIANTS -D EBR_FORMAL_FAIR -D EBR_PROPERTY_PROGRESS -f rtl/formal.f ebr_formal_tb.sv --top ebr_formal_tb
wraps:           read_slang -D FORMAL -D EBR_INVARIANTS -D EBR_COVER_WRAPS -f rtl/formal.f ebr_formal_tb.sv --top ebr_formal_tb
life_bound:      read_slang -D FORMAL -D EBR_FORMAL_FAIR -D EBR_SHADOW_LIFE -f rtl/formal.f ebr_formal_tb.sv --top ebr_formal_tb
life:            read_slang -D FORMAL -D EBR_INVARIANTS -D EBR_FORMAL_FAIR -D EBR_PROPERTY_LIFE -f rtl/formal.f ebr_formal_tb.sv --top ebr_formal_tb
prep -top ebr_formal_tb
memory_map
opt -fast
invariant:       cutpoint w:u_dut.early_resolve_candidate_q
cut:             cutpoint w:u_dut.walker_block_q
shadow:          cutpoint w:status
opt_clean
simplemap
opt_clean

[files]
../rtl
ebr_formal_tb.sv
