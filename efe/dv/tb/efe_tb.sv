// ============================================================================
// efe_tb.sv : top-level testbench of the front end
// ============================================================================

module efe_tb;
  import efe_config_pkg::*;
  import efe_pkg::*;
  import efe_tb_pkg::*;

  localparam int unsigned     HALF_PERIOD     = 5;
  localparam longint unsigned WATCHDOG_CYCLES = 5000;

  // ==========================================================================
  // Front end
  // ==========================================================================
  logic           clk_i;
  logic           rst_ni;
  uop_group_t     efe_rename_group_o;
  logic           rename_efe_ready_i;
  redirect_t      core_efe_redirect_i;
  flush_t         core_efe_flush_i;
  commit_t        core_efe_commit_i;
  fetch_request_t efe_memory_request_o;
  logic           memory_efe_ready_i;
  fetch_answer_t  memory_efe_answer_i;
  fetch_cancel_t  efe_memory_cancel_o;
  prefetch_t      efe_memory_prefetch_o;
  logic           memory_efe_prefetch_ready_i;
  csr_request_t   csr_efe_request_i;
  logic           efe_csr_ready_o;
  csr_response_t  efe_csr_response_o;

  efe_top u_top (
    .clk_i                      (clk_i),
    .rst_ni                     (rst_ni),
    .efe_rename_group_o         (efe_rename_group_o),
    .rename_efe_ready_i         (rename_efe_ready_i),
    .core_efe_redirect_i        (core_efe_redirect_i),
    .core_efe_flush_i           (core_efe_flush_i),
    .core_efe_commit_i          (core_efe_commit_i),
    .efe_memory_request_o       (efe_memory_request_o),
    .memory_efe_ready_i         (memory_efe_ready_i),
    .memory_efe_answer_i        (memory_efe_answer_i),
    .efe_memory_cancel_o        (efe_memory_cancel_o),
    .efe_memory_prefetch_o      (efe_memory_prefetch_o),
    .memory_efe_prefetch_ready_i(memory_efe_prefetch_ready_i),
    .csr_efe_request_i          (csr_efe_request_i),
    .efe_csr_ready_o            (efe_csr_ready_o),
    .efe_csr_response_o         (efe_csr_response_o)
  );

  // ==========================================================================
  // Clock
  // ==========================================================================
  initial begin
    clk_i = 1'b0;
    forever #HALF_PERIOD clk_i = ~clk_i;
  end

  // ==========================================================================
  // Test state
  // ==========================================================================
  string           test_name;
  string           program_name;
  string           program_dir;
  longint unsigned seed;
  longint unsigned cycle_limit;
  efe_knobs        knobs;
  efe_random       random;
  efe_random       memory_random;
  efe_random       core_random;
  efe_memory       memory;
  efe_core         core;
  efe_csr_driver   csr;
  efe_assembler    assembler;
  bit              running;
  bit              keep_going;
  bit              program_loaded;
  int unsigned     edges_since_release;
  longint unsigned resets;
  longint unsigned reset_cycles_left;

  `include "efe_tb_tests.svh"
  `include "efe_tb_transfer_tests.svh"
  `include "efe_tb_fetch_tests.svh"

  // ==========================================================================
  // Reset
  // ==========================================================================
  // Both edges of the reset input fall between clock edges at a random point
  always @(posedge clk_i) begin
    if (!rst_ni) edges_since_release <= 0;
    else if (edges_since_release < 2) edges_since_release <= edges_since_release + 1;
  end

  function automatic bit accepting();
    return rst_ni && edges_since_release >= 2;
  endfunction

  // A point inside the cycle that is neither clock edge
  function automatic int unsigned reset_delay();
    int unsigned delay;
    delay = 1 + random.below(2 * HALF_PERIOD - 2);
    if (delay >= HALF_PERIOD) delay++;
    return delay;
  endfunction

  task automatic assert_reset(int unsigned cycles);
    #(reset_delay());
    rst_ni = 1'b0;
    drive_idle();
    memory.reset();
    core.reset();
    csr.reset();
    resets++;
    repeat (cycles) @(posedge clk_i);
    #(reset_delay());
    rst_ni = 1'b1;
  endtask

  // ==========================================================================
  // Cycle step at the falling edge
  // ==========================================================================
  function automatic void drive_idle();
    rename_efe_ready_i          = 1'b0;
    core_efe_redirect_i         = '0;
    core_efe_flush_i            = '0;
    core_efe_commit_i           = '0;
    memory_efe_ready_i          = 1'b0;
    memory_efe_answer_i         = '0;
    memory_efe_prefetch_ready_i = 1'b0;
    csr_efe_request_i           = '0;
  endfunction

  bit was_accepting;

  bit clock_started;

  always @(posedge clk_i) clock_started <= 1'b1;

  always @(negedge clk_i) begin
    if (running && clock_started) step();
  end

  task automatic step();
    logic          ready;
    redirect_t     redirect;
    flush_t        flush;
    commit_t       commit;
    logic          memory_ready;
    logic          prefetch_ready;
    fetch_answer_t answer;

    efe_cycle++;
    if (!accepting()) begin
      // Outputs stay quiet in reset and for two edges after it
      for (int i = 0; i < WIDTH; i++) begin
        if (efe_rename_group_o[i].valid) efe_fail("micro-op presented in reset");
      end
      if (efe_memory_request_o.valid) efe_fail("fetch request in reset");
      if (efe_memory_cancel_o.valid) efe_fail("fetch cancel in reset");
      if (efe_memory_prefetch_o.valid) efe_fail("prefetch in reset");
      if (efe_csr_ready_o) efe_fail("register port ready in reset");
      drive_idle();
      was_accepting = 1'b0;
      return;
    end

    // First cycle after reset: the flush to the next instruction
    if (!was_accepting && program_loaded) core.request_restart();
    was_accepting = 1'b1;

    memory_ready   = memory.ready();
    prefetch_ready = memory.prefetch_ready();
    answer         = memory.cycle(efe_memory_request_o, memory_ready, efe_memory_cancel_o,
                                  efe_memory_prefetch_o, prefetch_ready);
    core.cycle(efe_rename_group_o, ready, redirect, flush, commit);

    rename_efe_ready_i          = ready;
    core_efe_redirect_i         = redirect;
    core_efe_flush_i            = flush;
    core_efe_commit_i           = commit;
    memory_efe_ready_i          = memory_ready;
    memory_efe_answer_i         = answer;
    memory_efe_prefetch_ready_i = prefetch_ready;
    csr_efe_request_i           = csr.cycle(efe_csr_ready_o, efe_csr_response_o);
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "random";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycle_limit)) cycle_limit = 100000;
    if (!$value$plusargs("program=%s", program_name)) program_name = "";
    if (!$value$plusargs("program_dir=%s", program_dir)) program_dir = "build/ref/programs";
    keep_going = $test$plusargs("keep_going");
    efe_build = (WIDTH == 8) ? "large" : (WIDTH == 4) ? "small" : "formal";

    knobs         = new();
    random        = new(seed);
    memory_random = new(seed ^ 64'h5A5A);
    core_random   = new(seed ^ 64'hA5A5);
    memory        = new(knobs, memory_random);
    core          = new(knobs, core_random, memory);
    csr       = new();
    assembler = new();

    // The reset input falls after time 0, so that the asynchronous reset
    // sees an edge before the first clock edge samples anything
    running = 1'b0;
    rst_ni  = 1'b1;
    drive_idle();
    #1 rst_ni = 1'b0;

    $display("efe_tb: build %s test %s seed %0d cycles %0d program %s", efe_build, test_name,
             seed, cycle_limit, program_name);
    run_test();
    finish_test();
  end
endmodule : efe_tb
