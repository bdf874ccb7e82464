// ============================================================================
// efe_top.sv : decoupled front end with micro-op cache, top level
// ============================================================================

module efe_top
  import efe_config_pkg::*;
  import efe_pkg::*;
  import efe_predict_pkg::*;
  import efe_fetch_pkg::*;
  import efe_ftq_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Rename
  output uop_group_t efe_rename_group_o,
  input  logic       rename_efe_ready_i,

  // Core side
  input redirect_t core_efe_redirect_i,
  input flush_t    core_efe_flush_i,
  input commit_t   core_efe_commit_i,

  // Fetch requests and answers
  output fetch_request_t efe_memory_request_o,
  input  logic           memory_efe_ready_i,
  input  fetch_answer_t  memory_efe_answer_i,
  output fetch_cancel_t  efe_memory_cancel_o,

  // Prefetch hints
  output prefetch_t efe_memory_prefetch_o,
  input  logic      memory_efe_prefetch_ready_i,

  // Register port
  input  csr_request_t  csr_efe_request_i,
  output logic          efe_csr_ready_o,
  output csr_response_t efe_csr_response_o
);

  // ==========================================================================
  // Reset
  // ==========================================================================
  logic rst_sync_n;

  logic rst_copy_n;

  efe_reset_sync u_reset_sync (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .rst_sync_no(rst_sync_n),
    .rst_copy_no(rst_copy_n)
  );

  // ==========================================================================
  // Nets between units
  // ==========================================================================
  csr_config_t        csr_config;
  statistics_t        statistics;

  block_prediction_t  predict_ftq_block;
  logic               ftq_predict_ready;
  restart_t           ftq_predict_restart;
  predict_events_t    predict_events;
  train_update_t      train_predict_update;
  logic               train_predict_clearing;
  train_entry_t       ftq_train_entry;
  logic               train_ftq_ready;

  kill_t              ftq_kill;
  restart_lookup_t    ftq_restart;
  privilege_e         ftq_privilege;
  pc_t                ftq_restart_pc;
  logic               ftq_full;

  delivery_block_t    ftq_cache_block;
  logic               cache_ftq_take;
  start_record_t      cache_ftq_start;
  block_handout_t     cache_ftq_handout;
  logic               ftq_cache_handout_ready;
  ftq_pointer_t       cache_ftq_fill_pointer;
  vpc_t               ftq_cache_fill_start;
  cache_events_t      cache_events;

  block_handout_t     ftq_fetch_block;
  block_end_t         ftq_fetch_end;
  logic               fetch_ftq_ready;
  logic               fetch_ftq_straddle_valid;
  ftq_pointer_t       fetch_ftq_straddle_pointer;
  prefetch_t          ftq_fetch_prefetch;
  logic               fetch_ftq_prefetch_ready;
  aligned_chunk_t     fetch_decode_chunk;
  uop_chunk_t         decode_chunk;

  stream_chunk_t      cache_queue_chunk;
  logic               queue_cache_ready;
  logic               queue_build_hold;
  ftq_pointer_t       queue_ftq_check_pointer;
  check_entry_t       ftq_queue_entry;
  frontend_redirect_t queue_ftq_redirect;
  check_learn_t       queue_ftq_learn;
  queue_events_t      queue_events;

  // ==========================================================================
  // Register block
  // ==========================================================================
  efe_csr u_csr (
    .clk_i             (clk_i),
    .rst_ni            (rst_sync_n),
    .ready_i           (rst_copy_n),
    .csr_efe_request_i (csr_efe_request_i),
    .efe_csr_ready_o   (efe_csr_ready_o),
    .efe_csr_response_o(efe_csr_response_o),
    .csr_config_o      (csr_config),
    .statistics_i      (statistics)
  );

  // ==========================================================================
  // Prediction
  // ==========================================================================
  efe_predict u_predict (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_sync_n),
    .csr_config_i            (csr_config),
    .ftq_predict_restart_i   (ftq_predict_restart),
    .predict_ftq_block_o     (predict_ftq_block),
    .ftq_predict_ready_i     (ftq_predict_ready),
    .train_predict_update_i  (train_predict_update),
    .train_predict_clearing_i(train_predict_clearing),
    .predict_csr_events_o    (predict_events)
  );

  efe_train u_train (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_sync_n),
    .csr_config_i            (csr_config),
    .ftq_train_entry_i       (ftq_train_entry),
    .train_ftq_ready_o       (train_ftq_ready),
    .train_predict_update_o  (train_predict_update),
    .train_predict_clearing_o(train_predict_clearing)
  );

  // ==========================================================================
  // Fetch target queue
  // ==========================================================================
  efe_ftq u_ftq (
    .clk_i                       (clk_i),
    .rst_ni                      (rst_sync_n),
    .predict_ftq_block_i         (predict_ftq_block),
    .ftq_predict_ready_o         (ftq_predict_ready),
    .ftq_predict_restart_o       (ftq_predict_restart),
    .core_ftq_redirect_i         (core_efe_redirect_i),
    .core_ftq_flush_i            (core_efe_flush_i),
    .core_ftq_commit_i           (core_efe_commit_i),
    .queue_ftq_redirect_i        (queue_ftq_redirect),
    .queue_ftq_learn_i           (queue_ftq_learn),
    .queue_ftq_check_pointer_i   (queue_ftq_check_pointer),
    .ftq_queue_entry_o           (ftq_queue_entry),
    .ftq_kill_o                  (ftq_kill),
    .ftq_restart_o               (ftq_restart),
    .ftq_privilege_o             (ftq_privilege),
    .ftq_restart_pc_o            (ftq_restart_pc),
    .ftq_cache_block_o           (ftq_cache_block),
    .cache_ftq_take_i            (cache_ftq_take),
    .cache_ftq_start_i           (cache_ftq_start),
    .cache_ftq_handout_i         (cache_ftq_handout),
    .ftq_cache_handout_ready_o   (ftq_cache_handout_ready),
    .cache_ftq_fill_pointer_i    (cache_ftq_fill_pointer),
    .ftq_cache_fill_start_o      (ftq_cache_fill_start),
    .ftq_fetch_block_o           (ftq_fetch_block),
    .fetch_ftq_ready_i           (fetch_ftq_ready),
    .ftq_fetch_end_o             (ftq_fetch_end),
    .fetch_ftq_straddle_valid_i  (fetch_ftq_straddle_valid),
    .fetch_ftq_straddle_pointer_i(fetch_ftq_straddle_pointer),
    .ftq_fetch_prefetch_o        (ftq_fetch_prefetch),
    .fetch_ftq_prefetch_ready_i  (fetch_ftq_prefetch_ready),
    .ftq_train_entry_o           (ftq_train_entry),
    .train_ftq_ready_i           (train_ftq_ready),
    .ftq_full_o                  (ftq_full)
  );

  // ==========================================================================
  // Build path
  // ==========================================================================
  efe_fetch u_fetch (
    .clk_i                        (clk_i),
    .rst_ni                       (rst_sync_n),
    .ftq_fetch_block_i            (ftq_fetch_block),
    .fetch_ftq_ready_o            (fetch_ftq_ready),
    .ftq_fetch_end_i              (ftq_fetch_end),
    .fetch_ftq_straddle_valid_o   (fetch_ftq_straddle_valid),
    .fetch_ftq_straddle_pointer_o (fetch_ftq_straddle_pointer),
    .ftq_kill_i                   (ftq_kill),
    .ftq_fetch_prefetch_i         (ftq_fetch_prefetch),
    .fetch_ftq_prefetch_ready_o   (fetch_ftq_prefetch_ready),
    .fetch_memory_request_o       (efe_memory_request_o),
    .memory_fetch_ready_i         (memory_efe_ready_i),
    .memory_fetch_answer_i        (memory_efe_answer_i),
    .fetch_memory_cancel_o        (efe_memory_cancel_o),
    .fetch_memory_prefetch_o      (efe_memory_prefetch_o),
    .memory_fetch_prefetch_ready_i(memory_efe_prefetch_ready_i),
    .csr_config_i                 (csr_config),
    .fetch_decode_chunk_o         (fetch_decode_chunk),
    .queue_build_hold_i           (queue_build_hold)
  );

  efe_decode u_decode (
    .clk_i               (clk_i),
    .rst_ni              (rst_sync_n),
    .fetch_decode_chunk_i(fetch_decode_chunk),
    .ftq_kill_i          (ftq_kill),
    .queue_build_hold_i  (queue_build_hold),
    .decode_queue_chunk_o(decode_chunk)
  );

  // ==========================================================================
  // Stream path
  // ==========================================================================
  efe_uop_cache u_uop_cache (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_sync_n),
    .csr_config_i             (csr_config),
    .privilege_i              (ftq_privilege),
    .kill_i                   (ftq_kill),
    .restart_i                (ftq_restart),
    .invalidate_i             (core_efe_flush_i.valid & core_efe_flush_i.invalidate),
    .ftq_cache_block_i        (ftq_cache_block),
    .cache_ftq_take_o         (cache_ftq_take),
    .cache_ftq_start_o        (cache_ftq_start),
    .cache_ftq_handout_o      (cache_ftq_handout),
    .ftq_cache_handout_ready_i(ftq_cache_handout_ready),
    .cache_ftq_fill_pointer_o (cache_ftq_fill_pointer),
    .ftq_cache_fill_start_i   (ftq_cache_fill_start),
    .cache_queue_chunk_o      (cache_queue_chunk),
    .queue_cache_ready_i      (queue_cache_ready),
    .decode_cache_chunk_i     (decode_chunk),
    .queue_build_hold_i       (queue_build_hold),
    .cache_events_o           (cache_events)
  );

  // ==========================================================================
  // Branch check and queue
  // ==========================================================================
  efe_uop_queue u_uop_queue (
    .clk_i                    (clk_i),
    .rst_ni                   (rst_sync_n),
    .cache_queue_chunk_i      (cache_queue_chunk),
    .queue_cache_ready_o      (queue_cache_ready),
    .decode_queue_chunk_i     (decode_chunk),
    .queue_build_hold_o       (queue_build_hold),
    .queue_ftq_check_pointer_o(queue_ftq_check_pointer),
    .ftq_queue_entry_i        (ftq_queue_entry),
    .queue_ftq_redirect_o     (queue_ftq_redirect),
    .queue_ftq_learn_o        (queue_ftq_learn),
    .ftq_kill_i               (ftq_kill),
    .ftq_restart_pointer_i    (ftq_restart.pointer),
    .ftq_restart_pc_i         (ftq_restart_pc),
    .core_queue_redirect_i    (core_efe_redirect_i),
    .queue_rename_group_o     (efe_rename_group_o),
    .rename_queue_ready_i     (rename_efe_ready_i),
    .queue_events_o           (queue_events)
  );

  // ==========================================================================
  // Statistics
  // ==========================================================================
  always_comb begin
    statistics                     = '0;
    statistics.block_predicted     = predict_events.block_predicted;
    statistics.prediction_override = predict_events.overridden;
    statistics.frontend_redirect   = queue_events.frontend_redirect;
    statistics.core_redirect       = core_efe_redirect_i.valid & ~core_efe_flush_i.valid;
    statistics.flush               = core_efe_flush_i.valid;
    statistics.uop_cache_lookup    = cache_events.uop_cache_lookup;
    statistics.uop_cache_hit       = cache_events.uop_cache_hit;
    statistics.uop_cache_fill      = cache_events.uop_cache_fill;
    statistics.fill_dropped        = cache_events.fill_dropped;
    statistics.path_switch         = cache_events.path_switch;
    statistics.stream_uops         = queue_events.stream_uops;
    statistics.build_uops          = queue_events.build_uops;
    statistics.queue_empty         = queue_events.queue_empty;
    statistics.rename_stall        = queue_events.rename_stall;
    statistics.ftq_full            = ftq_full;
  end

endmodule : efe_top
