# ============================================================================
# ebr_ram_mutant.sby : early recovery equal to its read-enable mutant
# ============================================================================

[options]
mode prove
depth 2
timeout 600

[engines]
smtbmc yices

[script]
read_slang -D FORMAL rtl/config/formal/ebr_config_pkg.sv rtl/pkg/ebr_pkg.sv rtl/common/ebr_ram_1rw.sv rtl/early/ebr_early_recovery.sv mutant/ebr_ram_1rw.sv mutant/ebr_early_recovery.sv ebr_ram_mutant_miter.sv --top ebr_ram_mutant_miter
prep -top ebr_ram_mutant_miter
memory_map
opt -fast
simplemap
opt_clean

[files]
rtl/config/formal/ebr_config_pkg.sv {repository}/rtl/config/formal/ebr_config_pkg.sv
rtl/pkg/ebr_pkg.sv                  {repository}/rtl/pkg/ebr_pkg.sv
rtl/common/ebr_ram_1rw.sv           {repository}/rtl/common/ebr_ram_1rw.sv
rtl/early/ebr_early_recovery.sv     {repository}/rtl/early/ebr_early_recovery.sv
mutant/ebr_ram_1rw.sv               {mutant}/ebr_ram_1rw.sv
mutant/ebr_early_recovery.sv        {mutant}/ebr_early_recovery.sv
ebr_ram_mutant_miter.sv             {proofs}/ebr_ram_mutant_miter.sv
