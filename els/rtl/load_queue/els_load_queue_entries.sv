// ============================================================================
// els_load_queue_entries.sv : load-queue entry array
// ============================================================================

module els_load_queue_entries
  import els_config_pkg::*;
  import els_pkg::*;
  import els_load_queue_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Allocation
  input allocation_t [WIDTH-1:0] dispatch_allocation_a,
  input logic        [WIDTH-1:0] order_load_queue_wait_a,

  // Entry write in L3
  input lq_write_t [LOAD_PIPES-1:0] load_pipe_load_queue_write_l3,

  // Free and perform
  input lq_mask_t entry_commit,
  input lq_mask_t entry_squash,
  input lq_mask_t entry_perform,

  // Entry state
  output lq_mask_t                            entry_allocate_a,
  output lq_mask_t   [        LOAD_PIPES-1:0] entry_write_l3,
  output lq_mask_t                            valid_q,
  output lq_mask_t                            performed_q,
  output lq_mask_t                            address_valid_q,
  output lq_static_t [LOAD_QUEUE_ENTRIES-1:0] static_q,
  output lq_access_t [LOAD_QUEUE_ENTRIES-1:0] access_q
);

  // ==========================================================================
  // Banking
  // ==========================================================================
  // A group takes consecutive entries, so the low index bits name a bank
  // that at most one slot writes per cycle. The slot mux sits in front of
  // the banks and each entry only matches its own bank's index.
  localparam int unsigned SLOT_W = (WIDTH > 1) ? $clog2(WIDTH) : 1;

  if ((WIDTH & (WIDTH - 1)) != 0 || (LOAD_QUEUE_ENTRIES % WIDTH) != 0) begin : g_bank_check
    $error("els_load_queue_entries: WIDTH must be a power of two that divides the queue");
  end

  typedef logic [SLOT_W-1:0] bank_t;

  // ==========================================================================
  // Allocation
  // ==========================================================================
  lq_static_t [WIDTH-1:0]                   slot_static_a;
  logic       [WIDTH-1:0]                   bank_write_a;
  logic       [WIDTH-1:0][LOAD_INDEX_W-1:0] bank_index_a;
  lq_static_t [WIDTH-1:0]                   bank_static_a;
  logic       [WIDTH-1:0]                   bank_performed_a;

  // The slot's store-queue index is its store boundary
  always_comb begin
    for (int slot = 0; slot < WIDTH; slot++) begin
      slot_static_a[slot].wrap           = dispatch_allocation_a[slot].load_index.wrap;
      slot_static_a[slot].kind           = dispatch_allocation_a[slot].slot.kind;
      slot_static_a[slot].size           = dispatch_allocation_a[slot].slot.size;
      slot_static_a[slot].sign_extend    = dispatch_allocation_a[slot].slot.sign_extend;
      slot_static_a[slot].fp_word        = dispatch_allocation_a[slot].slot.fp_word;
      slot_static_a[slot].rob            = dispatch_allocation_a[slot].slot.rob;
      slot_static_a[slot].destination    = dispatch_allocation_a[slot].slot.destination;
      slot_static_a[slot].pc_hash        = dispatch_allocation_a[slot].slot.pc_hash;
      slot_static_a[slot].store_boundary = dispatch_allocation_a[slot].store_index;
      slot_static_a[slot].predecessor    = dispatch_allocation_a[slot].slot.predecessor;
      slot_static_a[slot].successor      = dispatch_allocation_a[slot].slot.successor;
      slot_static_a[slot].amo_function   = dispatch_allocation_a[slot].slot.amo_function;
      slot_static_a[slot].aq             = dispatch_allocation_a[slot].slot.aq;
      slot_static_a[slot].rl             = dispatch_allocation_a[slot].slot.rl;
      slot_static_a[slot].wait_bit       = order_load_queue_wait_a[slot];
    end
  end

  always_comb begin
    for (int bank = 0; bank < WIDTH; bank++) begin
      bank_write_a[bank]     = 1'b0;
      bank_index_a[bank]     = '0;
      bank_static_a[bank]    = '0;
      bank_performed_a[bank] = 1'b0;
      for (int slot = 0; slot < WIDTH; slot++) begin
        if (dispatch_allocation_a[slot].load_valid &&
            (bank_t'(dispatch_allocation_a[slot].load_index.index) == bank_t'(bank))) begin
          bank_write_a[bank] = 1'b1;
          bank_index_a[bank] |= dispatch_allocation_a[slot].load_index.index;
          bank_static_a[bank] |= slot_static_a[slot];
          bank_performed_a[bank] |= performs_at_dispatch(
            dispatch_allocation_a[slot].slot.kind,
            (
              dispatch_allocation_a[slot].slot.successor.read | 
              dispatch_allocation_a[slot].slot.successor.device_input)
          );
        end
      end
    end
  end

  always_comb begin
    for (int entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
      entry_allocate_a[entry] = bank_write_a[bank_t'(entry)] &&
                                (bank_index_a[bank_t'(entry)] == LOAD_INDEX_W'(entry));
    end
  end

  // ==========================================================================
  // Entry write in L3
  // ==========================================================================
  // A write to an entry that is no longer allocated belongs to a squashed
  // load and is dropped.
  lq_mask_t  entry_written;
  lq_mask_t  entry_write_performed;
  lq_mask_t  entry_write_address;
  lq_write_t entry_write           [LOAD_QUEUE_ENTRIES];

  always_comb begin
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      for (int entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
        entry_write_l3[pipe][entry] = load_pipe_load_queue_write_l3[pipe].valid &&
          (load_pipe_load_queue_write_l3[pipe].index.index == LOAD_INDEX_W'(entry)) &&
          valid_q[entry];
      end
    end
  end

  always_comb begin
    for (int entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
      entry_written[entry] = 1'b0;
      entry_write[entry]   = '0;
      for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
        if (entry_write_l3[pipe][entry]) begin
          entry_written[entry] = 1'b1;
          entry_write[entry] |= load_pipe_load_queue_write_l3[pipe];
        end
      end
      entry_write_performed[entry] = entry_written[entry] & entry_write[entry].performed;
      entry_write_address[entry]   = entry_written[entry] & entry_write[entry].address_valid;
    end
  end

  // ==========================================================================
  // Control state
  // ==========================================================================
  // Performed never falls while an entry lives, because a load that must
  // run again is refetched into a new entry.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q         <= '0;
      performed_q     <= '0;
      address_valid_q <= '0;
    end else begin
      for (int entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
        if (entry_allocate_a[entry]) begin
          valid_q[entry]         <= 1'b1;
          performed_q[entry]     <= bank_performed_a[bank_t'(entry)];
          address_valid_q[entry] <= 1'b0;
        end else if (entry_commit[entry] || entry_squash[entry]) begin
          valid_q[entry]         <= 1'b0;
          performed_q[entry]     <= 1'b0;
          address_valid_q[entry] <= 1'b0;
        end else begin
          if (entry_write_performed[entry] || entry_perform[entry]) begin
            performed_q[entry] <= 1'b1;
          end
          if (entry_write_address[entry]) begin
            address_valid_q[entry] <= 1'b1;
          end
        end
      end
    end
  end

  // ==========================================================================
  // Entry fields
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
      if (entry_allocate_a[entry]) begin
        static_q[entry] <= bank_static_a[bank_t'(entry)];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
      if (entry_written[entry]) begin
        access_q[entry].virtual_address <= entry_write[entry].virtual_address;
        access_q[entry].forwarded       <= entry_write[entry].forwarded;
        access_q[entry].store           <= entry_write[entry].store;
        access_q[entry].handle          <= entry_write[entry].handle;
      end
      if (entry_write_address[entry]) begin
        access_q[entry].physical <= entry_write[entry].physical;
        access_q[entry].mask     <= entry_write[entry].mask;
      end
    end
  end

endmodule : els_load_queue_entries
