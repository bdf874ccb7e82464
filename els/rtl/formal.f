rtl/config/formal/els_config_pkg.sv
rtl/pkg/els_pkg.sv
rtl/common/els_reset_sync.sv
rtl/dispatch/els_dispatch.sv
rtl/load_queue/els_load_queue_pkg.sv
rtl/load_queue/els_load_queue_entries.sv
rtl/load_queue/els_load_queue_park.sv
rtl/load_queue/els_load_queue_search.sv
rtl/load_queue/els_load_queue_limit.sv
rtl/load_queue/els_load_queue.sv
rtl/store_queue/els_store_search.sv
rtl/store_queue/els_store_queue.sv
rtl/load_pipe/els_load_pipe.sv
rtl/store_pipe/els_store_pipe.sv
rtl/order/els_order.sv
rtl/atomic/els_atomic.sv
rtl/csr/els_csr.sv
rtl/top/els_top.sv
