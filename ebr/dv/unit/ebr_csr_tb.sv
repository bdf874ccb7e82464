// ============================================================================
// ebr_csr_tb.sv : random unit testbench of the register block
// ============================================================================

module ebr_csr_tb;

  import ebr_config_pkg::*;
  import ebr_pkg::*;

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam int DEFAULT_CYCLES = 20000;
  localparam int RESET_CYCLES   = 3;
  localparam int PHASE_CYCLES   = 500;

  int cycles;
  int seed;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  logic              clk;
  logic              rst_n;
  csr_request_t      request;
  logic              ready;
  csr_response_t     response;
  collector_config_t configuration;
  statistics_t       statistics;

  ebr_csr dut (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .csr_ebr_request_i  (request),
    .csr_ready_q        (ready),
    .csr_response_q     (response),
    .csr_config_q       (configuration),
    .unit_csr_statistics(statistics)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ==========================================================================
  // Coverage counts
  // ==========================================================================
  int count_reads [$];
  int count_writes[$];
  int count_unmapped_reads;
  int count_unmapped_writes;
  int count_write_meets_count;
  int count_wrap;
  int count_low_byte_carry;
  int count_read_after_write;
  int count_resets;
  int count_access_after_reset;
  int count_dropped_above_one;

  // ==========================================================================
  // Register model
  // ==========================================================================
  // One row per register of the map. Writable bits are the named fields, and
  // every other bit reads 0.
  string           register_name     [$];
  bit [11:0]       register_address  [$];
  bit [63:0]       register_writable [$];
  bit [63:0]       register_reset    [$];
  bit [63:0]       register_value    [$];

  bit              expected_valid;
  bit [63:0]       expected_data;

  function automatic void add_register(string name, bit [11:0] address, bit [63:0] writable,
                                       bit [63:0] reset_value);
    register_name.push_back(name);
    register_address.push_back(address);
    register_writable.push_back(writable);
    register_reset.push_back(reset_value);
    register_value.push_back(reset_value);
  endfunction

  function automatic void build_model();
    add_register("CONTROL",         12'h000, 64'h0000_0000_0000_FF01, 64'h0000_0000_0000_FF01);
    add_register("NULL_PAGE_LIMIT", 12'h008, 64'hFFFF_FFFF_FFFF_FFFF, 64'h0000_0000_0000_1000);
    add_register("THRESHOLDS",      12'h010, 64'h0000_0000_0000_0F0F, 64'h0000_0000_0000_0403);
    add_register("MISPREDICTS",     12'h100, 64'hFFFF_FFFF_FFFF_FFFF, 64'h0);
    add_register("RESTORES",        12'h108, 64'hFFFF_FFFF_FFFF_FFFF, 64'h0);
    add_register("WALKS",           12'h110, 64'hFFFF_FFFF_FFFF_FFFF, 64'h0);
    add_register("EARLY",           12'h118, 64'hFFFF_FFFF_FFFF_FFFF, 64'h0);
    add_register("EARLY_CONFIRMED", 12'h120, 64'hFFFF_FFFF_FFFF_FFFF, 64'h0);
    add_register("EARLY_UNDONE",    12'h128, 64'hFFFF_FFFF_FFFF_FFFF, 64'h0);
    add_register("FALSE_ALARMS",    12'h130, 64'hFFFF_FFFF_FFFF_FFFF, 64'h0);
    add_register("EVENTS_DROPPED",  12'h138, 64'hFFFF_FFFF_FFFF_FFFF, 64'h0);
    add_register("NO_RECORD",       12'h140, 64'hFFFF_FFFF_FFFF_FFFF, 64'h0);
  endfunction

  function automatic int find_register(bit [11:0] address);
    foreach (register_address[row]) begin
      if (register_address[row] == address) begin
        return row;
      end
    end
    return -1;
  endfunction

  function automatic int row_of(string name);
    foreach (register_name[row]) begin
      if (register_name[row] == name) begin
        return row;
      end
    end
    $fatal(1, "no register %s in the model", name);
    return -1;
  endfunction

  // Events of one cycle for a counter, 0 for a configuration register
  function automatic int count_of(string name, statistics_t value);
    case (name)
      "MISPREDICTS":     return int'(value.mispredict);
      "RESTORES":        return int'(value.restore_checkpoint);
      "WALKS":           return int'(value.walk);
      "EARLY":           return int'(value.early_recovery);
      "EARLY_CONFIRMED": return int'(value.early_confirmed);
      "EARLY_UNDONE":    return int'(value.early_undone);
      "FALSE_ALARMS":    return int'(value.false_alarm);
      "EVENTS_DROPPED":  return int'(value.events_dropped);
      "NO_RECORD":       return int'(value.record_unavailable);
      default:           return 0;
    endcase
  endfunction

  function automatic void model_reset();
    foreach (register_value[row]) begin
      register_value[row] = register_reset[row];
    end
    expected_valid = 1'b0;
  endfunction

  // One clock edge out of reset
  function automatic void model_step();
    int row;
    int amount;
    bit written;

    row = find_register(request.address);
    expected_valid = request.valid && !request.write;
    if (expected_valid) begin
      expected_data = (row < 0) ? 64'h0 : register_value[row];
      count_read(row);
    end

    foreach (register_value[index]) begin
      written = request.valid && request.write && index == row;
      amount  = count_of(register_name[index], statistics);
      if (written) begin
        if (amount != 0) begin
          count_write_meets_count++;
        end
        register_value[index] = request.write_data & register_writable[index];
      end else if (amount != 0) begin
        if (register_value[index] > 64'hFFFF_FFFF_FFFF_FFFF - 64'(amount)) begin
          count_wrap++;
        end
        if (register_value[index][7:0] + 9'(amount) > 9'hFF) begin
          count_low_byte_carry++;
        end
        register_value[index] = register_value[index] + 64'(amount);
      end
    end

    if (request.valid && request.write) begin
      count_write(row);
    end
  endfunction

  function automatic void count_read(int row);
    if (row < 0) begin
      count_unmapped_reads++;
    end else begin
      count_reads[row]++;
    end
  endfunction

  function automatic void count_write(int row);
    if (row < 0) begin
      count_unmapped_writes++;
    end else begin
      count_writes[row]++;
    end
  endfunction

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  int        request_percent;
  int        write_percent;
  int        pulse_percent;
  bit        last_write_valid;
  bit [11:0] last_write_address;

  function automatic bit chance(int percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic bit [11:0] pick_address();
    bit [11:0] mapped;
    mapped = register_address[$urandom_range(register_address.size() - 1)];
    case ($urandom_range(9))
      0:       return 12'($urandom);
      1:       return mapped | 12'h004;
      2:       return mapped ^ 12'h800;
      3:       return 12'h148 + 12'($urandom_range(7));
      4:       return 12'h018 + 12'($urandom_range(7) * 8);
      default: return mapped;
    endcase
  endfunction

  function automatic bit [63:0] pick_data();
    case ($urandom_range(4))
      0:       return 64'hFFFF_FFFF_FFFF_FFFF - 64'($urandom_range(3));
      1:       return {$urandom, $urandom} | 64'h0000_0000_0000_00F8;
      2:       return 64'($urandom_range(16));
      default: return {$urandom, $urandom};
    endcase
  endfunction

  function automatic void pick_phase();
    request_percent = $urandom_range(100);
    write_percent   = $urandom_range(100);
    case ($urandom_range(3))
      0:       pulse_percent = 0;
      1:       pulse_percent = 10;
      2:       pulse_percent = 50;
      default: pulse_percent = 95;
    endcase
  endfunction

  function automatic void choose_stimulus(bit force_access);
    request.valid      = force_access || chance(request_percent);
    request.write      = chance(write_percent);
    request.address    = pick_address();
    request.write_data = pick_data();

    // A read of the register written in the cycle before
    if (last_write_valid && chance(30)) begin
      request.valid   = 1'b1;
      request.write   = 1'b0;
      request.address = last_write_address;
      count_read_after_write++;
    end
    last_write_valid   = request.valid && request.write;
    last_write_address = request.address;

    statistics.mispredict         = chance(pulse_percent);
    statistics.restore_checkpoint = chance(pulse_percent);
    statistics.walk               = chance(pulse_percent);
    statistics.early_recovery     = chance(pulse_percent);
    statistics.early_confirmed    = chance(pulse_percent);
    statistics.early_undone       = chance(pulse_percent);
    statistics.false_alarm        = chance(pulse_percent);
    statistics.record_unavailable = chance(pulse_percent);
    statistics.events_dropped     = chance(pulse_percent) ? EVENT_COUNT_W'($urandom) : '0;
    if (statistics.events_dropped > 1) begin
      count_dropped_above_one++;
    end
  endfunction

  // ==========================================================================
  // Checks
  // ==========================================================================
  int cycle;
  int errors;

  task automatic check_outputs(bit in_reset);
    bit [63:0] control;
    bit [63:0] thresholds;

    if (!in_reset && ready !== 1'b1) begin
      $error("cycle %0d: ready %b", cycle, ready);
      errors++;
    end
    if (response.valid !== expected_valid) begin
      $error("cycle %0d: response valid %b, expected %b", cycle, response.valid, expected_valid);
      errors++;
    end else if (expected_valid && response.data !== expected_data) begin
      $error("cycle %0d: read data %h, expected %h", cycle, response.data, expected_data);
      errors++;
    end

    control    = register_value[row_of("CONTROL")];
    thresholds = register_value[row_of("THRESHOLDS")];
    if (configuration.early_enable !== control[0]
        || configuration.class_enable !== control[15:8]
        || configuration.null_page_limit !== register_value[row_of("NULL_PAGE_LIMIT")]
        || configuration.nested_threshold !== thresholds[3:0]
        || configuration.tlb_threshold !== thresholds[11:8]) begin
      $error("cycle %0d: configuration %p, expected control %h limit %h thresholds %h", cycle,
             configuration, control, register_value[row_of("NULL_PAGE_LIMIT")], thresholds);
      errors++;
    end
  endtask

  // Reset asserted between edges with traffic still driven, which the
  // unit must ignore. The first cycle after it always carries an access.
  task automatic reset_in_traffic();
    int hold;
    hold = $urandom_range(3, 1);
    choose_stimulus(1'b0);
    #2;
    rst_n = 1'b0;
    model_reset();
    count_resets++;
    for (int step = 0; step < hold; step++) begin
      @(negedge clk);
      check_outputs(1'b1);
      choose_stimulus(1'b0);
    end
    @(negedge clk);
    check_outputs(1'b1);
    rst_n = 1'b1;
    last_write_valid = 1'b0;
    choose_stimulus(1'b1);
    count_access_after_reset++;
    @(posedge clk);
    model_step();
    @(negedge clk);
  endtask

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = DEFAULT_CYCLES;
    end
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));

    build_model();
    foreach (register_address[row]) begin
      count_reads.push_back(0);
      count_writes.push_back(0);
    end

    rst_n      = 1'b0;
    request    = '0;
    statistics = '0;
    model_reset();
    pick_phase();
    repeat (RESET_CYCLES) @(negedge clk);

    // Access in the first cycle after the power-on reset
    rst_n = 1'b1;
    choose_stimulus(1'b1);
    count_access_after_reset++;
    @(posedge clk);
    model_step();
    @(negedge clk);

    for (cycle = 0; cycle < cycles; cycle++) begin
      if (cycle % PHASE_CYCLES == 0) begin
        pick_phase();
      end

      check_outputs(1'b0);
      if (cycle == cycles / 2 || (chance(1) && $urandom_range(9) == 0)) begin
        reset_in_traffic();
        check_outputs(1'b0);
      end

      choose_stimulus(1'b0);
      @(posedge clk);
      model_step();
      @(negedge clk);
    end
    check_outputs(1'b0);

    // A case that never happened counts as a failure
    foreach (register_name[row]) begin
      $display("%s reads %0d, writes %0d", register_name[row], count_reads[row],
               count_writes[row]);
      if (count_reads[row] == 0 || count_writes[row] == 0) begin
        $error("%s was not both read and written", register_name[row]);
        errors++;
      end
    end
    $display("unmapped reads %0d, writes %0d, read after write %0d", count_unmapped_reads,
             count_unmapped_writes, count_read_after_write);
    $display("write meets count %0d, wraps %0d, low byte carries %0d, drops above one %0d",
             count_write_meets_count, count_wrap, count_low_byte_carry, count_dropped_above_one);
    $display("resets %0d, access after reset %0d", count_resets, count_access_after_reset);
    if (count_unmapped_reads == 0 || count_unmapped_writes == 0 || count_read_after_write == 0
        || count_write_meets_count == 0 || count_wrap == 0 || count_low_byte_carry == 0
        || count_dropped_above_one == 0 || count_resets == 0 || count_access_after_reset < 2) begin
      $error("a required case was not reached");
      errors++;
    end

    if (errors != 0) begin
      $display("TEST ebr_csr_tb FAILED");
      $fatal(1, "%0d errors", errors);
    end
    $display("%0d cycles, seed %0d", cycles, seed);
    $display("TEST ebr_csr_tb PASSED");
    $finish;
  end

endmodule : ebr_csr_tb
