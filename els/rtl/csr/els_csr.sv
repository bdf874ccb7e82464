// ============================================================================
// els_csr.sv : configuration registers and statistics counters
// ============================================================================

module els_csr
  import els_config_pkg::*;
  import els_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,

  // Register port
  input  csr_request_t  csr_els_request_i,
  input  logic          csr_ready_q,
  output csr_response_t csr_response_q,

  // Configuration
  output config_t csr_config_q,

  // Statistics pulses
  input statistics_t unit_csr_statistics
);

  // ==========================================================================
  // Register map
  // ==========================================================================
  typedef logic [CSR_ADDRESS_W-1:0] csr_address_t;
  typedef logic [CSR_DATA_W-1:0] csr_data_t;

  localparam csr_address_t CONTROL_ADDRESS = 12'h000;
  localparam csr_address_t COUNTER_BASE_ADDRESS = 12'h100;
  localparam int unsigned REGISTER_BYTES = CSR_DATA_W / 8;

  localparam int unsigned COUNTER_LOADS = 0;
  localparam int unsigned COUNTER_STORES = 1;
  localparam int unsigned COUNTER_FORWARDS = 2;
  localparam int unsigned COUNTER_VIOLATIONS = 3;
  localparam int unsigned COUNTER_ORDERING_REPLAYS = 4;
  localparam int unsigned COUNTER_MISS_PARKS = 5;
  localparam int unsigned COUNTER_TLB_PARKS = 6;
  localparam int unsigned COUNTER_PARTIAL_PARKS = 7;
  localparam int unsigned COUNTER_WAIT_PARKS = 8;
  localparam int unsigned COUNTER_AMOS = 9;
  localparam int unsigned COUNTER_SC_FAILURES = 10;
  localparam int unsigned COUNTER_LINE_LOSSES = 11;
  localparam int unsigned COUNTERS = 12;

  // Control fields
  localparam int unsigned SPECULATION_ENABLE_BIT = 0;
  localparam int unsigned FORWARD_ENABLE_BIT = 1;
  localparam int unsigned CLEAR_INTERVAL_LSB = 8;

  localparam logic SPECULATION_ENABLE_RESET = 1'b1;
  localparam logic FORWARD_ENABLE_RESET = 1'b1;

  // Events of one cycle: a pulse per load pipe and per store pipe at most
  localparam int unsigned STEP_W = $clog2(LOAD_PIPES + STORE_PIPES + 1);

  // Only the low byte adds the step. The upper bits take an increment on
  // its carry, so no 64-bit carry chain follows the late statistics pulses.
  localparam int unsigned COUNTER_LOW_W = 8;

  // ==========================================================================
  // Request decode
  // ==========================================================================
  logic                read_accept;
  logic                write_accept;
  logic                control_select;
  logic [COUNTERS-1:0] counter_select;

  assign read_accept    = csr_els_request_i.valid & csr_ready_q & ~csr_els_request_i.write;
  assign write_accept   = csr_els_request_i.valid & csr_ready_q & csr_els_request_i.write;

  assign control_select = csr_els_request_i.address == CONTROL_ADDRESS;

  always_comb begin
    for (int counter = 0; counter < COUNTERS; counter++) begin
      counter_select[counter] = csr_els_request_i.address
                                == COUNTER_BASE_ADDRESS + csr_address_t'(counter * REGISTER_BYTES);
    end
  end

  // ==========================================================================
  // Configuration
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_config_q.speculation_enable <= SPECULATION_ENABLE_RESET;
      csr_config_q.forward_enable     <= FORWARD_ENABLE_RESET;
      csr_config_q.clear_interval     <= CLEAR_INTERVAL_RESET;
    end else if (write_accept && control_select) begin
      csr_config_q.speculation_enable <= csr_els_request_i.write_data[SPECULATION_ENABLE_BIT];
      csr_config_q.forward_enable <= csr_els_request_i.write_data[FORWARD_ENABLE_BIT];
      csr_config_q.clear_interval <= csr_els_request_i.write_data[CLEAR_INTERVAL_LSB+:INTERVAL_W];
    end
  end

  // ==========================================================================
  // Statistics counters
  // ==========================================================================
  logic      [COUNTERS-1:0][STEP_W-1:0] counter_step;
  logic      [COUNTERS-1:0]             counter_write;
  logic      [COUNTERS-1:0]             counter_enable;
  csr_data_t [COUNTERS-1:0]             counter_next;
  csr_data_t [COUNTERS-1:0]             counter_q;

  always_comb begin
    counter_step = '0;
    counter_step[COUNTER_LOADS] = STEP_W'($countones(unit_csr_statistics.loads));
    counter_step[COUNTER_STORES] = STEP_W'(unit_csr_statistics.stores);
    counter_step[COUNTER_FORWARDS] = STEP_W'($countones(unit_csr_statistics.forwards));
    counter_step[COUNTER_VIOLATIONS] = STEP_W'(unit_csr_statistics.violations);
    counter_step[COUNTER_ORDERING_REPLAYS] = STEP_W'(unit_csr_statistics.ordering_replays);
    counter_step[COUNTER_MISS_PARKS] = STEP_W'($countones(unit_csr_statistics.miss_parks));
    counter_step[COUNTER_TLB_PARKS] = STEP_W'($countones(unit_csr_statistics.load_tlb_parks)) +
      STEP_W'($countones(unit_csr_statistics.store_tlb_parks));
    counter_step[COUNTER_PARTIAL_PARKS] = STEP_W'($countones(unit_csr_statistics.partial_parks));
    counter_step[COUNTER_WAIT_PARKS] = STEP_W'($countones(unit_csr_statistics.wait_parks));
    counter_step[COUNTER_AMOS] = STEP_W'(unit_csr_statistics.amos);
    counter_step[COUNTER_SC_FAILURES] = STEP_W'(unit_csr_statistics.sc_failures);
    counter_step[COUNTER_LINE_LOSSES] = STEP_W'(unit_csr_statistics.line_losses);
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
      counter_next[counter]   = counter_write[counter] ? csr_els_request_i.write_data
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
    control_value                                 = '0;
    control_value[SPECULATION_ENABLE_BIT]         = csr_config_q.speculation_enable;
    control_value[FORWARD_ENABLE_BIT]             = csr_config_q.forward_enable;
    control_value[CLEAR_INTERVAL_LSB+:INTERVAL_W] = csr_config_q.clear_interval;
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
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_response_q.valid <= 1'b0;
    end else begin
      csr_response_q.valid <= read_accept;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_response_q.data <= '0;
    end else if (read_accept) begin
      csr_response_q.data <= read_data;
    end
  end

endmodule : els_csr
