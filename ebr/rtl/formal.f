rtl/config/formal/ebr_config_pkg.sv
rtl/pkg/ebr_pkg.sv
rtl/common/ebr_reset_sync.sv
rtl/common/ebr_ram_1r1w.sv
rtl/common/ebr_ram_1rw.sv
rtl/boq/ebr_boq_bank.sv
rtl/boq/ebr_boq.sv
rtl/checkpoint/ebr_checkpoint_store.sv
rtl/walker/ebr_rename_log.sv
rtl/walker/ebr_walker.sv
rtl/resolve/ebr_resolve.sv
rtl/frontend/ebr_frontend_repair.sv
rtl/csr/ebr_csr.sv
rtl/collector/ebr_event_collector.sv
rtl/early/ebr_early_recovery.sv
rtl/top/ebr_top.sv
