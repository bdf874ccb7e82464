// ============================================================================
// ebr_boq_bank.sv : one bank of branch records
// ============================================================================

module ebr_boq_bank
  import ebr_config_pkg::*;
  import ebr_pkg::*;
#(
  parameter int unsigned BANK = 0
) (
  input logic clk_i,

  // Writes
  input tag_mask_t                     boq_bank_open_a,
  input branch_record_t                boq_bank_record_a,
  input tag_mask_t                     boq_bank_winner_r2,
  input logic                          resolve_bank_taken_r2,
  input pc_t                           resolve_bank_target_r2,
  input logic                          resolve_bank_early_r2,
  input logic           [RECORD_W-1:0] resolve_bank_record_r2,

  // Reads
  input  logic           [    PORTS-1:0][BOQ_ROW_W-1:0] boq_bank_resolve_row_r1,
  output branch_record_t [    PORTS-1:0]                bank_boq_resolve_record_r1,
  input  logic           [BOQ_ROW_W-1:0]                boq_bank_winner_row_r2,
  output branch_record_t                                bank_boq_winner_record_r2,
  input  logic           [BOQ_ROW_W-1:0]                boq_bank_early_row_e2,
  output branch_record_t                                bank_boq_early_record_e2,
  input  logic           [BOQ_ROW_W-1:0]                boq_bank_resolve_early_row_r2,
  output branch_record_t                                bank_boq_resolve_early_record_r2,

  // Oldest unresolved branch
  input  tag_mask_t boq_bank_oldest,
  output rob_t      bank_boq_oldest_rob
);

  // ==========================================================================
  // Rows of the bank
  // ==========================================================================
  // Entry e lies in bank e mod WIDTH at row e / WIDTH.
  logic [BOQ_ROWS-1:0] open_rows;
  logic [BOQ_ROWS-1:0] winner_rows;
  logic [BOQ_ROWS-1:0] oldest_rows;

  for (genvar row = 0; row < BOQ_ROWS; row++) begin : g_row
    assign open_rows[row]   = boq_bank_open_a[row*WIDTH+BANK];
    assign winner_rows[row] = boq_bank_winner_r2[row*WIDTH+BANK];
    assign oldest_rows[row] = boq_bank_oldest[row*WIDTH+BANK];
  end

  // ==========================================================================
  // Record rows
  // ==========================================================================
  branch_record_t record_q[BOQ_ROWS];

  always_ff @(posedge clk_i) begin
    for (int row = 0; row < BOQ_ROWS; row++) begin
      if (open_rows[row]) begin
        record_q[row] <= boq_bank_record_a;
      end else if (winner_rows[row]) begin
        record_q[row].current_taken  <= resolve_bank_taken_r2;
        record_q[row].current_target <= resolve_bank_target_r2;
        if (resolve_bank_early_r2) begin
          record_q[row].record <= resolve_bank_record_r2;
        end
      end
    end
  end

  // ==========================================================================
  // Read ports
  // ==========================================================================
  // The queue reads entries below TAGS only, so no row past the last one is
  // read and the rows need no guard.
  always_comb begin
    for (int port = 0; port < PORTS; port++) begin
      bank_boq_resolve_record_r1[port] = record_q[boq_bank_resolve_row_r1[port]];
    end
  end

  assign bank_boq_winner_record_r2        = record_q[boq_bank_winner_row_r2];
  assign bank_boq_early_record_e2         = record_q[boq_bank_early_row_e2];
  assign bank_boq_resolve_early_record_r2 = record_q[boq_bank_resolve_early_row_r2];

  // ROB index of the oldest unresolved branch, if the bank holds it
  always_comb begin
    bank_boq_oldest_rob = '0;
    for (int row = 0; row < BOQ_ROWS; row++) begin
      if (oldest_rows[row]) begin
        bank_boq_oldest_rob |= record_q[row].rob;
      end
    end
  end

endmodule : ebr_boq_bank
