// ============================================================================
// els_formal_sim.sv : random stimulus for the proof harness
// ============================================================================

module els_formal_sim;

  import els_config_pkg::*;
  import els_pkg::*;

  localparam int unsigned DEFAULT_CYCLES = 20000;

  // ==========================================================================
  // Clock and reset
  // ==========================================================================
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ==========================================================================
  // Choices
  // ==========================================================================
  logic    [SLOT_COUNT_W-1:0]                          group_size;
  logic    [       WIDTH-1:0][                    1:0] kind;
  logic    [       WIDTH-1:0][                    1:0] size;
  logic    [       WIDTH-1:0]                          sign_extend;
  logic    [       WIDTH-1:0]                          fp_word;
  logic    [       WIDTH-1:0][                    2:0] pc_hash;
  logic    [       WIDTH-1:0][                    3:0] predecessor;
  logic    [       WIDTH-1:0][                    3:0] successor;
  preg_t   [       WIDTH-1:0]                          destination;
  logic    [  LOAD_PIPES-1:0]                          load_issue;
  logic    [  LOAD_PIPES-1:0][       LOAD_INDEX_W-1:0] load_entry;
  logic    [  LOAD_PIPES-1:0][            PADDR_W-1:0] load_address;
  logic    [ STORE_PIPES-1:0]                          store_issue;
  logic    [ STORE_PIPES-1:0][      STORE_INDEX_W-1:0] store_entry;
  logic    [ STORE_PIPES-1:0][            PADDR_W-1:0] store_address;
  logic    [STORE_DATA_PORTS-1:0]                      data;
  logic    [STORE_DATA_PORTS-1:0][    STORE_INDEX_W-1:0] data_entry;
  data_t   [STORE_DATA_PORTS-1:0]                      data_value;
  logic    [SLOT_COUNT_W-1:0]                          commit_count;
  logic                                                kill;
  logic    [ ROB_INDEX_W-1:0]                          kill_offset;
  logic                                                kill_inclusive;
  logic                                                flush;
  logic                                                replay_answer;
  logic    [  LOAD_PIPES-1:0][                    2:0] load_result;
  handle_t [  LOAD_PIPES-1:0]                          load_handle;
  data_t   [  LOAD_PIPES-1:0]                          load_data;
  logic    [ STORE_PIPES-1:0][                    1:0] translation_result;
  logic    [MISS_HANDLES-1:0]                          fill;
  logic                                                refill;
  logic                                                loss;
  line_t                                               loss_line;
  logic                                                drain_ready;
  logic                                                nonspec_ready;

  // Choices of the wider environment, used only where its defines are set
  logic          [      WIDTH-1:0][                1:0] atomic;
  amo_function_e [      WIDTH-1:0]                      amo_function;
  logic          [      WIDTH-1:0][                1:0] order_bits;
  logic          [ LOAD_PIPES-1:0][VADDR_W-PADDR_W-1:0] load_upper;
  logic          [ LOAD_PIPES-1:0][    IMMEDIATE_W-1:0] load_immediate;
  logic          [STORE_PIPES-1:0][VADDR_W-PADDR_W-1:0] store_upper;
  logic          [STORE_PIPES-1:0][    IMMEDIATE_W-1:0] store_immediate;
  logic          [ LOAD_PIPES-1:0]                      load_io;
  logic          [STORE_PIPES-1:0]                      translation_io;
  logic                                                 nonspec_response;
  data_t                                                nonspec_data;
  logic                                                 nonspec_success;
  csr_request_t                                         csr;

  els_formal_tb u_harness (
    .clk_i                      (clk),
    .rst_ni                     (rst_n),
    .choice_group_size_i        (group_size),
    .choice_kind_i              (kind),
    .choice_size_i              (size),
    .choice_sign_extend_i       (sign_extend),
    .choice_fp_word_i           (fp_word),
    .choice_pc_hash_i           (pc_hash),
    .choice_predecessor_i       (predecessor),
    .choice_successor_i         (successor),
    .choice_destination_i       (destination),
    .choice_load_issue_i        (load_issue),
    .choice_load_entry_i        (load_entry),
    .choice_load_address_i      (load_address),
    .choice_store_issue_i       (store_issue),
    .choice_store_entry_i       (store_entry),
    .choice_store_address_i     (store_address),
    .choice_data_i              (data),
    .choice_data_entry_i        (data_entry),
    .choice_data_value_i        (data_value),
    .choice_commit_count_i      (commit_count),
    .choice_kill_i              (kill),
    .choice_kill_offset_i       (kill_offset),
    .choice_kill_inclusive_i    (kill_inclusive),
    .choice_flush_i             (flush),
    .choice_replay_answer_i     (replay_answer),
    .choice_load_result_i       (load_result),
    .choice_load_handle_i       (load_handle),
    .choice_load_data_i         (load_data),
    .choice_translation_result_i(translation_result),
    .choice_fill_i              (fill),
    .choice_refill_i            (refill),
    .choice_loss_i              (loss),
    .choice_loss_line_i         (loss_line),
    .choice_drain_ready_i       (drain_ready),
    .choice_nonspec_ready_i     (nonspec_ready),
    .choice_atomic_i            (atomic),
    .choice_amo_function_i      (amo_function),
    .choice_order_bits_i        (order_bits),
    .choice_load_upper_i        (load_upper),
    .choice_load_immediate_i    (load_immediate),
    .choice_store_upper_i       (store_upper),
    .choice_store_immediate_i   (store_immediate),
    .choice_load_io_i           (load_io),
    .choice_translation_io_i    (translation_io),
    .choice_nonspec_response_i  (nonspec_response),
    .choice_nonspec_data_i      (nonspec_data),
    .choice_nonspec_success_i   (nonspec_success),
    .choice_csr_i               (csr)
  );

  // ==========================================================================
  // Stimulus
  // ==========================================================================
  // Addresses fall on two words of one line most of the time, so stores and
  // loads overlap often. Kills and flushes are rare so that the queues fill
  // and wrap between them.
  function automatic logic [PADDR_W-1:0] near_address();
    return $urandom_range(3, 0) == 0 ? PADDR_W'($urandom) : PADDR_W'($urandom_range(15, 0));
  endfunction

  // A base whose sum with a random immediate lands on a near address, with
  // random upper bits so that the adder carries across them
  function automatic logic [VADDR_W-1:0] base_for(output logic [IMMEDIATE_W-1:0] immediate);
    logic [VADDR_W-1:0] target;
    immediate = IMMEDIATE_W'($urandom);
    target    = {{$urandom, $urandom} >> PADDR_W, near_address()};
    return target - VADDR_W'($signed(immediate));
  endfunction

  task automatic draw();
    group_size     = SLOT_COUNT_W'($urandom_range(WIDTH, 0));
    kind           = ($bits(kind))'($urandom);
    size           = ($bits(size))'($urandom);
    sign_extend    = WIDTH'($urandom);
    fp_word        = WIDTH'($urandom);
    pc_hash        = ($bits(pc_hash))'($urandom);
    predecessor    = ($bits(predecessor))'($urandom);
    successor      = ($bits(successor))'($urandom);
    destination    = ($bits(destination))'($urandom);
    load_issue     = LOAD_PIPES'($urandom);
    load_entry     = ($bits(load_entry))'($urandom);
    store_issue    = STORE_PIPES'($urandom);
    store_entry    = ($bits(store_entry))'($urandom);
    data           = STORE_DATA_PORTS'($urandom);
    data_entry     = ($bits(data_entry))'($urandom);
    commit_count   = SLOT_COUNT_W'($urandom_range(WIDTH, 0));
    kill           = ($urandom_range(63, 0) == 0);
    kill_offset    = ROB_INDEX_W'($urandom);
    kill_inclusive = 1'($urandom);
    flush          = ($urandom_range(127, 0) == 0);
    replay_answer  = ($urandom_range(3, 0) == 0);
    load_handle    = ($bits(load_handle))'($urandom);
    fill           = MISS_HANDLES'($urandom);
    refill         = ($urandom_range(7, 0) == 0);
    loss           = ($urandom_range(15, 0) == 0);
    loss_line      = LINE_W'($urandom);
    drain_ready    = ($urandom_range(3, 0) != 0);
    nonspec_ready  = 1'($urandom);
    atomic           = ($bits(atomic))'($urandom);
    amo_function     = ($bits(amo_function))'($urandom);
    order_bits       = ($bits(order_bits))'($urandom);
    load_io          = '0;
    translation_io   = '0;
    nonspec_response = 1'($urandom);
    nonspec_data     = {$urandom, $urandom};
    nonspec_success  = 1'($urandom);
    csr              = '0;
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      {load_upper[pipe], load_address[pipe]} = base_for(load_immediate[pipe]);
      load_data[pipe]    = {$urandom, $urandom};
      load_result[pipe]  = ($urandom_range(15, 0) == 0) ? 3'($urandom_range(5, 0)) : 3'd0;
    end
    for (int pipe = 0; pipe < STORE_PIPES; pipe++) begin
      {store_upper[pipe], store_address[pipe]} = base_for(store_immediate[pipe]);
      translation_result[pipe] = ($urandom_range(15, 0) == 0) ? 2'($urandom) : 2'd0;
    end
    for (int port = 0; port < STORE_DATA_PORTS; port++) begin
      data_value[port] = {$urandom, $urandom};
    end
  endtask

  // ==========================================================================
  // Run
  // ==========================================================================
  int unsigned cycles;
  int unsigned forwards;
  int unsigned drains;
  int unsigned kills;
  int unsigned replays;
  int unsigned store_replays;

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) begin
      cycles = DEFAULT_CYCLES;
    end
    forwards = 0;
    drains   = 0;
    kills    = 0;
    replays  = 0;
    store_replays = 0;

    // Reset falls just after time zero, because a two-state start at zero has
    // no falling edge to trigger the asynchronous reset.
    rst_n = 1'b1;
    #1;
    rst_n = 1'b0;
    draw();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    repeat (cycles) begin
      @(negedge clk);
      draw();
    end

    $display("els_formal_sim: %0d cycles, %0d forwards, %0d drains, %0d kills, %0d replays",
             cycles, forwards, drains, kills, replays);
    $display("els_formal_sim: %0d store replays", store_replays);
    // A run without these exercised none of the store-side checks
    if (forwards == 0 || drains == 0 || kills == 0 || replays == 0 || store_replays == 0) begin
      $error("els_formal_sim: stimulus missed forwards, drains, kills, replays or store replays");
    end
    $finish;
  end

  always @(posedge clk) begin
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      if (u_harness.u_dut.load_pipe_load_queue_write_l3[pipe].valid &&
          u_harness.u_dut.load_pipe_load_queue_write_l3[pipe].forwarded) begin
        forwards <= forwards + 1;
      end
    end
    if (u_harness.drain_accept) begin
      drains <= drains + 1;
    end
    if (u_harness.kill.valid) begin
      kills <= kills + 1;
    end
    if (u_harness.replay.valid) begin
      replays <= replays + 1;
    end
    if (u_harness.store_slot_s1.valid) begin
      store_replays <= store_replays + 1;
    end
  end

endmodule : els_formal_sim
