// ============================================================================
// fakeram7_64x256.sv : simulation model of the 64x256 single-port RAM
// ============================================================================

module fakeram7_64x256 (
  input  logic        clk,
  input  logic        ce_in,
  input  logic        we_in,
  input  logic [5:0]  addr_in,
  input  logic [255:0] wd_in,
  output logic [255:0] rd_out
);

  localparam int unsigned WORDS = 64;
  localparam int unsigned BITS  = 256;

  logic [BITS-1:0] memory [WORDS];

  // An unknown control spoils the whole array, as a real write could land
  // anywhere. Data is driven unknown after any cycle that is not a read.
  always @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && ($isunknown(we_in) || $isunknown(addr_in)))) begin
      for (int word = 0; word < WORDS; word++) begin
        memory[word] <= 'x;
      end
      rd_out <= 'x;
    end else if (ce_in && we_in) begin
      memory[addr_in] <= wd_in;
      rd_out          <= 'x;
    end else if (ce_in) begin
      rd_out <= memory[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule : fakeram7_64x256
