// ============================================================================
// efe_btb.sv : block target buffer
// ============================================================================

module efe_btb
  import efe_config_pkg::*;
  import efe_pkg::*;
  import efe_predict_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Lookup of the block in P0, result in P2
  input  logic                         advance_i,
  input  vpc_t                         lookup_pc_p0_i,
  output logic                         btb_hit_p2_o,
  output logic      [   BTB_WAY_W-1:0] btb_way_p2_o,
  output logic      [   BTB_SET_W-1:0] btb_set_p2_o,
  output btb_slot_t [BRANCH_SLOTS-1:0] btb_slot_p2_o,

  // Training and clear walk
  input logic                       write_i,
  input logic       [ BTB_WAYS-1:0] write_way_mask_i,
  input logic       [BTB_SET_W-1:0] write_set_i,
  input logic                       write_allocate_i,
  input btb_entry_t                 write_entry_i
);

  localparam int unsigned ENTRY_W = $bits(btb_entry_t);
  localparam bit ENTRY_MACROS = MACROS && (BTB_SETS * ENTRY_W > 4096);

  // ==========================================================================
  // P0 set and tag
  // ==========================================================================
  logic [BTB_SET_W-1:0] set_p0;
  logic [BTB_TAG_W-1:0] tag_p0;

  if (BTB_SETS > 1) begin : g_set
    assign set_p0 = lookup_pc_p0_i.address[WINDOW_SHIFT+:BTB_SET_W];
  end else begin : g_single_set
    assign set_p0 = '0;
  end

  assign tag_p0 = {
    lookup_pc_p0_i.address[WINDOW_SHIFT-1:1],
    lookup_pc_p0_i.address[WINDOW_SHIFT+BTB_SET_W+:BTB_TAG_HIGH_W]
  };

  // ==========================================================================
  // P1 address registers
  // ==========================================================================
  // A held pipeline reads the P1 block's set again
  logic [BTB_SET_W-1:0] set_p1_q;
  logic [BTB_TAG_W-1:0] tag_p1_q;
  logic [BTB_SET_W-1:0] read_set;

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      set_p1_q <= set_p0;
      tag_p1_q <= tag_p0;
    end
  end

  assign read_set = advance_i ? set_p0 : set_p1_q;

  // ==========================================================================
  // Ways
  // ==========================================================================
  btb_entry_t [ BTB_WAYS-1:0] read_entry;
  logic       [ BTB_WAYS-1:0] way_write_q;
  logic       [ BTB_WAYS-1:0] collision;
  logic       [BTB_SET_W-1:0] read_set_q;
  logic       [BTB_SET_W-1:0] write_set_q;
  btb_entry_t                 write_entry_q;
  btb_entry_t [ BTB_WAYS-1:0] way_entry;

  for (genvar way = 0; way < BTB_WAYS; way++) begin : g_way
    logic way_write;

    assign way_write = write_i & write_way_mask_i[way];

    efe_ram_1r1w #(
      .DEPTH (BTB_SETS),
      .WIDTH (ENTRY_W),
      .MACROS(ENTRY_MACROS)
    ) u_entries (
      .clk_i          (clk_i),
      .read_enable_i  (1'b1),
      .read_address_i (read_set),
      .read_data_o    (read_entry[way]),
      .write_enable_i (way_write),
      .write_address_i(write_set_i),
      .write_data_i   (write_entry_i)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        way_write_q[way] <= 1'b0;
      end else begin
        way_write_q[way] <= way_write;
      end
    end
  end

  // A read of the set written in the same cycle takes the written entry. The
  // sets are compared a cycle later, off the restart path into the read
  // address.
  always_ff @(posedge clk_i) begin
    read_set_q    <= read_set;
    write_set_q   <= write_set_i;
    write_entry_q <= write_entry_i;
  end

  assign collision = way_write_q & {BTB_WAYS{read_set_q == write_set_q}};

  for (genvar way = 0; way < BTB_WAYS; way++) begin : g_bypass
    assign way_entry[way] = collision[way] ? write_entry_q : read_entry[way];
  end

  // ==========================================================================
  // Round-robin way of each set
  // ==========================================================================
  logic [BTB_SETS-1:0][BTB_WAY_W-1:0] round_robin_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_robin_q <= '0;
    end else if (write_i && write_allocate_i) begin
      round_robin_q[write_set_i] <= round_robin_q[write_set_i] + 1'b1;
    end
  end

  // ==========================================================================
  // P1 tag compare and victim
  // ==========================================================================
  logic                       hit_p1;
  logic       [BTB_WAY_W-1:0] way_p1;
  btb_entry_t                 hit_entry_p1;
  logic       [ BTB_WAYS-1:0] way_valid_p1;
  logic       [ BTB_WAYS-1:0] way_hit_p1;

  always_comb begin
    logic free_found;

    free_found = 1'b0;
    for (int way = 0; way < BTB_WAYS; way++) begin
      way_valid_p1[way] = way_entry[way].valid;
      way_hit_p1[way]   = way_valid_p1[way] && (way_entry[way].tag == tag_p1_q);
    end

    // Lowest hitting way
    hit_p1       = 1'b0;
    way_p1       = round_robin_q[set_p1_q];
    hit_entry_p1 = '0;
    for (int way = BTB_WAYS - 1; way >= 0; way--) begin
      if (way_hit_p1[way]) begin
        hit_p1       = 1'b1;
        way_p1       = BTB_WAY_W'(way);
        hit_entry_p1 = way_entry[way];
      end
    end

    // Lowest free way, else the round-robin way
    if (!hit_p1) begin
      for (int way = 0; way < BTB_WAYS; way++) begin
        if (!way_valid_p1[way] && !free_found) begin
          free_found = 1'b1;
          way_p1     = BTB_WAY_W'(way);
        end
      end
    end
  end

  // ==========================================================================
  // P2 registers
  // ==========================================================================
  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      btb_hit_p2_o  <= hit_p1;
      btb_way_p2_o  <= way_p1;
      btb_set_p2_o  <= set_p1_q;
      btb_slot_p2_o <= hit_entry_p1.slot;
    end
  end

endmodule : efe_btb
