// ============================================================================
// els_load_queue_search.sv : store-load violation and line-loss compare
// ============================================================================

module els_load_queue_search
  import els_config_pkg::*;
  import els_pkg::*;
  import els_load_queue_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Entry state
  input lq_mask_t                            valid_q,
  input lq_mask_t                            performed_q,
  input lq_mask_t                            address_valid_q,
  input lq_static_t [LOAD_QUEUE_ENTRIES-1:0] static_q,
  input lq_access_t [LOAD_QUEUE_ENTRIES-1:0] access_q,
  input lq_mask_t                            entry_commit,
  input lq_mask_t                            entry_squash,

  // Loads performing in L3
  input lq_write_t [LOAD_PIPES-1:0] load_pipe_load_queue_write_l3,
  input lq_mask_t  [LOAD_PIPES-1:0] entry_write_l3,

  // Store-load violation search
  input  violation_search_t [STORE_PIPES-1:0] store_pipe_load_queue_search_s3,
  output lq_mask_t          [STORE_PIPES-1:0] load_queue_order_violation_s4,

  // Line loss
  input  line_loss_t     memory_line_loss,
  output loss_snapshot_t load_queue_order_loss_c1
);

  // ==========================================================================
  // Entry classes
  // ==========================================================================
  lq_mask_t is_load;
  lq_mask_t is_barrier_entry;
  lq_mask_t performed_entry;

  always_comb begin
    for (int entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
      is_load[entry] = static_q[entry].kind == KIND_LOAD;
      is_barrier_entry[entry] = is_barrier(
        static_q[entry].kind,
        (static_q[entry].successor.read | static_q[entry].successor.device_input)
      );
      performed_entry[entry]  = valid_q[entry] & performed_q[entry] & address_valid_q[entry] &
                                is_load[entry];
    end
  end

  // Loads that perform in L3 in this cycle
  lq_mask_t l3_performed;

  always_comb begin
    l3_performed = '0;
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      for (int entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
        if (entry_write_l3[pipe][entry] && load_pipe_load_queue_write_l3[pipe].performed) begin
          l3_performed[entry] = 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Store-load violation search in S3
  // ==========================================================================
  // A performed load from the store's load boundary on read a stale value
  // when it overlaps the store's bytes in the same word and its value came
  // from the cache or from a store older than this one.
  function automatic logic stale_value(input violation_search_t search, input lq_t load,
                                       input word_address_t word, input byte_mask_t mask,
                                       input logic forwarded, input sq_t store);
    return search.valid && lq_at_or_after(load, search.boundary) && (word == search.word) &&
      (|(mask & search.mask)) && (!forwarded || sq_older(store, search.store));
  endfunction

  lq_mask_t [STORE_PIPES-1:0] violation_s3;

  always_comb begin
    for (int port = 0; port < STORE_PIPES; port++) begin
      for (int entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
        violation_s3[port][entry] = performed_entry[entry] && stale_value(
          store_pipe_load_queue_search_s3[port],
          '{wrap: static_q[entry].wrap, index: LOAD_INDEX_W'(entry)},
          access_q[entry].physical[PADDR_W-1:3],
          access_q[entry].mask,
          access_q[entry].forwarded,
          access_q[entry].store
        );
      end
      for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
        for (int entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
          if (entry_write_l3[pipe][entry] && is_load[entry] &&
              load_pipe_load_queue_write_l3[pipe].performed &&
              load_pipe_load_queue_write_l3[pipe].address_valid &&
              stale_value(
              store_pipe_load_queue_search_s3[port],
              load_pipe_load_queue_write_l3[pipe].index,
              load_pipe_load_queue_write_l3[pipe].physical[PADDR_W-1:3],
              load_pipe_load_queue_write_l3[pipe].mask,
              load_pipe_load_queue_write_l3[pipe].forwarded,
              load_pipe_load_queue_write_l3[pipe].store
            )) begin
            violation_s3[port][entry] = 1'b1;
          end
        end
      end
      violation_s3[port] &= ~entry_squash & ~entry_commit;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_queue_order_violation_s4 <= '0;
    end else begin
      load_queue_order_violation_s4 <= violation_s3;
    end
  end

  // ==========================================================================
  // Line-loss compare in cycle c
  // ==========================================================================
  // A load that performs in L3 in cycle c read the cache in c-1, before the
  // loss, so it counts as performed here. Entries that commit or are
  // squashed in c leave the snapshot, because the pick of c+1 places the
  // rest against the head of c+1.
  lq_mask_t line_match;
  lq_mask_t loss_performed_match;
  lq_mask_t loss_predecessor;
  lq_mask_t unperformed;

  always_comb begin
    for (int entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
      line_match[entry] = address_valid_q[entry] &&
                          (access_q[entry].physical[PADDR_W-1:6] == memory_line_loss.line);
    end
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      for (int entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
        if (entry_write_l3[pipe][entry] && load_pipe_load_queue_write_l3[pipe].address_valid) begin
          line_match[entry] = load_pipe_load_queue_write_l3[pipe].physical[PADDR_W-1:6] ==
                              memory_line_loss.line;
        end
      end
    end
  end

  always_comb begin
    unperformed = valid_q & ~performed_q & ~l3_performed;
    loss_performed_match = valid_q & is_load & (performed_q | l3_performed) & line_match &
                           ~entry_squash & ~entry_commit;
    loss_predecessor     = unperformed & ~entry_squash &
                           (is_barrier_entry | (is_load & (~address_valid_q | line_match)));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_queue_order_loss_c1 <= '0;
    end else begin
      load_queue_order_loss_c1.valid <= memory_line_loss.valid;
      load_queue_order_loss_c1.performed_match <= memory_line_loss.valid ?
                                                  loss_performed_match : '0;
      load_queue_order_loss_c1.predecessor <= memory_line_loss.valid ? loss_predecessor : '0;
    end
  end

endmodule : els_load_queue_search
