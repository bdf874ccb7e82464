// ============================================================================
// efe_fetch_align.sv : F3 alignment of instructions into slots
// ============================================================================

module efe_fetch_align
  import efe_config_pkg::*;
  import efe_pkg::*;
  import efe_fetch_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Boundary pass from F2
  input  boundary_pass_t fetch_align_pass_i,
  output logic           align_fetch_ready_o,

  // Kill and hold
  input logic kill_i,
  input logic queue_build_hold_i,

  // Aligned instructions to decode
  output aligned_chunk_t align_decode_chunk_o
);

  localparam int unsigned RANK_W = $clog2(WINDOW_HALVES + 1);

  typedef logic [RANK_W-1:0] rank_t;

  // ==========================================================================
  // Pass register
  // ==========================================================================
  logic                         pass_valid_q;
  boundary_pass_t               pass_q;

  // ==========================================================================
  // Slot selection
  // ==========================================================================
  // Every start is ranked by the starts below it, so each slot picks its
  // half-word with one compare and no chain from slot to slot.
  logic           [LAST_HALF:0] long_f3;
  rank_t                        rank_f3      [WINDOW_HALVES];
  logic           [LAST_HALF:0] take_f3;
  logic           [LAST_HALF:0] remaining_f3;
  logic           [LAST_HALF:0] final_f3;
  logic           [LAST_HALF:0] slot_hot_f3  [        WIDTH];
  logic                         done_f3;
  half_count_t                  end_half_f3;
  aligned_chunk_t               chunk_f3;

  always_comb begin
    for (int half = 0; half < WINDOW_HALVES; half++) begin
      long_f3[half] = (pass_q.halves[half][1:0] == 2'b11);
      rank_f3[half] =
        rank_t'($countones(pass_q.mask & ((WINDOW_HALVES'(1) << half) - WINDOW_HALVES'(1))));
      take_f3[half] = pass_q.mask[half] & (rank_f3[half] < rank_t'(WIDTH));
    end
    remaining_f3 = pass_q.mask & ~take_f3;
    done_f3      = (remaining_f3 == '0);
    for (int slot = 0; slot < WIDTH; slot++) begin
      for (int half = 0; half < WINDOW_HALVES; half++) begin
        slot_hot_f3[slot][half] = pass_q.mask[half] & (rank_f3[half] == rank_t'(slot));
      end
    end
  end

  // End of the chunk
  // An empty pass belongs to a block whose start lies past its last admitted
  // offset, and ends where it starts.
  always_comb begin
    end_half_f3 = half_count_t'(pass_q.start_offset);
    for (int half = 0; half < WINDOW_HALVES; half++) begin
      final_f3[half] = take_f3[half] & ((take_f3 >> (half + 1)) == '0);
      if (final_f3[half]) begin
        end_half_f3 = half_count_t'(half) + (long_f3[half] ? half_count_t'(2) : half_count_t'(1));
      end
    end
  end

  // Chunk
  always_comb begin
    chunk_f3             = '0;
    chunk_f3.valid       = pass_valid_q;
    chunk_f3.pointer     = pass_q.pointer;
    chunk_f3.last        = done_f3 & ~pass_q.continues;
    chunk_f3.end_address = window_position(pass_q.window, pass_q.window_next, end_half_f3);
    if (done_f3) begin
      chunk_f3.fault       = pass_q.fault;
      chunk_f3.fault_value = pass_q.fault_value;
    end
    for (int slot = 0; slot < WIDTH; slot++) begin
      chunk_f3.slot_valid[slot] = |slot_hot_f3[slot];
      for (int half = 0; half < WINDOW_HALVES; half++) begin
        if (slot_hot_f3[slot][half]) begin
          chunk_f3.instruction[slot] = {
            long_f3[half] ? pass_q.halves[half+1] : half_t'(0), pass_q.halves[half]
          };
          chunk_f3.offset[slot] = offset_t'(half);
        end
      end
    end
  end

  // ==========================================================================
  // Registers
  // ==========================================================================
  logic           chunk_valid_q;
  aligned_chunk_t chunk_q;

  assign align_fetch_ready_o = ~queue_build_hold_i & (~pass_valid_q | done_f3);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_valid_q  <= 1'b0;
      chunk_valid_q <= 1'b0;
    end else if (kill_i) begin
      pass_valid_q  <= 1'b0;
      chunk_valid_q <= 1'b0;
    end else if (!queue_build_hold_i) begin
      chunk_valid_q <= pass_valid_q;
      if (align_fetch_ready_o) begin
        pass_valid_q <= fetch_align_pass_i.valid;
      end
    end
  end

  // Pass payload
  // A pass that takes another cycle keeps its starts beyond this chunk.
  always_ff @(posedge clk_i) begin
    if (!queue_build_hold_i) begin
      if (align_fetch_ready_o) begin
        pass_q <= fetch_align_pass_i;
      end else begin
        pass_q.mask <= remaining_f3;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!queue_build_hold_i) begin
      chunk_q <= chunk_f3;
    end
  end

  always_comb begin
    align_decode_chunk_o       = chunk_q;
    align_decode_chunk_o.valid = chunk_valid_q;
  end

endmodule : efe_fetch_align
