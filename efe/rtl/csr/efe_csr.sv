// ============================================================================
// efe_csr.sv : configuration register and statistics counters
// ============================================================================

module efe_csr
  import efe_config_pkg::*;
  import efe_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,
  input logic ready_i,

  // Register port
  input  csr_request_t  csr_efe_request_i,
  output logic          efe_csr_ready_o,
  output csr_response_t efe_csr_response_o,

  // Configuration
  output csr_config_t csr_config_o,

  // Statistics pulses
  input statistics_t statistics_i
);

  // ==========================================================================
  // Register map
  // ==========================================================================
  typedef logic [CSR_ADDRESS_W-1:0] csr_address_t;
  typedef logic [CSR_DATA_W-1:0] csr_data_t;

  localparam csr_address_t CONTROL_ADDRESS = 12'h000;
  localparam csr_address_t COUNTER_BASE_ADDRESS = 12'h100;
  localparam int unsigned REGISTER_BYTES = CSR_DATA_W / 8;

  localparam int unsigned COUNTER_BLOCKS_PREDICTED = 0;
  localparam int unsigned COUNTER_OVERRIDES = 1;
  localparam int unsigned COUNTER_FRONTEND_REDIRECTS = 2;
  localparam int unsigned COUNTER_CORE_REDIRECTS = 3;
  localparam int unsigned COUNTER_FLUSHES = 4;
  localparam int unsigned COUNTER_UOP_CACHE_LOOKUPS = 5;
  localparam int unsigned COUNTER_UOP_CACHE_HITS = 6;
  localparam int unsigned COUNTER_UOP_CACHE_FILLS = 7;
  localparam int unsigned COUNTER_FILLS_DROPPED = 8;
  localparam int unsigned COUNTER_PATH_SWITCHES = 9;
  localparam int unsigned COUNTER_STREAM_UOPS = 10;
  localparam int unsigned COUNTER_BUILD_UOPS = 11;
  localparam int unsigned COUNTER_QUEUE_EMPTY = 12;
  localparam int unsigned COUNTER_RENAME_STALL = 13;
  localparam int unsigned COUNTER_FTQ_FULL = 14;
  localparam int unsigned COUNTERS = 15;

  // Control fields
  localparam int unsigned UOP_CACHE_ENABLE_BIT = 0;
  localparam int unsigned NEXT_BLOCK_ENABLE_BIT = 1;
  localparam int unsigned TAGGED_ENABLE_BIT = 2;
  localparam int unsigned RETURN_STACK_ENABLE_BIT = 3;
  localparam int unsigned INDIRECT_ENABLE_BIT = 4;
  localparam int unsigned PREFETCH_ENABLE_BIT = 5;

  // Only the low byte adds the step. The upper bits take an increment on
  // its carry, so no 64-bit carry chain follows the statistics pulses.
  localparam int unsigned COUNTER_LOW_W = 8;

  // ==========================================================================
  // Ready
  // ==========================================================================
  // A copy of the reset synchronizer's last stage, so the port takes a
  // request in the first cycle after reset
  assign efe_csr_ready_o = ready_i;

  // ==========================================================================
  // Request decode
  // ==========================================================================
  logic                read_accept;
  logic                write_accept;
  logic                control_select;
  logic [COUNTERS-1:0] counter_select;

  assign read_accept    = csr_efe_request_i.valid & ready_i & ~csr_efe_request_i.write;
  assign write_accept   = csr_efe_request_i.valid & ready_i & csr_efe_request_i.write;

  assign control_select = csr_efe_request_i.address == CONTROL_ADDRESS;

  always_comb begin
    for (int counter = 0; counter < COUNTERS; counter++) begin
      counter_select[counter] = csr_efe_request_i.address
                                == COUNTER_BASE_ADDRESS + csr_address_t'(counter * REGISTER_BYTES);
    end
  end

  // ==========================================================================
  // Configuration
  // ==========================================================================
  csr_config_t config_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      config_q <= '1;
    end else if (write_accept && control_select) begin
      config_q.uop_cache     <= csr_efe_request_i.write_data[UOP_CACHE_ENABLE_BIT];
      config_q.next_block    <= csr_efe_request_i.write_data[NEXT_BLOCK_ENABLE_BIT];
      config_q.tagged_tables <= csr_efe_request_i.write_data[TAGGED_ENABLE_BIT];
      config_q.return_stack  <= csr_efe_request_i.write_data[RETURN_STACK_ENABLE_BIT];
      config_q.indirect      <= csr_efe_request_i.write_data[INDIRECT_ENABLE_BIT];
      config_q.prefetch      <= csr_efe_request_i.write_data[PREFETCH_ENABLE_BIT];
    end
  end

  assign csr_config_o = config_q;

  // ==========================================================================
  // Statistics pulses, registered once
  // ==========================================================================
  statistics_t statistics_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      statistics_q <= '0;
    end else begin
      statistics_q <= statistics_i;
    end
  end

  // ==========================================================================
  // Statistics counters
  // ==========================================================================
  logic      [COUNTERS-1:0][SLOT_COUNT_W-1:0] counter_step;
  logic      [COUNTERS-1:0]                   counter_write;
  logic      [COUNTERS-1:0]                   counter_enable;
  csr_data_t [COUNTERS-1:0]                   counter_next;
  csr_data_t [COUNTERS-1:0]                   counter_q;

  always_comb begin
    counter_step                             = '0;
    counter_step[COUNTER_BLOCKS_PREDICTED]   = SLOT_COUNT_W'(statistics_q.block_predicted);
    counter_step[COUNTER_OVERRIDES]          = SLOT_COUNT_W'(statistics_q.prediction_override);
    counter_step[COUNTER_FRONTEND_REDIRECTS] = SLOT_COUNT_W'(statistics_q.frontend_redirect);
    counter_step[COUNTER_CORE_REDIRECTS]     = SLOT_COUNT_W'(statistics_q.core_redirect);
    counter_step[COUNTER_FLUSHES]            = SLOT_COUNT_W'(statistics_q.flush);
    counter_step[COUNTER_UOP_CACHE_LOOKUPS]  = SLOT_COUNT_W'(statistics_q.uop_cache_lookup);
    counter_step[COUNTER_UOP_CACHE_HITS]     = SLOT_COUNT_W'(statistics_q.uop_cache_hit);
    counter_step[COUNTER_UOP_CACHE_FILLS]    = SLOT_COUNT_W'(statistics_q.uop_cache_fill);
    counter_step[COUNTER_FILLS_DROPPED]      = SLOT_COUNT_W'(statistics_q.fill_dropped);
    counter_step[COUNTER_PATH_SWITCHES]      = SLOT_COUNT_W'(statistics_q.path_switch);
    counter_step[COUNTER_STREAM_UOPS]        = statistics_q.stream_uops;
    counter_step[COUNTER_BUILD_UOPS]         = statistics_q.build_uops;
    counter_step[COUNTER_QUEUE_EMPTY]        = SLOT_COUNT_W'(statistics_q.queue_empty);
    counter_step[COUNTER_RENAME_STALL]       = SLOT_COUNT_W'(statistics_q.rename_stall);
    counter_step[COUNTER_FTQ_FULL]           = SLOT_COUNT_W'(statistics_q.ftq_full);
  end

  // Count or load, the write first
  always_comb begin
    logic [             COUNTER_LOW_W:0] low_sum;
    logic [CSR_DATA_W-COUNTER_LOW_W-1:0] high_next;
    for (int counter = 0; counter < COUNTERS; counter++) begin
      low_sum   = {1'b0, counter_q[counter][COUNTER_LOW_W-1:0]}
                + (COUNTER_LOW_W + 1)'(counter_step[counter]);
      high_next = counter_q[counter][CSR_DATA_W-1:COUNTER_LOW_W];
      if (low_sum[COUNTER_LOW_W]) begin
        high_next = high_next + 1'b1;
      end

      counter_write[counter] = write_accept & counter_select[counter];
      counter_enable[counter] = counter_write[counter] | (counter_step[counter] != '0);
      counter_next[counter]   = counter_write[counter] ? csr_efe_request_i.write_data
                                                       : {high_next, low_sum[COUNTER_LOW_W-1:0]};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_q <= '0;
    end else begin
      for (int counter = 0; counter < COUNTERS; counter++) begin
        if (counter_enable[counter]) begin
          counter_q[counter] <= counter_next[counter];
        end
      end
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================
  csr_data_t control_value;
  csr_data_t read_data;

  always_comb begin
    control_value                          = '0;
    control_value[UOP_CACHE_ENABLE_BIT]    = config_q.uop_cache;
    control_value[NEXT_BLOCK_ENABLE_BIT]   = config_q.next_block;
    control_value[TAGGED_ENABLE_BIT]       = config_q.tagged_tables;
    control_value[RETURN_STACK_ENABLE_BIT] = config_q.return_stack;
    control_value[INDIRECT_ENABLE_BIT]     = config_q.indirect;
    control_value[PREFETCH_ENABLE_BIT]     = config_q.prefetch;
  end

  // One-hot selects, so an AND-OR mux
  always_comb begin
    read_data = {CSR_DATA_W{control_select}} & control_value;
    for (int counter = 0; counter < COUNTERS; counter++) begin
      read_data = read_data | ({CSR_DATA_W{counter_select[counter]}} & counter_q[counter]);
    end
  end

  // ==========================================================================
  // Response
  // ==========================================================================
  csr_response_t response_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      response_q.valid <= 1'b0;
    end else begin
      response_q.valid <= read_accept;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      response_q.data <= '0;
    end else if (read_accept) begin
      response_q.data <= read_data;
    end
  end

  assign efe_csr_response_o = response_q;

endmodule : efe_csr
