// ============================================================================
// els_store_search.sv : youngest older store match for one load
// ============================================================================

module els_store_search
  import els_config_pkg::*;
  import els_pkg::*;
(
  // Request from the load pipe in L2
  input sq_search_t search_l2,

  // Queue state with this cycle's S3 addresses laid over it
  input sq_t                                       head_q,
  input sq_mask_t                                  entry_upper,
  input sq_mask_t                                  entry_searchable_l2,
  input sq_mask_t                                  entry_unknown_l2,
  input search_address_t [STORE_QUEUE_ENTRIES-1:0] entry_word_l2,
  input byte_mask_t      [STORE_QUEUE_ENTRIES-1:0] entry_mask_l2,
  input sq_mask_t                                  entry_atomic_q,
  input sq_mask_t                                  entry_data_valid_q,

  // Answer to the load pipe
  output sq_search_result_t result_l2
);

  // ==========================================================================
  // Stores older than the boundary
  // ==========================================================================
  // Every live entry lies within one lap from the head, so an entry is older
  // than the boundary when it sits between the head and the boundary index,
  // reading around the end when the wrap bits differ.
  sq_mask_t below_boundary;
  sq_mask_t older;

  always_comb begin
    for (int entry = 0; entry < STORE_QUEUE_ENTRIES; entry++) begin
      below_boundary[entry] = STORE_INDEX_W'(entry) < search_l2.boundary.index;
    end
    if (search_l2.boundary.wrap == head_q.wrap) begin
      older = entry_upper & below_boundary;
    end else begin
      older = entry_upper | below_boundary;
    end
  end

  // ==========================================================================
  // Compare
  // ==========================================================================
  sq_mask_t hit;
  sq_mask_t hit_low;

  always_comb begin
    for (int entry = 0; entry < STORE_QUEUE_ENTRIES; entry++) begin
      hit[entry] = older[entry] & entry_searchable_l2[entry] &
                   (entry_word_l2[entry] == search_l2.word) &
                   (|(entry_mask_l2[entry] & search_l2.mask));
    end
    hit_low = hit & below_boundary;
  end

  // ==========================================================================
  // Youngest pick
  // ==========================================================================
  // The youngest older store is the highest hit below the boundary index,
  // or, when the older stores wrap and none is there, the highest hit above
  // the head. The prefix OR runs in log steps.
  function automatic sq_mask_t highest_one(input sq_mask_t bits);
    sq_mask_t spread;
    spread = bits;
    for (int shift = 1; shift < STORE_QUEUE_ENTRIES; shift = shift * 2) begin
      spread = spread | (spread >> shift);
    end
    return bits & ~(spread >> 1);
  endfunction

  sq_mask_t                     pick_onehot;
  logic     [STORE_INDEX_W-1:0] pick_index;

  always_comb begin
    pick_onehot = (|hit_low) ? highest_one(hit_low) : highest_one(hit);
    pick_index  = '0;
    for (int entry = 0; entry < STORE_QUEUE_ENTRIES; entry++) begin
      if (pick_onehot[entry]) begin
        pick_index = pick_index | STORE_INDEX_W'(entry);
      end
    end
  end

  // ==========================================================================
  // Answer
  // ==========================================================================
  always_comb begin
    result_l2.match         = search_l2.valid & (|hit);
    result_l2.store.index   = pick_index;
    result_l2.store.wrap    = (|(pick_onehot & entry_upper)) ? head_q.wrap : ~head_q.wrap;
    result_l2.data_valid    = |(pick_onehot & entry_data_valid_q);
    result_l2.atomic        = |(pick_onehot & entry_atomic_q);
    result_l2.older_unknown = search_l2.valid & (|(older & entry_unknown_l2));
  end

endmodule : els_store_search
