// ============================================================================
// efe_decode.sv : F4 decode of aligned instructions into micro-ops
// ============================================================================

module efe_decode
  import efe_config_pkg::*;
  import efe_pkg::*;
  import efe_fetch_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Aligned instructions from F3
  input aligned_chunk_t fetch_decode_chunk_i,

  // Kill and hold
  input kill_t ftq_kill_i,
  input logic  queue_build_hold_i,

  // Micro-ops to the branch check and the fill buffer
  output uop_chunk_t decode_queue_chunk_o
);

  // ==========================================================================
  // Slot decoders
  // ==========================================================================
  // The faulting micro-op is the last valid slot of a faulting chunk.
  logic [WIDTH-1:0] slot_fault_f4;
  uop_t [WIDTH-1:0] uop_f4;

  always_comb begin
    for (int slot = 0; slot < WIDTH; slot++) begin
      slot_fault_f4[slot] = (fetch_decode_chunk_i.fault != FAULT_NONE) &
                            fetch_decode_chunk_i.slot_valid[slot];
      if (slot + 1 < WIDTH) begin
        slot_fault_f4[slot] = slot_fault_f4[slot] & ~fetch_decode_chunk_i.slot_valid[slot+1];
      end
    end
  end

  for (genvar slot = 0; slot < WIDTH; slot++) begin : g_slot
    efe_decode_slot u_slot (
      .instruction_i(fetch_decode_chunk_i.instruction[slot]),
      .offset_i     (fetch_decode_chunk_i.offset[slot]),
      .fault_i      (slot_fault_f4[slot]),
      .uop_o        (uop_f4[slot])
    );
  end

  // ==========================================================================
  // Output register
  // ==========================================================================
  logic       chunk_valid_q;
  uop_chunk_t chunk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chunk_valid_q <= 1'b0;
    end else if (ftq_kill_i.valid) begin
      chunk_valid_q <= 1'b0;
    end else if (!queue_build_hold_i) begin
      chunk_valid_q <= fetch_decode_chunk_i.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!queue_build_hold_i) begin
      chunk_q.valid       <= 1'b1;
      chunk_q.pointer     <= fetch_decode_chunk_i.pointer;
      chunk_q.slot_valid  <= fetch_decode_chunk_i.slot_valid;
      chunk_q.uop         <= uop_f4;
      chunk_q.last        <= fetch_decode_chunk_i.last;
      chunk_q.end_address <= fetch_decode_chunk_i.end_address;
      chunk_q.fault       <= fetch_decode_chunk_i.fault;
      chunk_q.fault_value <= fetch_decode_chunk_i.fault_value;
    end
  end

  always_comb begin
    decode_queue_chunk_o       = chunk_q;
    decode_queue_chunk_o.valid = chunk_valid_q;
  end

endmodule : efe_decode
