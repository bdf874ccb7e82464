// ============================================================================
// ebr_csr.sv : configuration registers and statistics counters
// ============================================================================

module ebr_csr
  import ebr_config_pkg::*;
  import ebr_pkg::*;
(
  input  logic              clk_i,
  input  logic              rst_ni,
  input  csr_request_t      csr_ebr_request_i,
  output logic              csr_ready_q,
  output csr_response_t     csr_response_q,
  output collector_config_t csr_config_q,
  input  statistics_t       unit_csr_statistics
);

  // ==========================================================================
  // Register map
  // ==========================================================================
  typedef logic [CSR_ADDRESS_W-1:0] csr_address_t;
  typedef logic [CSR_DATA_W-1:0] csr_data_t;

  localparam csr_address_t CONTROL_ADDRESS = 12'h000;
  localparam csr_address_t NULL_PAGE_LIMIT_ADDRESS = 12'h008;
  localparam csr_address_t THRESHOLDS_ADDRESS = 12'h010;
  localparam csr_address_t COUNTER_BASE_ADDRESS = 12'h100;
  localparam int unsigned REGISTER_BYTES = CSR_DATA_W / 8;

  localparam int unsigned COUNTER_MISPREDICTS = 0;
  localparam int unsigned COUNTER_RESTORES = 1;
  localparam int unsigned COUNTER_WALKS = 2;
  localparam int unsigned COUNTER_EARLY = 3;
  localparam int unsigned COUNTER_EARLY_CONFIRMED = 4;
  localparam int unsigned COUNTER_EARLY_UNDONE = 5;
  localparam int unsigned COUNTER_FALSE_ALARMS = 6;
  localparam int unsigned COUNTER_EVENTS_DROPPED = 7;
  localparam int unsigned COUNTER_NO_RECORD = 8;
  localparam int unsigned COUNTERS = 9;

  // Control bit positions
  localparam int unsigned EARLY_ENABLE_BIT = 0;
  localparam int unsigned CLASS_ENABLE_LSB = 8;
  localparam int unsigned NESTED_THRESHOLD_LSB = 0;
  localparam int unsigned TLB_THRESHOLD_LSB = 8;

  // Reset values
  localparam logic EARLY_ENABLE_RESET = 1'b1;
  localparam logic [EVENT_CLASSES-1:0] CLASS_ENABLE_RESET = '1;
  localparam logic [ADDRESS_W-1:0] NULL_PAGE_LIMIT_RESET = 64'h0000_0000_0000_1000;
  localparam logic [THRESHOLD_W-1:0] NESTED_THRESHOLD_RESET = 4'd3;
  localparam logic [TLB_MISS_W-1:0] TLB_THRESHOLD_RESET = 4'd4;

  // Only the low byte of a counter adds the count of the cycle. The upper
  // bits pick a precomputed increment on its carry, because the statistics
  // arrive late in R2 and a full 64-bit add after them is too long.
  localparam int unsigned COUNTER_LOW_W = 8;

  // ==========================================================================
  // Request decode
  // ==========================================================================
  logic                read_accept;
  logic                write_accept;
  logic                control_select;
  logic                null_page_limit_select;
  logic                thresholds_select;
  logic [COUNTERS-1:0] counter_select;

  assign read_accept            = csr_ebr_request_i.valid & csr_ready_q & ~csr_ebr_request_i.write;
  assign write_accept           = csr_ebr_request_i.valid & csr_ready_q & csr_ebr_request_i.write;

  assign control_select         = csr_ebr_request_i.address == CONTROL_ADDRESS;
  assign null_page_limit_select = csr_ebr_request_i.address == NULL_PAGE_LIMIT_ADDRESS;
  assign thresholds_select      = csr_ebr_request_i.address == THRESHOLDS_ADDRESS;

  always_comb begin
    for (int counter = 0; counter < COUNTERS; counter++) begin
      counter_select[counter] = csr_ebr_request_i.address
                                == COUNTER_BASE_ADDRESS + csr_address_t'(counter * REGISTER_BYTES);
    end
  end

  // ==========================================================================
  // Ready
  // ==========================================================================
  // Held high from reset on. The top forces the port low while the
  // synchronized reset is held.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_ready_q <= 1'b1;
    end else begin
      csr_ready_q <= 1'b1;
    end
  end

  // ==========================================================================
  // Configuration registers
  // ==========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      csr_config_q.early_enable     <= EARLY_ENABLE_RESET;
      csr_config_q.class_enable     <= CLASS_ENABLE_RESET;
      csr_config_q.null_page_limit  <= NULL_PAGE_LIMIT_RESET;
      csr_config_q.nested_threshold <= NESTED_THRESHOLD_RESET;
      csr_config_q.tlb_threshold    <= TLB_THRESHOLD_RESET;
    end else begin
      if (write_accept && control_select) begin
        csr_config_q.early_enable <= csr_ebr_request_i.write_data[EARLY_ENABLE_BIT];
        csr_config_q.class_enable <= csr_ebr_request_i.write_data[CLASS_ENABLE_LSB+:EVENT_CLASSES];
      end
      if (write_accept && null_page_limit_select) begin
        csr_config_q.null_page_limit <= csr_ebr_request_i.write_data[ADDRESS_W-1:0];
      end
      if (write_accept && thresholds_select) begin
        csr_config_q.nested_threshold <=
            csr_ebr_request_i.write_data[NESTED_THRESHOLD_LSB+:THRESHOLD_W];
        csr_config_q.tlb_threshold <= csr_ebr_request_i.write_data[TLB_THRESHOLD_LSB+:TLB_MISS_W];
      end
    end
  end

  // ==========================================================================
  // Statistics counters
  // ==========================================================================
  logic      [COUNTERS-1:0][EVENT_COUNT_W-1:0] counter_step;
  logic      [COUNTERS-1:0]                    counter_write;
  logic      [COUNTERS-1:0]                    counter_enable;
  csr_data_t [COUNTERS-1:0]                    counter_next;
  csr_data_t [COUNTERS-1:0]                    counter_q;

  always_comb begin
    counter_step                          = '0;
    counter_step[COUNTER_MISPREDICTS]     = EVENT_COUNT_W'(unit_csr_statistics.mispredict);
    counter_step[COUNTER_RESTORES]        = EVENT_COUNT_W'(unit_csr_statistics.restore_checkpoint);
    counter_step[COUNTER_WALKS]           = EVENT_COUNT_W'(unit_csr_statistics.walk);
    counter_step[COUNTER_EARLY]           = EVENT_COUNT_W'(unit_csr_statistics.early_recovery);
    counter_step[COUNTER_EARLY_CONFIRMED] = EVENT_COUNT_W'(unit_csr_statistics.early_confirmed);
    counter_step[COUNTER_EARLY_UNDONE]    = EVENT_COUNT_W'(unit_csr_statistics.early_undone);
    counter_step[COUNTER_FALSE_ALARMS]    = EVENT_COUNT_W'(unit_csr_statistics.false_alarm);
    counter_step[COUNTER_EVENTS_DROPPED]  = unit_csr_statistics.events_dropped;
    counter_step[COUNTER_NO_RECORD]       = EVENT_COUNT_W'(unit_csr_statistics.record_unavailable);
  end

  // Count or load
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
      counter_next[counter]   = counter_write[counter] ? csr_ebr_request_i.write_data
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
  csr_data_t thresholds_value;
  csr_data_t read_data;

  always_comb begin
    control_value                                       = '0;
    control_value[EARLY_ENABLE_BIT]                     = csr_config_q.early_enable;
    control_value[CLASS_ENABLE_LSB+:EVENT_CLASSES]      = csr_config_q.class_enable;

    thresholds_value                                    = '0;
    thresholds_value[NESTED_THRESHOLD_LSB+:THRESHOLD_W] = csr_config_q.nested_threshold;
    thresholds_value[TLB_THRESHOLD_LSB+:TLB_MISS_W]     = csr_config_q.tlb_threshold;
  end

  // Selects are one-hot, so an AND-OR mux replaces a priority chain
  always_comb begin
    read_data = ({CSR_DATA_W{control_select}} & control_value)
              | ({CSR_DATA_W{null_page_limit_select}} & CSR_DATA_W'(csr_config_q.null_page_limit))
              | ({CSR_DATA_W{thresholds_select}} & thresholds_value);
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

endmodule : ebr_csr
