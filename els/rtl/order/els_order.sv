// ============================================================================
// els_order.sv : replay pick, line-loss binding and load-wait table
// ============================================================================

module els_order
  import els_config_pkg::*;
  import els_pkg::*;
  import els_load_queue_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Load-wait table read at dispatch
  input  allocation_t [WIDTH-1:0] dispatch_allocation_a,
  output logic        [WIDTH-1:0] order_load_queue_wait_a,

  // Candidate masks
  input lq_mask_t       [STORE_PIPES-1:0] load_queue_order_violation_s4,
  input loss_snapshot_t                   load_queue_order_loss_c1,

  // Load queue order and entry fields
  input lq_t                               load_queue_head_q,
  input rob_t     [LOAD_QUEUE_ENTRIES-1:0] load_queue_rob_q,
  input pc_hash_t [LOAD_QUEUE_ENTRIES-1:0] load_queue_pc_hash_q,

  // Replay and commit limit clamp
  output replay_t  order_replay_q,
  output lq_mask_t order_load_queue_hold_q,

  // Kill, line loss and configuration
  input kill_t      core_kill,
  input line_loss_t memory_line_loss,
  input config_t    csr_config_q,

  // Statistics
  output logic order_csr_violation_q,
  output logic order_csr_ordering_q,
  output logic order_csr_line_loss_q
);

  // ==========================================================================
  // Kill compare
  // ==========================================================================
  // Every stage drops the entries that a kill of its own cycle squashes, so
  // a pick never names a load that is already gone.
  lq_mask_t entry_killed;

  always_comb begin
    for (int entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
      entry_killed[entry] = rob_killed(load_queue_rob_q[entry], core_kill);
    end
  end

  // ==========================================================================
  // Line loss, cycle c+1
  // ==========================================================================
  // The performed loads of the line that have an ordering predecessor are
  // those behind the oldest predecessor in queue order.
  lq_mask_t behind_predecessor;
  lq_mask_t loss_mask_d;
  lq_mask_t loss_mask_q;

  assign behind_predecessor = lq_any_older(
    load_queue_order_loss_c1.predecessor, load_queue_head_q.index
  );
  assign loss_mask_d = load_queue_order_loss_c1.valid ?
                       (load_queue_order_loss_c1.performed_match & behind_predecessor &
                        ~entry_killed) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loss_mask_q <= '0;
    end else begin
      loss_mask_q <= loss_mask_d;
    end
  end

  // ==========================================================================
  // Replay pick, S4 and c+2
  // ==========================================================================
  // Every violation mask and the line-loss mask meet in one pick in queue
  // order. While a replay is outstanding only loads older than it compete.
  logic     outstanding_q;
  lq_t      outstanding_index_q;
  rob_t     outstanding_rob_q;
  lq_mask_t outstanding_mask_q;
  lq_mask_t violation_any;
  lq_mask_t candidates;
  lq_mask_t pick;
  logic     pick_valid;
  rob_t     pick_rob;
  pc_hash_t pick_pc_hash;
  logic     pick_violation;

  always_comb begin
    violation_any = '0;
    for (int port = 0; port < STORE_PIPES; port++) begin
      violation_any |= load_queue_order_violation_s4[port];
    end
    candidates = (violation_any | loss_mask_q) & ~entry_killed;
    if (outstanding_q) begin
      candidates &= lq_before(outstanding_index_q, load_queue_head_q);
    end
  end

  assign pick       = lq_oldest(candidates, load_queue_head_q.index);
  assign pick_valid = |candidates;

  always_comb begin
    pick_rob       = '0;
    pick_pc_hash   = '0;
    pick_violation = 1'b0;
    for (int entry = 0; entry < LOAD_QUEUE_ENTRIES; entry++) begin
      if (pick[entry]) begin
        pick_rob |= load_queue_rob_q[entry];
        pick_pc_hash |= load_queue_pc_hash_q[entry];
        pick_violation |= violation_any[entry];
      end
    end
  end

  // Replay output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_replay_q        <= '0;
      order_csr_violation_q <= 1'b0;
      order_csr_ordering_q  <= 1'b0;
    end else begin
      order_replay_q.valid  <= pick_valid;
      order_replay_q.rob    <= pick_rob;
      order_replay_q.cause  <= pick_violation ? CAUSE_STORE_LOAD : CAUSE_ORDERING;
      order_csr_violation_q <= pick_valid && pick_violation;
      order_csr_ordering_q  <= pick_valid && !pick_violation;
    end
  end

  // Outstanding replay
  // It holds until a kill or flush squashes its load. A new pick is always
  // older, so it replaces the old one.
  lq_mask_t outstanding_mask_d;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q       <= 1'b0;
      outstanding_index_q <= '0;
      outstanding_rob_q   <= '0;
    end else if (pick_valid) begin
      outstanding_q       <= 1'b1;
      outstanding_index_q <= lq_position(pick, load_queue_head_q);
      outstanding_rob_q   <= pick_rob;
    end else if (outstanding_q && rob_killed(outstanding_rob_q, core_kill)) begin
      outstanding_q <= 1'b0;
    end
  end

  always_comb begin
    outstanding_mask_d = '0;
    if (pick_valid) begin
      outstanding_mask_d = pick;
    end else if (outstanding_q && !rob_killed(outstanding_rob_q, core_kill)) begin
      outstanding_mask_d = outstanding_mask_q;
    end
  end

  // Commit limit hold
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_mask_q      <= '0;
      order_load_queue_hold_q <= '0;
    end else begin
      outstanding_mask_q      <= outstanding_mask_d;
      order_load_queue_hold_q <= outstanding_mask_d | loss_mask_d;
    end
  end

  // ==========================================================================
  // Load-wait table
  // ==========================================================================
  // A store-load replay sets the bit of its load's PC hash one cycle after
  // the pick. A clear in the same cycle wins.
  typedef logic [WAIT_INDEX_W-1:0] wait_index_t;

  logic        [WAIT_TABLE_ENTRIES-1:0] wait_table_q;
  logic                                 train_q;
  wait_index_t                          train_index_q;
  logic        [                  31:0] cycle_q;
  logic        [                  31:0] clear_mask;
  logic                                 clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      train_q       <= 1'b0;
      train_index_q <= '0;
    end else begin
      train_q <= pick_valid && pick_violation;
      if (pick_valid && pick_violation) begin
        train_index_q <= wait_index_t'(pick_pc_hash);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 32'd1;
    end
  end

  assign clear_mask = ~(32'hFFFF_FFFF << csr_config_q.clear_interval);
  assign clear      = (cycle_q & clear_mask) == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_table_q <= '0;
    end else if (clear) begin
      wait_table_q <= '0;
    end else if (train_q) begin
      wait_table_q[train_index_q] <= 1'b1;
    end
  end

  // Read with every slot's PC hash in the dispatch cycle
  always_comb begin
    for (int slot = 0; slot < WIDTH; slot++) begin
      order_load_queue_wait_a[slot] =
        wait_table_q[wait_index_t'(dispatch_allocation_a[slot].slot.pc_hash)] ||
        !csr_config_q.speculation_enable;
    end
  end

  // ==========================================================================
  // Statistics
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      order_csr_line_loss_q <= 1'b0;
    end else begin
      order_csr_line_loss_q <= memory_line_loss.valid;
    end
  end

endmodule : els_order
