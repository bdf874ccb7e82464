// ============================================================================
// els_load_queue_pkg.sv : load-queue entry type and queue-order picks
// ============================================================================

package els_load_queue_pkg;

  import els_config_pkg::*;
  import els_pkg::*;

  // --------------------------------------------------------------------------
  // Entry fields
  // --------------------------------------------------------------------------
  // Written at allocation
  typedef struct packed {
    logic          wrap;
    kind_e         kind;
    size_e         size;
    logic          sign_extend;
    logic          fp_word;
    rob_t          rob;
    preg_t         destination;
    pc_hash_t      pc_hash;
    sq_t           store_boundary;
    fence_set_t    predecessor;
    fence_set_t    successor;
    amo_function_e amo_function;
    logic          aq;
    logic          rl;
    logic          wait_bit;
  } lq_static_t;

  // Written by the load pipes in L3
  typedef struct packed {
    paddr_t     physical;
    vaddr_t     virtual_address;
    byte_mask_t mask;
    logic       forwarded;
    sq_t        store;
    handle_t    handle;
  } lq_access_t;

  // ==========================================================================
  // Queue-order picks
  // ==========================================================================
  localparam int unsigned GROUP = 8;
  localparam int unsigned GROUPS = (LOAD_QUEUE_ENTRIES + GROUP - 1) / GROUP;

  // Set for every entry with a lower-numbered set bit. Built by groups of
  // eight so that no carry runs along all the entries.
  function automatic lq_mask_t lq_any_below(input lq_mask_t bits);
    logic     [GROUPS*GROUP-1:0] padded;
    logic     [      GROUPS-1:0] group_any;
    logic                        group_before;
    logic                        bit_before;
    lq_mask_t                    below;
    padded                         = '0;
    padded[LOAD_QUEUE_ENTRIES-1:0] = bits;
    below                          = '0;
    for (int group = 0; group < GROUPS; group++) begin
      group_any[group] = |padded[group*GROUP+:GROUP];
    end
    for (int group = 0; group < GROUPS; group++) begin
      group_before = 1'b0;
      for (int lower = 0; lower < group; lower++) begin
        group_before |= group_any[lower];
      end
      bit_before = group_before;
      for (int offset = 0; offset < GROUP; offset++) begin
        if (group * GROUP + offset < LOAD_QUEUE_ENTRIES) begin
          below[group*GROUP+offset] = bit_before;
          bit_before |= bits[group*GROUP+offset];
        end
      end
    end
    return below;
  endfunction

  // Entries at or after the head index come first in queue order
  function automatic lq_mask_t lq_upper(input logic [LOAD_INDEX_W-1:0] head_index);
    lq_mask_t upper;
    for (int entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
      upper[entry] = LOAD_INDEX_W'(entry) >= head_index;
    end
    return upper;
  endfunction

  // Set for every entry that has a set bit ahead of it in queue order
  function automatic lq_mask_t lq_any_older(input lq_mask_t bits,
                                            input logic [LOAD_INDEX_W-1:0] head_index);
    lq_mask_t upper;
    lq_mask_t upper_below;
    lq_mask_t lower_below;
    upper       = lq_upper(head_index);
    upper_below = lq_any_below(bits & upper);
    lower_below = lq_any_below(bits & ~upper);
    return (upper & upper_below) | (~upper & (lower_below | {LOAD_QUEUE_ENTRIES{|(bits & upper)}}));
  endfunction

  // The set bit that comes first in queue order
  function automatic lq_mask_t lq_oldest(input lq_mask_t bits,
                                         input logic [LOAD_INDEX_W-1:0] head_index);
    return bits & ~lq_any_older(bits, head_index);
  endfunction

  // Index and wrap bit of a one-hot entry
  function automatic lq_t lq_position(input lq_mask_t onehot, input lq_t head);
    lq_t position;
    position.index = '0;
    for (int entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
      if (onehot[entry]) begin
        position.index |= LOAD_INDEX_W'(entry);
      end
    end
    position.wrap = (|(onehot & lq_upper(head.index))) ? head.wrap : ~head.wrap;
    return position;
  endfunction

  // Entries strictly between the head and a position, in queue order
  function automatic lq_mask_t lq_before(input lq_t position, input lq_t head);
    lq_mask_t ahead;
    for (int entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
      if (position.wrap == head.wrap) begin
        ahead[entry] = (LOAD_INDEX_W'(entry) >= head.index) &&
                        (LOAD_INDEX_W'(entry) < position.index);
      end else begin
        ahead[entry] = (LOAD_INDEX_W'(entry) >= head.index) ||
                        (LOAD_INDEX_W'(entry) < position.index);
      end
    end
    return ahead;
  endfunction

  // Boundaries
  // A boundary is a tail value and may lie one whole lap after a live entry
  // (the queue was full when it was taken). Equal indices with different
  // wrap bits therefore put the entry a lap before the boundary.
  function automatic logic lq_at_or_after(input lq_t entry, input lq_t boundary);
    return (entry.wrap == boundary.wrap) ? (entry.index >= boundary.index)
                                         : (entry.index < boundary.index);
  endfunction

  function automatic logic sq_at_or_after(input sq_t entry, input sq_t boundary);
    return (entry.wrap == boundary.wrap) ? (entry.index >= boundary.index)
                                         : (entry.index < boundary.index);
  endfunction

  // Operation classes
  // A fence that orders later reads (r or i in its successor set) is a
  // barrier, and every other fence performs when it is allocated.
  function automatic logic is_barrier(input kind_e kind, input logic fence_orders_reads);
    return ((kind == KIND_FENCE) && fence_orders_reads) || (kind == KIND_AMO) ||
           (kind == KIND_LR) || (kind == KIND_SC);
  endfunction

  function automatic logic performs_at_dispatch(input kind_e kind, input logic fence_orders_reads);
    return (kind == KIND_FENCE) && !fence_orders_reads;
  endfunction

endpackage : els_load_queue_pkg
