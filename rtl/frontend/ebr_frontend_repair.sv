// ============================================================================
// ebr_frontend_repair.sv : fetch redirect after a recovery
// ============================================================================

module ebr_frontend_repair
  import ebr_config_pkg::*;
  import ebr_pkg::*;
(
  input  logic           clk_i,
  input  logic           rst_ni,

  // Recovery from the arbiter
  input  recovery_t      resolve_recovery_r2,
  input  branch_record_t boq_resolve_record_r2,

  // Fetch redirect
  output redirect_t      frontend_redirect_q
);

  // ==========================================================================
  // Next PC
  // ==========================================================================
  localparam int unsigned UPPER_PC_W = PC_W - 2;

  logic [UPPER_PC_W-1:0] upper_next_r2;
  pc_t                   fall_through_r2;
  pc_t                   redirect_pc_r2;

  // One incrementer from bit 2 up serves both instruction lengths, which keeps
  // the carry chain short behind the record read.
  always_comb begin
    upper_next_r2 = boq_resolve_record_r2.pc[PC_W-1:2] + UPPER_PC_W'(1);

    if (!boq_resolve_record_r2.compressed) begin
      fall_through_r2 = {upper_next_r2, boq_resolve_record_r2.pc[1:0]};
    end else if (!boq_resolve_record_r2.pc[1]) begin
      fall_through_r2 = {boq_resolve_record_r2.pc[PC_W-1:2], 1'b1, boq_resolve_record_r2.pc[0]};
    end else begin
      fall_through_r2 = {upper_next_r2, 1'b0, boq_resolve_record_r2.pc[0]};
    end

    redirect_pc_r2 = resolve_recovery_r2.taken ? resolve_recovery_r2.target : fall_through_r2;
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
