// ============================================================================
// efe_target.sv : return stack and indirect-target table
// ============================================================================

module efe_target
  import efe_config_pkg::*;
  import efe_pkg::*;
  import efe_predict_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Return stack state before the block in P2
  output vpc_t                     ras_top_o,
  output logic [RAS_POINTER_W-1:0] ras_pointer_o,
  output logic [  RAS_DEPTH_W-1:0] ras_depth_o,

  // Push or pop of the block leaving P2
  input logic ras_push_i,
  input logic ras_pop_i,
  input vpc_t ras_push_address_i,

  // Repair from a restart, then the named instruction's push or pop
  input logic                     ras_restore_i,
  input logic [RAS_POINTER_W-1:0] ras_restore_pointer_i,
  input vpc_t                     ras_restore_top_i,
  input logic [  RAS_DEPTH_W-1:0] ras_restore_depth_i,
  input logic                     ras_restore_push_i,
  input logic                     ras_restore_pop_i,
  input vpc_t                     ras_restore_push_address_i,

  // Indirect lookup of the block in P0, result in P2
  input  logic                        advance_i,
  input  vpc_t                        lookup_pc_p0_i,
  input  logic [  PATH_HISTORY_W-1:0] lookup_path_p0_i,
  output logic                        indirect_valid_p2_o,
  output vpc_t                        indirect_target_p2_o,
  output logic [INDIRECT_INDEX_W-1:0] indirect_index_p2_o,

  // Training and clear walk
  input logic                                   indirect_write_i,
  input logic            [INDIRECT_INDEX_W-1:0] indirect_write_index_i,
  input indirect_entry_t                        indirect_write_entry_i
);

  localparam int unsigned INDIRECT_W = $bits(indirect_entry_t);
  localparam bit INDIRECT_MACROS = MACROS && (INDIRECT_ENTRIES * INDIRECT_W > 4096);
  localparam int unsigned PATH_PIECES = (PATH_HISTORY_W + INDIRECT_INDEX_W - 1) / INDIRECT_INDEX_W;
  localparam int unsigned PATH_PADDED_W = PATH_PIECES * INDIRECT_INDEX_W;

  // ==========================================================================
  // Return stack
  // ==========================================================================
  vpc_t [RAS_ENTRIES-1:0] stack_q;
  logic [RAS_INDEX_W-1:0] pointer_q;
  logic [RAS_DEPTH_W-1:0] depth_q;

  logic [RAS_INDEX_W-1:0] base_pointer;
  logic [RAS_DEPTH_W-1:0] base_depth;
  logic                   push;
  logic                   pop;
  vpc_t                   push_address;
  logic [RAS_INDEX_W-1:0] pointer_d;
  logic [RAS_DEPTH_W-1:0] depth_d;

  assign base_pointer = ras_restore_i ? ras_restore_pointer_i[RAS_INDEX_W-1:0] : pointer_q;
  assign base_depth   = ras_restore_i ? ras_restore_depth_i : depth_q;
  assign push         = ras_restore_i ? ras_restore_push_i : ras_push_i;
  assign pop          = ras_restore_i ? ras_restore_pop_i : ras_pop_i;
  assign push_address = ras_restore_i ? ras_restore_push_address_i : ras_push_address_i;

  always_comb begin
    pointer_d = base_pointer;
    depth_d   = base_depth;
    if (push) begin
      pointer_d = base_pointer + 1'b1;
      if (base_depth != RAS_DEPTH_W'(RAS_ENTRIES)) begin
        depth_d = base_depth + 1'b1;
      end
    end else if (pop) begin
      pointer_d = base_pointer - 1'b1;
      if (base_depth != '0) begin
        depth_d = base_depth - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= '0;
      depth_q   <= '0;
    end else if (ras_restore_i || push || pop) begin
      pointer_q <= pointer_d;
      depth_q   <= depth_d;
    end
  end

  // The repaired top entry and a push above it can land in one cycle. The
  // entries are reset because the top entry leaves with every branch record.
  for (genvar entry = 0; entry < RAS_ENTRIES; entry++) begin : g_entry
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        stack_q[entry] <= '0;
      end else if (push && (pointer_d == RAS_INDEX_W'(entry))) begin
        stack_q[entry] <= push_address;
      end else if (ras_restore_i && (base_pointer == RAS_INDEX_W'(entry))) begin
        stack_q[entry] <= ras_restore_top_i;
      end
    end
  end

  assign ras_top_o     = stack_q[pointer_q];
  assign ras_pointer_o = RAS_POINTER_W'(pointer_q);
  assign ras_depth_o   = depth_q;

  // ==========================================================================
  // Indirect index
  // ==========================================================================
  logic [INDIRECT_INDEX_W-1:0] index_p0;
  logic [INDIRECT_INDEX_W-1:0] index_p1_q;
  logic [INDIRECT_INDEX_W-1:0] read_index;

  always_comb begin
    logic [PATH_PADDED_W-1:0] path_padded;

    path_padded = PATH_PADDED_W'(lookup_path_p0_i);
    index_p0    = lookup_pc_p0_i.address[INDIRECT_INDEX_W:1];
    for (int piece = 0; piece < PATH_PIECES; piece++) begin
      index_p0 = index_p0 ^ path_padded[piece*INDIRECT_INDEX_W+:INDIRECT_INDEX_W];
    end
  end

  // A held pipeline reads the P1 block's row again
  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      index_p1_q <= index_p0;
    end
  end

  assign read_index = advance_i ? index_p0 : index_p1_q;

  // ==========================================================================
  // Indirect table
  // ==========================================================================
  indirect_entry_t read_entry;
  logic            collision;

  efe_ram_1r1w #(
    .DEPTH (INDIRECT_ENTRIES),
    .WIDTH (INDIRECT_W),
    .MACROS(INDIRECT_MACROS)
  ) u_indirect (
    .clk_i          (clk_i),
    .read_enable_i  (1'b1),
    .read_address_i (read_index),
    .read_data_o    (read_entry),
    .write_enable_i (indirect_write_i),
    .write_address_i(indirect_write_index_i),
    .write_data_i   (indirect_write_entry_i)
  );

  // A read of the row written in the same cycle takes the written row. The
  // rows are compared a cycle later, off the restart path into the read
  // address.
  logic                                   write_q;
  logic            [INDIRECT_INDEX_W-1:0] write_index_q;
  logic            [INDIRECT_INDEX_W-1:0] read_index_q;
  indirect_entry_t                        write_entry_q;
  indirect_entry_t                        entry_p1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else begin
      write_q <= indirect_write_i;
    end
  end

  always_ff @(posedge clk_i) begin
    write_index_q <= indirect_write_index_i;
    write_entry_q <= indirect_write_entry_i;
    read_index_q  <= read_index;
  end

  assign collision = write_q && (write_index_q == read_index_q);
  assign entry_p1  = collision ? write_entry_q : read_entry;

  // ==========================================================================
  // P2 registers
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      indirect_valid_p2_o  <= entry_p1.valid;
      indirect_target_p2_o <= entry_p1.target;
      indirect_index_p2_o  <= index_p1_q;
    end
  end

endmodule : efe_target
