# ============================================================================
# ebr_restore.sby : restore path proofs on the formal build
# ============================================================================

# Each induction task proves one term of the restore harness in one step
# from all of them held in the cycle before, so together they are
# inductive. The covering and walker terms are proved in three parts each,
# every part assuming the whole terms. The depth task covers the longest
# replays and walks across a tag or ROB wraparound.

[tasks]
restore_map         induct
restore_tags        induct
restore_rob         induct
restore_rob_tags    induct
restore_rob_links   induct
restore_rob_pairs   induct
restore_log         induct
restore_chain       induct
restore_chain_tags  induct
restore_rename      induct
restore_checkpoints induct
restore_covers_pointer induct
restore_covers_owned   induct
restore_covers_tags    induct
restore_walker_block   induct
restore_walker_base    induct
restore_walker_walk    induct
restore_depth       witness

[options]
induct:  mode prove
induct:  depth 1
witness: mode cover
witness: depth 16
timeout 3600

[engines]
smtbmc yices

[script]
restore_map:         read_slang -D FORMAL -D EBR_RESTORE_SELECT=0 -f rtl/formal.f ebr_restore_tb.sv --top ebr_restore_tb
restore_tags:        read_slang -D FORMAL -D EBR_RESTORE_SHADOW -D EBR_RESTORE_SELECT=1 -f rtl/formal.f ebr_restore_tb.sv --top ebr_restore_tb
restore_rob:         read_slang -D FORMAL -D EBR_RESTORE_SHADOW -D EBR_RESTORE_SELECT=2 -f rtl/formal.f ebr_restore_tb.sv --top ebr_restore_tb
restore_rob_tags:    read_slang -D FORMAL -D EBR_RESTORE_SHADOW -D EBR_RESTORE_SELECT=9 -f rtl/formal.f ebr_restore_tb.sv --top ebr_restore_tb
restore_rob_links:   read_slang -D FORMAL -D EBR_RESTORE_SHADOW -D EBR_RESTORE_SELECT=10 -f rtl/formal.f ebr_restore_tb.sv --top ebr_restore_tb
restore_rob_pairs:   read_slang -D FORMAL -D EBR_RESTORE_SHADOW -D EBR_RESTORE_SELECT=12 -f rtl/formal.f ebr_restore_tb.sv --top ebr_restore_tb
restore_log:         read_slang -D FORMAL -D EBR_RESTORE_SELECT=3 -f rtl/formal.f ebr_restore_tb.sv --top ebr_restore_tb
restore_chain:       read_slang -D FORMAL -D EBR_RESTORE_SELECT=4 -f rtl/formal.f ebr_restore_tb.sv --top ebr_restore_tb
restore_chain_tags:  read_slang -D FORMAL -D EBR_RESTORE_SELECT=11 -f rtl/formal.f ebr_restore_tb.sv --top ebr_restore_tb
restore_rename:      read_slang -D FORMAL -D EBR_RESTORE_SELECT=5 -f rtl/formal.f ebr_restore_tb.sv --top ebr_restore_tb
restore_checkpoints: read_slang -D FORMAL -D EBR_RESTORE_SELECT=6 -f rtl/formal.f ebr_restore_tb.sv --top ebr_restore_tb
restore_covers_pointer: read_slang -D FORMAL -D EBR_RESTORE_PART=0 -f rtl/formal.f ebr_restore_tb.sv --top ebr_restore_tb
restore_covers_owned:   read_slang -D FORMAL -D EBR_RESTORE_PART=1 -f rtl/formal.f ebr_restore_tb.sv --top ebr_restore_tb
restore_covers_tags:    read_slang -D FORMAL -D EBR_RESTORE_PART=2 -f rtl/formal.f ebr_restore_tb.sv --top ebr_restore_tb
restore_walker_block:   read_slang -D FORMAL -D EBR_RESTORE_PART=3 -f rtl/formal.f ebr_restore_tb.sv --top ebr_restore_tb
restore_walker_base:    read_slang -D FORMAL -D EBR_RESTORE_PART=4 -f rtl/formal.f ebr_restore_tb.sv --top ebr_restore_tb
restore_walker_walk:    read_slang -D FORMAL -D EBR_RESTORE_PART=5 -f rtl/formal.f ebr_restore_tb.sv --top ebr_restore_tb
restore_depth:       read_slang -D FORMAL -D EBR_RESTORE_COVER -f rtl/formal.f ebr_restore_tb.sv --top ebr_restore_tb
prep -top ebr_restore_tb
memory_map
opt -fast
opt_clean
simplemap
opt_clean

[files]
../rtl
ebr_restore_tb.sv
