// ============================================================================
// els_load_pipe.sv : load pipe, L1 to L3
// ============================================================================

module els_load_pipe
  import els_config_pkg::*;
  import els_pkg::*;
#(
  parameter int unsigned PIPE = 0
) (
  input logic clk_i,
  input logic rst_ni,

  // Issue in L1
  input load_issue_t core_load_issue,
  input load_slot_t  load_queue_load_pipe_slot_l1,

  // Entry read in L1
  output lq_t          load_pipe_load_queue_index_l1,
  input  load_static_t load_queue_load_pipe_static_l1,

  // Memory side
  output load_request_t  load_pipe_memory_request_q,
  input  load_response_t memory_load_pipe_response_l2,
  input  wake_t          memory_wake,

  // Forward search in L2, entry read in L3
  output sq_search_t        load_pipe_store_queue_search_l2,
  input  sq_search_result_t store_queue_load_pipe_search_l2,
  output sq_t               load_pipe_store_queue_pick_l3,
  input  sq_entry_read_t    store_queue_load_pipe_entry_l3,

  // Entry write in L3
  output lq_write_t load_pipe_load_queue_write_l3,

  // Writeback
  output writeback_t load_pipe_writeback_q,

  // Kill and configuration
  input kill_t   core_kill,
  input config_t csr_config_q,

  // Statistics
  output load_pipe_statistics_t load_pipe_csr_statistics_q
);

  // ==========================================================================
  // Stage record
  // ==========================================================================
  // For a sequencer slot, data and exception hold its result and address
  // the faulting virtual address.
  typedef struct packed {
    logic         sequencer;
    logic         irrevocable;
    lq_t          index;
    load_static_t entry;
    vaddr_t       address;
    byte_mask_t   mask;
    logic         misaligned;
    data_t        data;
    exception_e   exception;
  } stage_t;

  localparam int unsigned NAN_BOX_W = DATA_W - 32;

  // Only the last pipe takes replays and sequencer results
  localparam logic TAKES_SLOT = PIPE == LOAD_PIPES - 1;

  // ==========================================================================
  // L1: issue select, address and entry read
  // ==========================================================================
  load_slot_t slot_l1;
  logic       valid_l1;
  logic       killed_l1;
  logic       advance_l1;
  vaddr_t     sum_l1;
  stage_t     stage_l1;

  always_comb begin
    slot_l1       = load_queue_load_pipe_slot_l1;
    slot_l1.valid = TAKES_SLOT & load_queue_load_pipe_slot_l1.valid;
  end

  assign valid_l1 = slot_l1.valid | core_load_issue.valid;

  // The block's slot wins over a core issue in the same cycle
  assign load_pipe_load_queue_index_l1 = slot_l1.valid ? slot_l1.index : core_load_issue.index;

  assign sum_l1 = core_load_issue.base + VADDR_W'($signed(core_load_issue.immediate));

  always_comb begin
    stage_l1.sequencer = slot_l1.valid & slot_l1.sequencer;
    stage_l1.irrevocable = slot_l1.valid & slot_l1.irrevocable;
    stage_l1.index = load_pipe_load_queue_index_l1;
    stage_l1.entry = load_queue_load_pipe_static_l1;
    stage_l1.address = slot_l1.valid ? slot_l1.address : sum_l1;
    stage_l1.mask = size_mask(load_queue_load_pipe_static_l1.size, stage_l1.address[2:0]);
    stage_l1.misaligned = ~stage_l1.sequencer &
      misaligned(load_queue_load_pipe_static_l1.size, stage_l1.address[2:0]);
    stage_l1.data = slot_l1.data;
    stage_l1.exception = slot_l1.exception;
  end

  assign killed_l1 = rob_killed(
    load_queue_load_pipe_static_l1.rob, core_kill
  ) & ~stage_l1.irrevocable;
  assign advance_l1 = valid_l1 & ~killed_l1;

  // ==========================================================================
  // Memory-side request, registered at the end of L1
  // ==========================================================================
  logic request_l1;

  assign request_l1 = advance_l1 & ~stage_l1.sequencer & ~stage_l1.misaligned;

  logic   request_valid_q;
  vaddr_t request_address_q;
  size_e  request_size_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      request_valid_q <= 1'b0;
    end else begin
      request_valid_q <= request_l1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (request_l1) begin
      request_address_q <= stage_l1.address;
      request_size_q    <= load_queue_load_pipe_static_l1.size;
    end
  end

  always_comb begin
    load_pipe_memory_request_q.valid   = request_valid_q;
    load_pipe_memory_request_q.address = request_address_q;
    load_pipe_memory_request_q.size    = request_size_q;
  end

  // ==========================================================================
  // L2 registers
  // ==========================================================================
  logic   valid_l2_q;
  stage_t stage_l2_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_l2_q <= 1'b0;
    end else begin
      valid_l2_q <= advance_l1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_l1) begin
      stage_l2_q <= stage_l1;
    end
  end

  // ==========================================================================
  // L2: forward search
  // ==========================================================================
  logic killed_l2;
  logic advance_l2;

  always_comb begin
    load_pipe_store_queue_search_l2.valid    = valid_l2_q & ~stage_l2_q.sequencer
                                             & ~stage_l2_q.misaligned;
    load_pipe_store_queue_search_l2.word = stage_l2_q.address[SEARCH_MSB:3];
    load_pipe_store_queue_search_l2.mask = stage_l2_q.mask;
    load_pipe_store_queue_search_l2.boundary = stage_l2_q.entry.store_boundary;
  end

  assign killed_l2  = rob_killed(stage_l2_q.entry.rob, core_kill) & ~stage_l2_q.irrevocable;
  assign advance_l2 = valid_l2_q & ~killed_l2;

  // ==========================================================================
  // L3 registers
  // ==========================================================================
  // The wake events of L2 ride along, so a fill or refill presented with
  // the response that names it still reaches the park decision.
  logic              valid_l3_q;
  stage_t            stage_l3_q;
  load_response_t    response_l3_q;
  sq_search_result_t search_l3_q;
  wake_t             wake_l3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_l3_q <= 1'b0;
    end else begin
      valid_l3_q <= advance_l2;
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_l2) begin
      stage_l3_q    <= stage_l2_q;
      response_l3_q <= memory_load_pipe_response_l2;
      search_l3_q   <= store_queue_load_pipe_search_l2;
      wake_l3_q     <= memory_wake;
    end
  end

  // ==========================================================================
  // L3: outcome
  // ==========================================================================
  logic       killed_l3;
  logic       fault_l3;
  logic       translated_l3;
  logic       word_match_l3;
  logic       covers_l3;
  logic       store_blocks_l3;
  logic       forward_l3;
  logic       cache_data_l3;
  logic       performed_l3;
  exception_e exception_l3;
  park_e      park_l3;

  assign load_pipe_store_queue_pick_l3 = search_l3_q.store;

  assign killed_l3 = rob_killed(stage_l3_q.entry.rob, core_kill) & ~stage_l3_q.irrevocable;

  assign fault_l3 = response_l3_q.valid & ((response_l3_q.result == RESULT_PAGE_FAULT)
                                        | (response_l3_q.result == RESULT_ACCESS_FAULT));
  assign translated_l3 = response_l3_q.valid & ~fault_l3
                       & (response_l3_q.result != RESULT_TLB_MISS);

  // Forward check on the picked store
  assign word_match_l3 = store_queue_load_pipe_entry_l3.word == response_l3_q.address[PADDR_W-1:3];
  assign covers_l3 = (store_queue_load_pipe_entry_l3.mask & stage_l3_q.mask) == stage_l3_q.mask;
  assign store_blocks_l3 = search_l3_q.atomic | ~word_match_l3 | ~covers_l3
                         | ~csr_config_q.forward_enable;

  // An LR to an I/O region faults here, because the sequencer never sees
  // the attribute of a load-queue entry.
  always_comb begin
    exception_l3 = EXCEPTION_NONE;
    if (stage_l3_q.sequencer) begin
      exception_l3 = stage_l3_q.exception;
    end else if (stage_l3_q.misaligned) begin
      exception_l3 = EXCEPTION_MISALIGNED;
    end else if (fault_l3) begin
      exception_l3 = (response_l3_q.result == RESULT_PAGE_FAULT) ? EXCEPTION_PAGE_FAULT
                                                                 : EXCEPTION_ACCESS_FAULT;
    end else if (translated_l3 && response_l3_q.io && stage_l3_q.entry.kind == KIND_LR) begin
      exception_l3 = EXCEPTION_ACCESS_FAULT;
    end
  end

  // Park conditions in priority order
  always_comb begin
    park_l3       = PARK_NONE;
    forward_l3    = 1'b0;
    cache_data_l3 = 1'b0;
    if (!stage_l3_q.sequencer && exception_l3 == EXCEPTION_NONE) begin
      if (!response_l3_q.valid) begin
        park_l3 = PARK_RETRY;
      end else if (response_l3_q.result == RESULT_TLB_MISS) begin
        park_l3 = PARK_REFILL;
      end else if (response_l3_q.io || stage_l3_q.entry.kind == KIND_LR) begin
        park_l3 = PARK_SEQUENCER;
      end else if (search_l3_q.older_unknown
                   && (stage_l3_q.entry.wait_bit || !csr_config_q.speculation_enable)) begin
        park_l3 = PARK_ADDRESSES;
      end else if (search_l3_q.match) begin
        if (store_blocks_l3) begin
          park_l3 = PARK_STORE_DRAIN;
        end else if (!store_queue_load_pipe_entry_l3.data_valid) begin
          park_l3 = PARK_STORE_DATA;
        end else begin
          forward_l3 = 1'b1;
        end
      end else begin
        case (response_l3_q.result)
          RESULT_HIT:  cache_data_l3 = 1'b1;
          RESULT_MISS: park_l3 = PARK_FILL;
          default:     park_l3 = PARK_RETRY;
        endcase
      end
    end
  end

  assign performed_l3 = stage_l3_q.sequencer | (exception_l3 != EXCEPTION_NONE) | forward_l3
                      | cache_data_l3;

  // ==========================================================================
  // L3: wake check over the L2 and L3 events
  // ==========================================================================
  logic fill_named_l3;
  logic fill_any_l3;
  logic refill_l3;
  logic woken_l3;

  assign fill_named_l3 = wake_l3_q.fill[response_l3_q.handle] | memory_wake.fill[response_l3_q.handle];
  assign fill_any_l3 = (|wake_l3_q.fill) | (|memory_wake.fill);
  assign refill_l3 = wake_l3_q.refill | memory_wake.refill;

  always_comb begin
    case (park_l3)
      PARK_FILL:   woken_l3 = fill_named_l3;
      PARK_REFILL: woken_l3 = refill_l3;
      PARK_RETRY:  woken_l3 = fill_any_l3;
      default:     woken_l3 = 1'b0;
    endcase
  end

  // ==========================================================================
  // L3: merge, align and extend
  // ==========================================================================
  data_t raw_l3;
  data_t aligned_l3;
  data_t result_l3;

  assign raw_l3     = forward_l3 ? store_queue_load_pipe_entry_l3.data : response_l3_q.data;
  assign aligned_l3 = raw_l3 >> {stage_l3_q.address[2:0], 3'b000};

  always_comb begin
    if (stage_l3_q.sequencer) begin
      result_l3 = stage_l3_q.data;
    end else begin
      case (stage_l3_q.entry.size)
        SIZE_BYTE:
        result_l3 = stage_l3_q.entry.sign_extend ? DATA_W'($signed(aligned_l3[7:0])) :
          DATA_W'(aligned_l3[7:0]);
        SIZE_HALF:
        result_l3 = stage_l3_q.entry.sign_extend ? DATA_W'($signed(aligned_l3[15:0])) :
          DATA_W'(aligned_l3[15:0]);
        SIZE_WORD:
        result_l3 = stage_l3_q.entry.sign_extend ? DATA_W'($signed(aligned_l3[31:0])) :
          DATA_W'(aligned_l3[31:0]);
        default: result_l3 = aligned_l3;
      endcase
    end

    // Sequencer results of an I/O FP load are boxed here too
    if (stage_l3_q.entry.fp_word) begin
      result_l3[DATA_W-1:32] = {NAN_BOX_W{1'b1}};
    end
  end

  // ==========================================================================
  // L3: load-queue entry write
  // ==========================================================================
  logic write_l3;

  assign write_l3 = valid_l3_q & ~killed_l3;

  always_comb begin
    load_pipe_load_queue_write_l3.valid = write_l3;
    load_pipe_load_queue_write_l3.index = stage_l3_q.index;
    load_pipe_load_queue_write_l3.address_valid   = ~stage_l3_q.sequencer & translated_l3
                                                  & (exception_l3 == EXCEPTION_NONE);
    load_pipe_load_queue_write_l3.physical = response_l3_q.address;
    load_pipe_load_queue_write_l3.virtual_address = stage_l3_q.address;
    load_pipe_load_queue_write_l3.mask = stage_l3_q.mask;
    load_pipe_load_queue_write_l3.performed = performed_l3;
    load_pipe_load_queue_write_l3.forwarded = forward_l3;
    load_pipe_load_queue_write_l3.store = search_l3_q.store;
    load_pipe_load_queue_write_l3.park = park_l3;
    load_pipe_load_queue_write_l3.handle = response_l3_q.handle;
    load_pipe_load_queue_write_l3.woken = woken_l3;
  end

  // ==========================================================================
  // Writeback, three cycles after L1
  // ==========================================================================
  logic writeback_l3;

  assign writeback_l3 = write_l3 & performed_l3;

  logic       writeback_valid_q;
  preg_t      writeback_destination_q;
  data_t      writeback_data_q;
  rob_t       writeback_rob_q;
  exception_e writeback_exception_q;
  vaddr_t     writeback_address_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writeback_valid_q <= 1'b0;
    end else begin
      writeback_valid_q <= writeback_l3;
    end
  end

  always_ff @(posedge clk_i) begin
    if (writeback_l3) begin
      writeback_destination_q <= stage_l3_q.entry.destination;
      writeback_data_q        <= result_l3;
      writeback_rob_q         <= stage_l3_q.entry.rob;
      writeback_exception_q   <= exception_l3;
      writeback_address_q     <= stage_l3_q.address;
    end
  end

  always_comb begin
    load_pipe_writeback_q.valid       = writeback_valid_q;
    load_pipe_writeback_q.destination = writeback_destination_q;
    load_pipe_writeback_q.data        = writeback_data_q;
    load_pipe_writeback_q.rob         = writeback_rob_q;
    load_pipe_writeback_q.exception   = writeback_exception_q;
    load_pipe_writeback_q.address     = writeback_address_q;
  end

  // ==========================================================================
  // Statistics
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_pipe_csr_statistics_q <= '0;
    end else begin
      load_pipe_csr_statistics_q.load         <= writeback_l3;
      load_pipe_csr_statistics_q.forward      <= write_l3 & forward_l3;
      load_pipe_csr_statistics_q.miss_park    <= write_l3 & (park_l3 == PARK_FILL);
      load_pipe_csr_statistics_q.tlb_park     <= write_l3 & (park_l3 == PARK_REFILL);
      load_pipe_csr_statistics_q.partial_park <= write_l3 & (park_l3 == PARK_STORE_DRAIN);
      load_pipe_csr_statistics_q.wait_park    <= write_l3 & (park_l3 == PARK_ADDRESSES);
    end
  end

endmodule : els_load_pipe
