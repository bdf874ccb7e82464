rtl/config/large/efe_config_pkg.sv
rtl/pkg/efe_pkg.sv
rtl/predict/efe_predict_pkg.sv
rtl/ftq/efe_ftq_pkg.sv
rtl/fetch/efe_fetch_pkg.sv
rtl/common/efe_reset_sync.sv
rtl/common/efe_ram_1r1w.sv
rtl/common/efe_ram_1rw.sv
rtl/btb/efe_btb.sv
rtl/direction/efe_direction.sv
rtl/target/efe_target.sv
rtl/predict/efe_predict.sv
rtl/train/efe_train.sv
rtl/ftq/efe_ftq.sv
rtl/fetch/efe_fetch_align.sv
rtl/fetch/efe_fetch.sv
rtl/decode/efe_rvc_expand.sv
rtl/decode/efe_decode_slot.sv
rtl/decode/efe_decode.sv
rtl/uop_cache/efe_uop_cache.sv
rtl/uop_queue/efe_uop_queue.sv
rtl/csr/efe_csr.sv
rtl/top/efe_top.sv
