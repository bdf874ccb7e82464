// ============================================================================
// els_dispatch.sv : queue allocation, credits and tail roll-back
// ============================================================================

module els_dispatch
  import els_config_pkg::*;
  import els_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Dispatch group
  input  dispatch_group_t             core_dispatch_group,
  output allocation_t     [WIDTH-1:0] dispatch_allocation_a,

  // Credits and tails
  output dispatch_status_t dispatch_status_q,

  // Queue heads and tail restore
  input lq_t         load_queue_head_q,
  input sq_t         store_queue_head_q,
  input lq_restore_t load_queue_restore_q,
  input sq_restore_t store_queue_restore_q,

  // Kill and flush
  input kill_t core_kill
);

  // ==========================================================================
  // State
  // ==========================================================================
  lq_t                      load_tail_q;
  sq_t                      store_tail_q;
  logic [ LOAD_COUNT_W-1:0] free_loads_q;
  logic [STORE_COUNT_W-1:0] free_stores_q;
  logic                     block_q;
  logic                     kill_seen_q;

  assign dispatch_status_q.free_loads  = free_loads_q;
  assign dispatch_status_q.free_stores = free_stores_q;
  assign dispatch_status_q.load_tail   = load_tail_q;
  assign dispatch_status_q.store_tail  = store_tail_q;
  assign dispatch_status_q.block       = block_q;

  // ==========================================================================
  // Slot classes and ranks
  // ==========================================================================
  logic [       WIDTH-1:0] slot_takes_load_a;
  logic [       WIDTH-1:0] slot_takes_store_a;
  logic [SLOT_COUNT_W-1:0] slot_load_rank_a   [WIDTH];
  logic [SLOT_COUNT_W-1:0] slot_store_rank_a  [WIDTH];
  logic [SLOT_COUNT_W-1:0] load_count_a;
  logic [SLOT_COUNT_W-1:0] store_count_a;

  always_comb begin
    for (int slot = 0; slot < WIDTH; slot++) begin
      case (core_dispatch_group.slot[slot].kind)
        KIND_LOAD, KIND_FENCE, KIND_LR: begin
          slot_takes_load_a[slot]  = 1'b1;
          slot_takes_store_a[slot] = 1'b0;
        end
        KIND_AMO, KIND_SC: begin
          slot_takes_load_a[slot]  = 1'b1;
          slot_takes_store_a[slot] = 1'b1;
        end
        KIND_STORE: begin
          slot_takes_load_a[slot]  = 1'b0;
          slot_takes_store_a[slot] = 1'b1;
        end
        default: begin
          slot_takes_load_a[slot]  = 1'b0;
          slot_takes_store_a[slot] = 1'b0;
        end
      endcase
      slot_takes_load_a[slot]  = slot_takes_load_a[slot] & core_dispatch_group.slot[slot].valid;
      slot_takes_store_a[slot] = slot_takes_store_a[slot] & core_dispatch_group.slot[slot].valid;
    end
  end

  // Each slot counts the slots before it on its own, so no carry runs from
  // slot to slot
  always_comb begin
    for (int slot = 0; slot < WIDTH; slot++) begin
      slot_load_rank_a[slot] =
        SLOT_COUNT_W'($countones(slot_takes_load_a & ((WIDTH'(1) << slot) - WIDTH'(1))));
      slot_store_rank_a[slot] =
        SLOT_COUNT_W'($countones(slot_takes_store_a & ((WIDTH'(1) << slot) - WIDTH'(1))));
    end
    load_count_a  = SLOT_COUNT_W'($countones(slot_takes_load_a));
    store_count_a = SLOT_COUNT_W'($countones(slot_takes_store_a));
  end

  // ==========================================================================
  // Acceptance
  // ==========================================================================
  // A group that overruns a credit breaks the core's side of the contract.
  // It is dropped whole so that no queue takes part of it.
  logic kill_a;
  logic accept_a;

  assign kill_a = core_kill.valid | core_kill.flush;

  assign accept_a = ~kill_a & ~block_q &
                    (LOAD_COUNT_W'(load_count_a) <= free_loads_q) &
                    (STORE_COUNT_W'(store_count_a) <= free_stores_q);

  // ==========================================================================
  // Slot indices
  // ==========================================================================
  // Tails after every possible count, from registered state only
  lq_t [WIDTH:0] load_tail_step;
  sq_t [WIDTH:0] store_tail_step;

  always_comb begin
    for (int step = 0; step <= WIDTH; step++) begin
      load_tail_step[step]  = lq_add(load_tail_q, LOAD_COUNT_W'(step));
      store_tail_step[step] = sq_add(store_tail_q, STORE_COUNT_W'(step));
    end
  end

  // A slot's index in one queue is its boundary in the other
  always_comb begin
    for (int slot = 0; slot < WIDTH; slot++) begin
      dispatch_allocation_a[slot].slot        = core_dispatch_group.slot[slot];
      dispatch_allocation_a[slot].load_valid  = slot_takes_load_a[slot] & accept_a;
      dispatch_allocation_a[slot].store_valid = slot_takes_store_a[slot] & accept_a;
      dispatch_allocation_a[slot].load_index  = load_tail_step[0];
      dispatch_allocation_a[slot].store_index = store_tail_step[0];
      for (int rank = 1; rank < WIDTH; rank++) begin
        if (slot_load_rank_a[slot] == SLOT_COUNT_W'(rank)) begin
          dispatch_allocation_a[slot].load_index = load_tail_step[rank];
        end
        if (slot_store_rank_a[slot] == SLOT_COUNT_W'(rank)) begin
          dispatch_allocation_a[slot].store_index = store_tail_step[rank];
        end
      end
    end
  end

  // ==========================================================================
  // Tails
  // ==========================================================================
  // No group is accepted while a restore is due, because block is high in
  // both cycles between a kill and its restore.
  lq_t  load_tail_d;
  sq_t  store_tail_d;
  logic load_tail_enable;
  logic store_tail_enable;

  always_comb begin
    load_tail_d  = load_tail_q;
    store_tail_d = store_tail_q;
    for (int step = 1; step <= WIDTH; step++) begin
      if (accept_a && load_count_a == SLOT_COUNT_W'(step)) begin
        load_tail_d = load_tail_step[step];
      end
      if (accept_a && store_count_a == SLOT_COUNT_W'(step)) begin
        store_tail_d = store_tail_step[step];
      end
    end
    if (load_queue_restore_q.valid) begin
      load_tail_d = load_queue_restore_q.tail;
    end
    if (store_queue_restore_q.valid) begin
      store_tail_d = store_queue_restore_q.tail;
    end
  end

  assign load_tail_enable  = load_queue_restore_q.valid | (accept_a & (|slot_takes_load_a));
  assign store_tail_enable = store_queue_restore_q.valid | (accept_a & (|slot_takes_store_a));

  // ==========================================================================
  // Credits
  // ==========================================================================
  // Counted from the tails after this cycle and the heads before this
  // cycle's commits and drains, so the count lags the queue by a cycle and
  // never exceeds it.
  logic [ LOAD_COUNT_W-1:0] free_loads_d;
  logic [STORE_COUNT_W-1:0] free_stores_d;

  assign free_loads_d = LOAD_COUNT_W'(LOAD_QUEUE_ENTRIES) - lq_distance(
    load_queue_head_q, load_tail_d
  );
  assign free_stores_d = STORE_COUNT_W'(STORE_QUEUE_ENTRIES) - sq_distance(
    store_queue_head_q, store_tail_d
  );

  // ==========================================================================
  // Block
  // ==========================================================================
  // High in the two cycles after a kill, while the queues find the oldest
  // squashed entry and hand it back as the new tail
  logic block_d;

  assign block_d = kill_a | kill_seen_q;

  // ==========================================================================
  // Flops
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_tail_q   <= '0;
      store_tail_q  <= '0;
      free_loads_q  <= LOAD_COUNT_W'(LOAD_QUEUE_ENTRIES);
      free_stores_q <= STORE_COUNT_W'(STORE_QUEUE_ENTRIES);
      block_q       <= 1'b0;
      kill_seen_q   <= 1'b0;
    end else begin
      if (load_tail_enable) begin
        load_tail_q <= load_tail_d;
      end
      if (store_tail_enable) begin
        store_tail_q <= store_tail_d;
      end
      free_loads_q  <= free_loads_d;
      free_stores_q <= free_stores_d;
      block_q       <= block_d;
      kill_seen_q   <= kill_a;
    end
  end

endmodule : els_dispatch
