// ============================================================================
// efe_uop_cache_checker.sv : micro-op cache port and fill assertions
// ============================================================================

module efe_uop_cache_checker
  import efe_config_pkg::*;
  import efe_pkg::*;
  import efe_ftq_pkg::*;
(
  input logic                                                     clk_i,
  input logic                                                     rst_ni,
  input csr_config_t                                              csr_config_i,
  input privilege_e                                               privilege_i,
  input kill_t                                                    kill_i,
  input logic                                                     invalidate_i,
  input block_handout_t                                           cache_ftq_handout_o,
  input stream_chunk_t                                            cache_queue_chunk_o,
  input logic                                                     queue_cache_ready_i,
  input cache_events_t                                            cache_events_o,
  input logic           [ UOP_CACHE_SETS-1:0][UOP_CACHE_WAYS-1:0] valid_q,
  input logic                                                     l1_valid_q,
  input vpc_t                                                     l1_address_q,
  input logic                                                     l1_resolved_q,
  input logic                                                     live_hit,
  input logic           [ UOP_CACHE_WAYS-1:0]                     way_match,
  input logic                                                     issue,
  input logic                                                     fill_write,
  input logic                                                     push_line,
  input logic           [ UOP_CACHE_WAYS-1:0]                     tag_write,
  input logic                                                     data_enable,
  input logic                                                     data_write,
  input logic                                                     tag_read,
  input logic           [UOP_CACHE_SET_W-1:0]                     tag_read_set,
  input logic           [UOP_CACHE_SET_W-1:0]                     tag_write_set,
  input logic                                                     inflight_q,
  input logic           [                1:0]                     out_count_q,
  input logic           [                1:0]                     fill_count_q
);

  default clocking checker_clock @(posedge clk_i);
  endclocking

  default disable iff (!rst_ni);

  // ==========================================================================
  // Occupancy
  // ==========================================================================
  output_bounded :
  assert property ((out_count_q + {1'b0, inflight_q}) <= 2'd2)
  else $error("stream output overrun");

  fill_bounded :
  assert property (fill_count_q <= 2'd2)
  else $error("fill buffer overrun");

  // ==========================================================================
  // Ports of the arrays
  // ==========================================================================
  one_data_access :
  assert property (!(issue && fill_write))
  else $error("fill written in a cycle with a data read");

  no_tag_read_of_written_set :
  assert property (fill_write && tag_read |-> tag_read_set != tag_write_set)
  else $error("tag read of the set being written");

  // ==========================================================================
  // Hits
  // ==========================================================================
  one_way_per_start :
  assert property (l1_valid_q && !l1_resolved_q |-> $onehot0(way_match))
  else $error("two ways hold the same start and mode");

  no_hit_disabled :
  assert property (cache_events_o.uop_cache_hit |-> csr_config_i.uop_cache)
  else $error("hit while the micro-op cache is disabled");

  no_fill_disabled :
  assert property (fill_write || (tag_write != '0) || (data_enable && data_write) |->
                   csr_config_i.uop_cache)
  else $error("fill while the micro-op cache is disabled");

  no_line_made_disabled :
  assert property (!csr_config_i.uop_cache |-> !push_line && !cache_events_o.fill_dropped)
  else $error("line made while the micro-op cache is disabled");

  disable_drops_fills :
  assert property (!csr_config_i.uop_cache |=> fill_count_q == '0)
  else $error("line kept in the fill buffer across a disabled cycle");

  // UOP_CACHE_FILLS counts exactly the lines written into both arrays
  fill_counted_once :
  assert property (cache_events_o.uop_cache_fill == fill_write &&
                   fill_write == (tag_write != '0) &&
                   (tag_write != '0) == (data_enable && data_write))
  else $error("fill count differs from the lines written");

  no_hit_flagged :
  assert property (live_hit |-> !l1_address_q.noncanonical)
  else $error("non-canonical PC hit");

  invalidate_clears :
  assert property (invalidate_i |=> (valid_q == '0) && (fill_count_q == '0))
  else $error("line or fill survived an invalidate");

  // ==========================================================================
  // Outputs
  // ==========================================================================
  chunk_held :
  assert property (cache_queue_chunk_o.valid && !queue_cache_ready_i && !kill_i.valid |=> $stable(
    cache_queue_chunk_o
  ))
  else $error("stream chunk changed before the queue took it");

  no_handout_in_kill :
  assert property (kill_i.valid |-> !cache_ftq_handout_o.valid)
  else $error("block handed to fetch in a kill cycle");

endmodule : efe_uop_cache_checker
