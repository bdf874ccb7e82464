// ============================================================================
// efe_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

// Read data appears in the cycle after a read enable and is undefined in
// every other cycle. A read of the address written in the same cycle returns
// undefined data, which the caller must discard.

module efe_ram_1r1w #(
  parameter  int unsigned DEPTH     = 32,
  parameter  int unsigned WIDTH     = 46,
  parameter  bit          MACROS    = 1'b0,
  localparam int unsigned ADDRESS_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input logic clk_i,

  // Read port
  input  logic                 read_enable_i,
  input  logic [ADDRESS_W-1:0] read_address_i,
  output logic [    WIDTH-1:0] read_data_o,

  // Write port
  input logic                 write_enable_i,
  input logic [ADDRESS_W-1:0] write_address_i,
  input logic [    WIDTH-1:0] write_data_i
);

  if (!MACROS) begin : g_flops

    // ========================================================================
    // Flop array
    // ========================================================================
    logic [       WIDTH-1:0]            memory_q    [DEPTH];
    logic [2**ADDRESS_W-1:0][WIDTH-1:0] memory_view;
    logic [       WIDTH-1:0]            read_data_q;

    always_ff @(posedge clk_i) begin
      if (write_enable_i) begin
        memory_q[write_address_i] <= write_data_i;
      end
    end

    // Addresses past the last word read zero instead of running off the array
    for (genvar word = 0; word < 2 ** ADDRESS_W; word++) begin : g_view
      if (word < DEPTH) begin : g_word
        assign memory_view[word] = memory_q[word];
      end else begin : g_pad
        assign memory_view[word] = '0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (read_enable_i) begin
        read_data_q <= memory_view[read_address_i];
      end
    end

    assign read_data_o = read_data_q;

  end else begin : g_macros

    // ========================================================================
    // ASAP7 fakeregfile tiles, 128 words deep where the array allows
    // ========================================================================
    localparam int unsigned MACRO_DEPTH = (DEPTH >= 128) ? 128 : 64;
    localparam int unsigned MACRO_WIDTH = 64;
    localparam int unsigned MACRO_ADDRESS_W = $clog2(MACRO_DEPTH);
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned FULL_ADDRESS_W = MACRO_ADDRESS_W + ROW_W;
    localparam int unsigned PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

    logic [FULL_ADDRESS_W-1:0]                   read_address_full;
    logic [FULL_ADDRESS_W-1:0]                   write_address_full;
    logic [         ROW_W-1:0]                   read_row;
    logic [         ROW_W-1:0]                   write_row;
    logic [         ROW_W-1:0]                   read_row_q;
    logic [  PADDED_WIDTH-1:0]                   write_data_padded;
    logic [      2**ROW_W-1:0][PADDED_WIDTH-1:0] row_read_data;

    assign read_address_full  = FULL_ADDRESS_W'(read_address_i);
    assign write_address_full = FULL_ADDRESS_W'(write_address_i);
    assign read_row           = read_address_full[FULL_ADDRESS_W-1:MACRO_ADDRESS_W];
    assign write_row          = write_address_full[FULL_ADDRESS_W-1:MACRO_ADDRESS_W];
    assign write_data_padded  = PADDED_WIDTH'(write_data_i);

    // Row of the last read
    always_ff @(posedge clk_i) begin
      if (read_enable_i) begin
        read_row_q <= read_row;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_read_enable;
      logic row_write_enable;

      assign row_read_enable  = read_enable_i & (read_row == ROW_W'(row));
      assign row_write_enable = write_enable_i & (write_row == ROW_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MACRO_DEPTH == 128) begin : g_deep
          fakeregfile_128x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (row_read_enable),
            .raddr_in (read_address_full[MACRO_ADDRESS_W-1:0]),
            .rdata_out(row_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk     (clk_i),
            .wen_in   (row_write_enable),
            .waddr_in (write_address_full[MACRO_ADDRESS_W-1:0]),
            .wdata_in (write_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end else begin : g_shallow
          fakeregfile_64x64 u_macro (
            .rclk     (clk_i),
            .ren_in   (row_read_enable),
            .raddr_in (read_address_full[MACRO_ADDRESS_W-1:0]),
            .rdata_out(row_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wclk     (clk_i),
            .wen_in   (row_write_enable),
            .waddr_in (write_address_full[MACRO_ADDRESS_W-1:0]),
            .wdata_in (write_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .wmask_in ({MACRO_WIDTH{1'b1}})
          );
        end
      end
    end

    assign read_data_o = row_read_data[read_row_q][WIDTH-1:0];

    // Row numbers past the last row read zero
    for (genvar row = ROWS; row < 2 ** ROW_W; row++) begin : g_empty_row
      assign row_read_data[row] = '0;
    end

    // Padding bits of the last column
    if (PADDED_WIDTH > WIDTH) begin : g_padding
      logic unused_padding;
      always_comb begin
        unused_padding = 1'b0;
        for (int row = 0; row < ROWS; row++) begin
          unused_padding ^= ^row_read_data[row][PADDED_WIDTH-1:WIDTH];
        end
      end
    end

  end

endmodule : efe_ram_1r1w
