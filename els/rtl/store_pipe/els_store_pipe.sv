// ============================================================================
// els_store_pipe.sv : store-address pipe, S1 to S4
// ============================================================================

module els_store_pipe
  import els_config_pkg::*;
  import els_pkg::*;
#(
  parameter int unsigned PIPE = 0
) (
  input logic clk_i,
  input logic rst_ni,

  // Issue in S1
  input store_issue_t core_store_issue,
  input store_slot_t  store_queue_store_pipe_slot_s1,

  // Entry read in S1
  output sq_t           store_pipe_store_queue_index_s1,
  input  store_static_t store_queue_store_pipe_static_s1,

  // Translation
  output translation_request_t  store_pipe_memory_request_q,
  input  translation_response_t memory_store_pipe_response_s2,
  input  wake_t                 memory_wake,

  // Address write and violation search in S3
  output sq_write_t         store_pipe_store_queue_write_s3,
  output violation_search_t store_pipe_load_queue_search_s3,

  // Address completion
  output address_completion_t store_pipe_completion_q,

  // Kill
  input kill_t core_kill,

  // Statistics
  output logic store_pipe_csr_tlb_park_q
);

  // Only the last pipe takes the store replay slot
  localparam logic TAKES_SLOT = PIPE == STORE_PIPES - 1;

  // ==========================================================================
  // S1: address and alignment
  // ==========================================================================
  // A replay slot carries the address it computed before, so it skips the add
  logic   slot_s1;
  logic   valid_s1;
  logic   live_s1;
  vaddr_t address_s1;
  logic   misaligned_s1;

  assign slot_s1 = TAKES_SLOT & store_queue_store_pipe_slot_s1.valid;
  assign valid_s1 = slot_s1 | core_store_issue.valid;

  assign store_pipe_store_queue_index_s1 = slot_s1 ? store_queue_store_pipe_slot_s1.index
                                                   : core_store_issue.index;

  assign address_s1 = slot_s1 ? store_queue_store_pipe_slot_s1.address :
                                core_store_issue.base +
                                {{(VADDR_W - IMMEDIATE_W) {core_store_issue.immediate[IMMEDIATE_W-1]}},
                                 core_store_issue.immediate};

  assign misaligned_s1 = misaligned(store_queue_store_pipe_static_s1.size, address_s1[2:0]);

  assign live_s1 = valid_s1 & ~rob_killed(store_queue_store_pipe_static_s1.rob, core_kill);

  // ==========================================================================
  // S1 to S2
  // ==========================================================================
  // A misaligned store needs no translation and carries its exception on
  logic          valid_s2_q;
  sq_t           index_s2_q;
  store_static_t static_s2_q;
  vaddr_t        address_s2_q;
  logic          misaligned_s2_q;
  logic          request_valid_q;
  vaddr_t        request_address_q;
  size_e         request_size_q;

  assign store_pipe_memory_request_q.valid   = request_valid_q;
  assign store_pipe_memory_request_q.address = request_address_q;
  assign store_pipe_memory_request_q.size    = request_size_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s2_q        <= 1'b0;
      request_valid_q   <= 1'b0;
      request_address_q <= '0;
      request_size_q    <= SIZE_BYTE;
    end else begin
      valid_s2_q      <= live_s1;
      request_valid_q <= live_s1 & ~misaligned_s1;
      if (live_s1) begin
        request_address_q <= address_s1;
        request_size_q    <= store_queue_store_pipe_static_s1.size;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (live_s1) begin
      index_s2_q      <= store_pipe_store_queue_index_s1;
      static_s2_q     <= store_queue_store_pipe_static_s1;
      address_s2_q    <= address_s1;
      misaligned_s2_q <= misaligned_s1;
    end
  end

  // ==========================================================================
  // S2: translation response
  // ==========================================================================
  logic live_s2;

  assign live_s2 = valid_s2_q & ~rob_killed(static_s2_q.rob, core_kill);

  logic                valid_s3_q;
  sq_t                 index_s3_q;
  store_static_t       static_s3_q;
  vaddr_t              address_s3_q;
  logic                misaligned_s3_q;
  logic                answered_s3_q;
  translation_result_e result_s3_q;
  paddr_t              physical_s3_q;
  logic                io_s3_q;
  logic                refill_s3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s3_q <= 1'b0;
    end else begin
      valid_s3_q <= live_s2;
    end
  end

  // The refill of S2 travels along so that a store parking in S3 on a
  // refill that has just happened is woken
  always_ff @(posedge clk_i) begin
    if (live_s2) begin
      index_s3_q      <= index_s2_q;
      static_s3_q     <= static_s2_q;
      address_s3_q    <= address_s2_q;
      misaligned_s3_q <= misaligned_s2_q;
      answered_s3_q   <= memory_store_pipe_response_s2.valid;
      result_s3_q     <= memory_store_pipe_response_s2.result;
      physical_s3_q   <= memory_store_pipe_response_s2.address;
      io_s3_q         <= memory_store_pipe_response_s2.io;
      refill_s3_q     <= memory_wake.refill;
    end
  end

  // ==========================================================================
  // S3: address write and violation search
  // ==========================================================================
  // A store without an answer is parked like a TLB miss, so it is tried
  // again after the next refill instead of being lost
  logic       live_s3;
  logic       park_s3;
  exception_e exception_s3;
  byte_mask_t mask_s3;

  assign live_s3 = valid_s3_q & ~rob_killed(static_s3_q.rob, core_kill);

  always_comb begin
    park_s3      = 1'b0;
    exception_s3 = EXCEPTION_NONE;
    if (misaligned_s3_q) begin
      exception_s3 = EXCEPTION_MISALIGNED;
    end else if (!answered_s3_q) begin
      park_s3 = 1'b1;
    end else begin
      unique case (result_s3_q)
        TRANSLATION_HIT:          exception_s3 = EXCEPTION_NONE;
        TRANSLATION_MISS:         park_s3 = 1'b1;
        TRANSLATION_PAGE_FAULT:   exception_s3 = EXCEPTION_PAGE_FAULT;
        TRANSLATION_ACCESS_FAULT: exception_s3 = EXCEPTION_ACCESS_FAULT;
      endcase
    end
  end

  assign mask_s3 = size_mask(static_s3_q.size, address_s3_q[2:0]);

  always_comb begin
    store_pipe_store_queue_write_s3.valid           = live_s3;
    store_pipe_store_queue_write_s3.index           = index_s3_q;
    store_pipe_store_queue_write_s3.address_valid   = ~park_s3;
    store_pipe_store_queue_write_s3.physical        = physical_s3_q;
    store_pipe_store_queue_write_s3.virtual_address = address_s3_q;
    store_pipe_store_queue_write_s3.mask            = mask_s3;
    store_pipe_store_queue_write_s3.io              = io_s3_q;
    store_pipe_store_queue_write_s3.exception       = exception_s3;
    store_pipe_store_queue_write_s3.parked          = park_s3;
    store_pipe_store_queue_write_s3.woken           = park_s3 & (refill_s3_q | memory_wake.refill);
  end

  always_comb begin
    store_pipe_load_queue_search_s3.valid = live_s3 & ~park_s3 & (exception_s3 == EXCEPTION_NONE);
    store_pipe_load_queue_search_s3.word = physical_s3_q[PADDR_W-1:3];
    store_pipe_load_queue_search_s3.mask = mask_s3;
    store_pipe_load_queue_search_s3.boundary = static_s3_q.load_boundary;
    store_pipe_load_queue_search_s3.store = index_s3_q;
  end

  // ==========================================================================
  // S4: address completion
  // ==========================================================================
  // The completion waits one stage so that it leaves with the violation
  // replay of the same store and never before it
  logic       valid_s4_q;
  rob_t       rob_s4_q;
  exception_e exception_s4_q;
  vaddr_t     address_s4_q;
  logic       live_s4;

  assign live_s4 = valid_s4_q & ~rob_killed(rob_s4_q, core_kill);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_s4_q                <= 1'b0;
      store_pipe_csr_tlb_park_q <= 1'b0;
    end else begin
      valid_s4_q                <= live_s3 & ~park_s3;
      store_pipe_csr_tlb_park_q <= live_s3 & park_s3;
    end
  end

  always_ff @(posedge clk_i) begin
    if (live_s3 && !park_s3) begin
      rob_s4_q       <= static_s3_q.rob;
      exception_s4_q <= exception_s3;
      address_s4_q   <= address_s3_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      store_pipe_completion_q <= '0;
    end else begin
      store_pipe_completion_q.valid <= live_s4;
      if (live_s4) begin
        store_pipe_completion_q.rob       <= rob_s4_q;
        store_pipe_completion_q.exception <= exception_s4_q;
        store_pipe_completion_q.address   <= address_s4_q;
      end
    end
  end

endmodule : els_store_pipe
