// ============================================================================
// els_load_queue_park.sv : parked loads, wake and replay scheduler
// ============================================================================

module els_load_queue_park
  import els_config_pkg::*;
  import els_pkg::*;
  import els_load_queue_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Entry state
  input lq_t                                 load_queue_head_q,
  input lq_mask_t                            valid_q,
  input lq_mask_t                            performed_q,
  input lq_static_t [LOAD_QUEUE_ENTRIES-1:0] static_q,
  input lq_access_t [LOAD_QUEUE_ENTRIES-1:0] access_q,
  input lq_mask_t                            entry_allocate_a,
  input lq_mask_t                            entry_squash,

  // Entry write in L3
  input lq_write_t [LOAD_PIPES-1:0] load_pipe_load_queue_write_l3,
  input lq_mask_t  [LOAD_PIPES-1:0] entry_write_l3,

  // Wake events and store queue state
  input wake_t       memory_wake,
  input sq_t         store_queue_head_q,
  input sq_mask_t    store_queue_data_valid_q,
  input sq_pointer_t store_queue_oldest_unknown_q,

  // Sequencer result
  input  atomic_result_t atomic_load_queue_result_q,
  input  irrevocable_t   atomic_irrevocable_q,
  output logic           load_queue_atomic_taken_l1,

  // Slot of the last load pipe
  output load_slot_t load_queue_load_pipe_slot_l1,
  output logic       load_queue_issue_allowed_q,

  // Park state
  output park_e    [LOAD_QUEUE_ENTRIES-1:0] park_q,
  output lq_mask_t                          entry_sequencer_perform
);

  localparam int unsigned RETRY_W = $clog2(RETRY_CYCLES);

  // ==========================================================================
  // Wake events
  // ==========================================================================
  // A load parking in L3 brings the events of its L2 and L3 cycles already
  // compared in its pipe, so the queue compares only entries already parked.
  function automatic logic wake_match(input park_e park, input handle_t handle, input wake_t wake);
    logic match;
    case (park)
      PARK_FILL:   match = wake.fill[handle];
      PARK_REFILL: match = wake.refill;
      PARK_RETRY:  match = |wake.fill;
      default:     match = 1'b0;
    endcase
    return match;
  endfunction

  // ==========================================================================
  // Store conditions
  // ==========================================================================
  // These are levels of the store queue, so they need no wake event. A load
  // waiting for store data is also ready once that store has drained,
  // because a younger store can take the entry and clear its data bit before
  // the load is picked.
  function automatic logic [STORE_INDEX_W-1:0] store_entry(input logic [STORE_INDEX_W-1:0] index);
    return (32'(index) < STORE_QUEUE_ENTRIES) ? index : '0;
  endfunction

  lq_mask_t store_ready;

  always_comb begin
    for (int entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
      case (park_q[entry])
        PARK_STORE_DRAIN: begin
          store_ready[entry] = !sq_at_or_after(access_q[entry].store, store_queue_head_q);
        end
        PARK_STORE_DATA: begin
          store_ready[entry] = store_queue_data_valid_q[store_entry(access_q[entry].store.index)] ||
            !sq_at_or_after(access_q[entry].store, store_queue_head_q);
        end
        PARK_ADDRESSES: begin
          store_ready[entry] = !store_queue_oldest_unknown_q.valid ||
            sq_at_or_after(store_queue_oldest_unknown_q.store, static_q[entry].store_boundary);
        end
        default: store_ready[entry] = 1'b0;
      endcase
    end
  end

  // ==========================================================================
  // Park state
  // ==========================================================================
  logic     [RETRY_W-1:0] retry_q        [LOAD_QUEUE_ENTRIES];
  lq_mask_t               woken_q;
  lq_mask_t               entry_written;
  park_e                  written_park   [LOAD_QUEUE_ENTRIES];
  lq_mask_t               written_wake;
  lq_mask_t               parked_wake;
  lq_mask_t               replay_pick_q;
  lq_mask_t               replay_pick;
  logic                   replay_reserve;

  always_comb begin
    for (int entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
      entry_written[entry] = 1'b0;
      written_park[entry]  = PARK_NONE;
      written_wake[entry]  = 1'b0;
      for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
        if (entry_write_l3[pipe][entry]) begin
          entry_written[entry] = 1'b1;
          written_park[entry]  = park_e'(written_park[entry] |
                                         load_pipe_load_queue_write_l3[pipe].park);
          written_wake[entry] |= load_pipe_load_queue_write_l3[pipe].woken;
        end
      end
      parked_wake[entry] = wake_match(park_q[entry], access_q[entry].handle, memory_wake) ||
        ((park_q[entry] == PARK_RETRY) && (retry_q[entry] == RETRY_W'(RETRY_CYCLES - 1)));
    end
  end

  // A picked entry leaves the parked state at once, so the next pick
  // cannot take it again while it travels to L1.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      park_q  <= {LOAD_QUEUE_ENTRIES{PARK_NONE}};
      woken_q <= '0;
      for (int entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
        retry_q[entry] <= '0;
      end
    end else begin
      for (int entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
        if (entry_allocate_a[entry] || entry_squash[entry] ||
            (replay_reserve && replay_pick[entry])) begin
          park_q[entry]  <= PARK_NONE;
          woken_q[entry] <= 1'b0;
          retry_q[entry] <= '0;
        end else if (entry_written[entry]) begin
          park_q[entry]  <= written_park[entry];
          woken_q[entry] <= written_wake[entry];
          retry_q[entry] <= '0;
        end else if (!woken_q[entry]) begin
          if (parked_wake[entry]) begin
            woken_q[entry] <= 1'b1;
          end
          if (park_q[entry] == PARK_RETRY) begin
            retry_q[entry] <= retry_q[entry] + 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Replay pick
  // ==========================================================================
  // One cycle picks and lowers issue allowed, the next registers the slot,
  // and the slot is in L1 the cycle after. The sequencer's result goes
  // first and is picked once until the pipe takes it.
  lq_mask_t   ready;
  load_slot_t slot_d;
  logic       sequencer_busy_q;
  logic       sequencer_reserve;
  logic       sequencer_reserved_q;
  logic       replay_reserved_q;

  always_comb begin
    for (int entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
      ready[entry] = valid_q[entry] && !performed_q[entry] &&
                     (woken_q[entry] || store_ready[entry]) &&
                     (park_q[entry] != PARK_NONE) && (park_q[entry] != PARK_SEQUENCER);
    end
  end

  assign sequencer_reserve = atomic_load_queue_result_q.valid && !sequencer_busy_q;
  assign replay_reserve    = !sequencer_reserve && (|ready);
  assign replay_pick       = lq_oldest(ready, load_queue_head_q.index);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_queue_issue_allowed_q <= 1'b1;
      sequencer_reserved_q       <= 1'b0;
      replay_reserved_q          <= 1'b0;
    end else begin
      load_queue_issue_allowed_q <= !sequencer_reserve && !replay_reserve;
      sequencer_reserved_q       <= sequencer_reserve;
      replay_reserved_q          <= replay_reserve;
    end
  end

  always_ff @(posedge clk_i) begin
    if (replay_reserve) begin
      replay_pick_q <= replay_pick;
    end
  end

  // Busy from the pick until the pipe takes the result, or until the
  // result is withdrawn or squashed before the slot is registered
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sequencer_busy_q <= 1'b0;
    end else if (sequencer_reserve) begin
      sequencer_busy_q <= 1'b1;
    end else if (load_queue_atomic_taken_l1 || (sequencer_reserved_q && !slot_d.valid)) begin
      sequencer_busy_q <= 1'b0;
    end
  end

  // ==========================================================================
  // Slot
  // ==========================================================================
  logic result_squashed;

  function automatic logic [LOAD_INDEX_W-1:0] result_entry(input logic [LOAD_INDEX_W-1:0] index);
    return (32'(index) < LOAD_QUEUE_ENTRIES) ? index : '0;
  endfunction

  lq_t    replay_index;
  vaddr_t replay_address;
  logic   replay_live;

  always_comb begin
    replay_index.index = '0;
    replay_index.wrap  = 1'b0;
    replay_address     = '0;
    replay_live        = 1'b0;
    for (int entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
      if (replay_pick_q[entry]) begin
        replay_index.index |= LOAD_INDEX_W'(entry);
        replay_index.wrap |= static_q[entry].wrap;
        replay_address |= access_q[entry].virtual_address;
        replay_live |= valid_q[entry] & ~entry_squash[entry];
      end
    end
  end

  // A result that a kill of this cycle squashes is dropped here, because
  // the sequencer withdraws it only in the next cycle.
  assign result_squashed = entry_squash[result_entry(atomic_load_queue_result_q.index.index)];

  always_comb begin
    slot_d = '0;
    if (sequencer_reserved_q) begin
      slot_d.valid = atomic_load_queue_result_q.valid && !result_squashed;
      slot_d.sequencer = 1'b1;
      slot_d.irrevocable = atomic_irrevocable_q.valid &&
                           (atomic_irrevocable_q.load == atomic_load_queue_result_q.index);
      slot_d.index = atomic_load_queue_result_q.index;
      slot_d.address = atomic_load_queue_result_q.address;
      slot_d.data = atomic_load_queue_result_q.data;
      slot_d.exception = atomic_load_queue_result_q.exception;
    end else if (replay_reserved_q) begin
      slot_d.valid     = replay_live;
      slot_d.index     = replay_index;
      slot_d.address   = replay_address;
      slot_d.exception = EXCEPTION_NONE;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_queue_load_pipe_slot_l1 <= '0;
    end else begin
      load_queue_load_pipe_slot_l1 <= slot_d;
    end
  end

  assign load_queue_atomic_taken_l1 = load_queue_load_pipe_slot_l1.valid &&
                                      load_queue_load_pipe_slot_l1.sequencer;

  // The sequencer's operation is performed once its result is in the pipe
  always_comb begin
    for (int entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
      entry_sequencer_perform[entry] = load_queue_atomic_taken_l1 &&
        (load_queue_load_pipe_slot_l1.index.index == LOAD_INDEX_W'(entry));
    end
  end

endmodule : els_load_queue_park
