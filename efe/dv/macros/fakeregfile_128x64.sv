// ============================================================================
// fakeregfile_128x64.sv : simulation model of the 128x64 register file
// ============================================================================

module fakeregfile_128x64 (
  input  logic        rclk,
  input  logic        ren_in,
  input  logic [6:0]  raddr_in,
  output logic [63:0] rdata_out,
  input  logic        wclk,
  input  logic        wen_in,
  input  logic [6:0]  waddr_in,
  input  logic [63:0] wdata_in,
  input  logic [63:0] wmask_in
);

  localparam int unsigned WORDS = 128;
  localparam int unsigned BITS  = 64;

  logic [BITS-1:0] memory [WORDS];

  // ==========================================================================
  // Write port
  // ==========================================================================
  // An unknown enable or address spoils the whole array, as a real write
  // could land anywhere.
  always @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      for (int word = 0; word < WORDS; word++) begin
        memory[word] <= 'x;
      end
    end else if (wen_in) begin
      memory[waddr_in] <= (memory[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // ==========================================================================
  // Read port
  // ==========================================================================
  // Data is driven unknown after a cycle without a read and after a read of
  // the word being written, so a user that relies on either shows up in a
  // four-state simulation.
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && !(wen_in !== 1'b0 && waddr_in == raddr_in)) begin
      rdata_out <= memory[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule : fakeregfile_128x64
