// ============================================================================
// efe_reset_sync.sv : reset release synchronizer
// ============================================================================

module efe_reset_sync #(
  parameter int unsigned COPIES = 1
) (
  input  logic              clk_i,
  input  logic              rst_ni,
  output logic              rst_sync_no,
  output logic [COPIES-1:0] rst_copy_no
);

  localparam int unsigned STAGES = 2;

  logic [STAGES-1:0] sync_q;
  logic [COPIES-1:0] copy_q;

  // Assert at once, release after two clock edges
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[STAGES-2:0], 1'b1};
    end
  end

  // Copies of the last stage, each a flop of its own, for outputs that must
  // leave reset in the same cycle as the block without hanging on the reset
  // tree. They sample the same first stage as the last stage does.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      copy_q <= '0;
    end else begin
      copy_q <= {COPIES{sync_q[STAGES-2]}};
    end
  end

  assign rst_sync_no = sync_q[STAGES-1];
  assign rst_copy_no = copy_q;

endmodule : efe_reset_sync
