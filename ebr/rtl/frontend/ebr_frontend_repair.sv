// ============================================================================
// ebr_frontend_repair.sv : fetch redirect after a recovery
// ============================================================================

module ebr_frontend_repair
  import ebr_config_pkg::*;
  import ebr_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Recovery from the arbiter
  input recovery_t                resolve_recovery_r2,
  input logic           [PORTS:0] resolve_winner_onehot_r2,
  input pc_t            [PORTS:0] resolve_frontend_pc_r2,
  input logic           [PORTS:0] resolve_frontend_compressed_r2,
  input branch_record_t           boq_resolve_record_r2,

  // Fetch redirect
  output redirect_t frontend_redirect_q
);

  // ==========================================================================
  // Next PC per leaf
  // ==========================================================================
  localparam int unsigned UPPER_PC_W = PC_W - 2;
  localparam int unsigned LEAVES = PORTS + 1;

  pc_t [LEAVES-1:0] fall_through_r2;
  pc_t              winner_fall_through_r2;
  pc_t              redirect_pc_r2;

  // Each leaf of the oldest select (the ports, then the early candidate) has
  // its fall-through added from its own PC while the select runs, and the
  // winner's is picked afterwards. One incrementer from bit 2 up serves both
  // instruction lengths.
  // The carries come from a log-depth prefix of trailing ones, because
  // synthesis otherwise builds a ripple chain along the 62 upper bits.
  function automatic logic [UPPER_PC_W-1:0] increment(input logic [UPPER_PC_W-1:0] value);
    logic [UPPER_PC_W-1:0] ones;
    ones = value;
    for (int span = 1; span < UPPER_PC_W; span *= 2) begin
      for (int bit_index = UPPER_PC_W - 1; bit_index >= span; bit_index--) begin
        ones[bit_index] = ones[bit_index] & ones[bit_index-span];
      end
    end
    return value ^ {ones[UPPER_PC_W-2:0], 1'b1};
  endfunction

  always_comb begin
    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      logic [UPPER_PC_W-1:0] upper_next;
      pc_t                   pc;

      pc         = resolve_frontend_pc_r2[leaf];
      upper_next = increment(pc[PC_W-1:2]);

      if (!resolve_frontend_compressed_r2[leaf]) begin
        fall_through_r2[leaf] = {upper_next, pc[1:0]};
      end else if (!pc[1]) begin
        fall_through_r2[leaf] = {pc[PC_W-1:2], 1'b1, pc[0]};
      end else begin
        fall_through_r2[leaf] = {upper_next, 1'b0, pc[0]};
      end
    end
  end

  always_comb begin
    winner_fall_through_r2 = '0;
    for (int leaf = 0; leaf < LEAVES; leaf++) begin
      winner_fall_through_r2 |= fall_through_r2[leaf] & {PC_W{resolve_winner_onehot_r2[leaf]}};
    end

    redirect_pc_r2 = resolve_recovery_r2.taken ? resolve_recovery_r2.target
                                               : winner_fall_through_r2;
  end

  // ==========================================================================
  // Redirect register
  // ==========================================================================
  // The payload is reset as well as the valid bit, so every redirect output
  // is known from the first cycle after reset.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frontend_redirect_q <= '0;
    end else begin
      frontend_redirect_q.valid <= resolve_recovery_r2.valid;
      if (resolve_recovery_r2.valid) begin
        frontend_redirect_q.pc       <= redirect_pc_r2;
        frontend_redirect_q.frontend <= boq_resolve_record_r2.frontend;
        frontend_redirect_q.kind     <= boq_resolve_record_r2.kind;
        frontend_redirect_q.taken    <= resolve_recovery_r2.taken;
      end
    end
  end

endmodule : ebr_frontend_repair
