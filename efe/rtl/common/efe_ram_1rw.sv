// ============================================================================
// efe_ram_1rw.sv : single-port RAM wrapper
// ============================================================================

// An enabled cycle with write low is a read, and its data appears in the next
// cycle. Read data is undefined after a write or an idle cycle.

module efe_ram_1rw #(
  parameter  int unsigned DEPTH     = 256,
  parameter  int unsigned WIDTH     = 32,
  parameter  bit          MACROS    = 1'b0,
  localparam int unsigned ADDRESS_W = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
  input  logic                 clk_i,
  input  logic                 enable_i,
  input  logic                 write_i,
  input  logic [ADDRESS_W-1:0] address_i,
  input  logic [    WIDTH-1:0] write_data_i,
  output logic [    WIDTH-1:0] read_data_o
);

  logic read_enable;

  assign read_enable = enable_i & ~write_i;

  if (!MACROS) begin : g_flops

    // ========================================================================
    // Flop array
    // ========================================================================
    // The address of a read is registered and the array is read in the next
    // cycle, so the wide read mux stays out of the address cycle. No write
    // can come between the two, because the read cycle itself is not one.
    logic [       WIDTH-1:0]            memory_q       [DEPTH];
    logic [2**ADDRESS_W-1:0][WIDTH-1:0] memory_view;
    logic [   ADDRESS_W-1:0]            read_address_q;

    always_ff @(posedge clk_i) begin
      if (enable_i && write_i) begin
        memory_q[address_i] <= write_data_i;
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
      if (read_enable) begin
        read_address_q <= address_i;
      end
    end

    assign read_data_o = memory_view[read_address_q];

  end else begin : g_macros

    // ========================================================================
    // ASAP7 fakeram7 tiles, 256 words deep where the array allows
    // ========================================================================
    localparam int unsigned MACRO_DEPTH = (DEPTH >= 256) ? 256 : 64;
    localparam int unsigned MACRO_WIDTH = 256;
    localparam int unsigned MACRO_ADDRESS_W = $clog2(MACRO_DEPTH);
    localparam int unsigned COLUMNS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned FULL_ADDRESS_W = MACRO_ADDRESS_W + ROW_W;
    localparam int unsigned PADDED_WIDTH = COLUMNS * MACRO_WIDTH;

    logic [FULL_ADDRESS_W-1:0]                   address_full;
    logic [         ROW_W-1:0]                   row_select;
    logic [         ROW_W-1:0]                   read_row_q;
    logic [  PADDED_WIDTH-1:0]                   write_data_padded;
    logic [      2**ROW_W-1:0][PADDED_WIDTH-1:0] row_read_data;

    assign address_full      = FULL_ADDRESS_W'(address_i);
    assign row_select        = address_full[FULL_ADDRESS_W-1:MACRO_ADDRESS_W];
    assign write_data_padded = PADDED_WIDTH'(write_data_i);

    // Row of the last read
    always_ff @(posedge clk_i) begin
      if (read_enable) begin
        read_row_q <= row_select;
      end
    end

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      logic row_enable;

      assign row_enable = enable_i & (row_select == ROW_W'(row));

      for (genvar column = 0; column < COLUMNS; column++) begin : g_column
        if (MACRO_DEPTH == 256) begin : g_deep
          fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (row_enable),
            .we_in  (write_i),
            .addr_in(address_full[MACRO_ADDRESS_W-1:0]),
            .wd_in  (write_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_shallow
          fakeram7_64x256 u_macro (
            .clk    (clk_i),
            .ce_in  (row_enable),
            .we_in  (write_i),
            .addr_in(address_full[MACRO_ADDRESS_W-1:0]),
            .wd_in  (write_data_padded[column*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (row_read_data[row][column*MACRO_WIDTH+:MACRO_WIDTH])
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

endmodule : efe_ram_1rw
