// ============================================================================
// efe_delivery_tb.sv : top-level bring-up of both delivery paths
// ============================================================================

module efe_delivery_tb;

  import efe_config_pkg::*;
  import efe_pkg::*;

  localparam logic [63:0] BASE = 64'h1000;
  localparam int unsigned PROGRAM_BYTES = 4096;
  localparam int unsigned CYCLES = 16000;

  logic           clk;
  logic           rst_n;
  uop_group_t     group;
  logic           rename_ready;
  redirect_t      redirect;
  flush_t         flush;
  commit_t        commit;
  fetch_request_t request;
  logic           memory_ready;
  fetch_answer_t  answer;
  fetch_cancel_t  cancel;
  prefetch_t      prefetch;
  csr_request_t   csr_request;
  logic           csr_ready;
  csr_response_t  csr_response;

  efe_top u_dut (
    .clk_i                      (clk),
    .rst_ni                     (rst_n),
    .efe_rename_group_o         (group),
    .rename_efe_ready_i         (rename_ready),
    .core_efe_redirect_i        (redirect),
    .core_efe_flush_i           (flush),
    .core_efe_commit_i          (commit),
    .efe_memory_request_o       (request),
    .memory_efe_ready_i         (memory_ready),
    .memory_efe_answer_i        (answer),
    .efe_memory_cancel_o        (cancel),
    .efe_memory_prefetch_o      (prefetch),
    .memory_efe_prefetch_ready_i(1'b1),
    .csr_efe_request_i          (csr_request),
    .efe_csr_ready_o            (csr_ready),
    .efe_csr_response_o         (csr_response)
  );

  // ==========================================================================
  // Program: straight-line mix of 16- and 32-bit instructions, closed by a
  // backward jump, so every pass after the first can stream
  // ==========================================================================
  logic        [ 7:0] image      [PROGRAM_BYTES];
  int unsigned        body_bytes;
  logic        [63:0] jump_pc;

  function automatic logic [31:0] encode_jal(logic [20:0] offset);
    return {offset[20], offset[10:1], offset[11], offset[19:12], 5'd0, 7'b1101111};
  endfunction

  // +body=N sets the loop body in bytes, so that a small micro-op cache
  // holds the whole loop
  task automatic build_program(int unsigned seed);
    int unsigned        position;
    int unsigned        state;
    int unsigned        limit;
    logic        [31:0] jal;
    state    = seed;
    position = 0;
    limit    = 200;
    void'($value$plusargs("body=%d", limit));
    for (int index = 0; index < PROGRAM_BYTES; index++) begin
      image[index] = (index % 2 == 0) ? 8'h01 : 8'h00;
    end
    while (position < limit) begin
      state = state * 1103515245 + 12345;
      if (state[16]) begin
        image[position]   = 8'h85;
        image[position+1] = 8'h00;
        position += 2;
      end else begin
        image[position]   = 8'h93;
        image[position+1] = 8'h80;
        image[position+2] = 8'h10;
        image[position+3] = 8'h00;
        position += 4;
      end
    end
    body_bytes = position;
    jump_pc    = BASE + 64'(position);
    jal        = encode_jal(21'(-int'(position)));
    for (int index = 0; index < 4; index++) begin
      image[position+index] = jal[8*index+:8];
    end
  endtask

  function automatic logic [63:0] next_pc(logic [63:0] pc);
    logic [15:0] half;
    half = {image[pc-BASE+1], image[pc-BASE]};
    if (pc == jump_pc) begin
      return BASE;
    end
    return pc + ((half[1:0] == 2'b11) ? 64'd4 : 64'd2);
  endfunction

  // ==========================================================================
  // Memory side: every request answered in its own cycle
  // ==========================================================================
  assign memory_ready = 1'b1;

  always_comb begin
    answer = '0;
    if (request.valid) begin
      answer.valid = 1'b1;
      answer.epoch = request.epoch;
      answer.fault = request.noncanonical ? FAULT_PAGE : FAULT_NONE;
      for (int index = 0; index < WINDOW_BYTES; index++) begin
        logic [63:0] address;
        address = request.address + 64'(index);
        if ((address >= BASE) && (address < BASE + PROGRAM_BYTES)) begin
          answer.data[8*index+:8] = image[address-BASE];
        end else begin
          answer.data[8*index+:8] = (index % 2 == 0) ? 8'h01 : 8'h00;
        end
      end
    end
  end

  // ==========================================================================
  // Core model
  // ==========================================================================
  typedef struct packed {
    ftq_pointer_t pointer;
    offset_t      offset;
  } delivered_t;

  delivered_t         pending         [$];
  logic        [63:0] expected;
  logic               expect_valid;
  int unsigned        delivered_count;
  int unsigned        errors;
  int unsigned        idle_cycles;
  int unsigned        cycle;
  int unsigned        redirects;
  int unsigned        flushes;
  int unsigned        flush_cycle;
  logic               measuring;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  initial begin
    build_program(7);
    rst_n           = 1'b0;
    rename_ready    = 1'b0;
    redirect        = '0;
    flush           = '0;
    commit          = '0;
    csr_request     = '0;
    expect_valid    = 1'b0;
    expected        = '0;
    delivered_count = 0;
    errors          = 0;
    idle_cycles     = 0;
    redirects       = 0;
    flushes         = 0;
    measuring       = 1'b0;
    flush_cycle     = 0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (3) @(posedge clk);

    // Turn on every feature
    @(negedge clk);
    csr_request.valid      = 1'b1;
    csr_request.write      = 1'b1;
    csr_request.address    = '0;
    csr_request.write_data = 64'h3f;
    @(negedge clk);
    csr_request     = '0;

    // First flush gives the start PC
    flush.valid     = 1'b1;
    flush.pc        = BASE;
    flush.privilege = PRIVILEGE_MACHINE;
    expected        = BASE;
    expect_valid    = 1'b1;
    @(negedge clk);
    flush = '0;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      rename_ready = ($urandom_range(0, 9) < 8);
      commit       = '0;
      redirect     = '0;
      flush        = '0;

      // In-order commit of a few delivered micro-ops
      if ((pending.size() > 0) && ($urandom_range(0, 3) != 0)) begin
        int unsigned count;
        delivered_t  youngest;
        count = $urandom_range(1, 4);
        while ((count > 0) && (pending.size() > 0)) begin
          youngest = pending.pop_front();
          count--;
        end
        commit.valid       = 1'b1;
        commit.ftq_pointer = youngest.pointer;
        commit.offset      = youngest.offset;
      end

      // Core redirect naming the youngest delivered micro-op, which refetches
      // nothing and keeps the path
      if ((cycle % 700 == 350) && (pending.size() > 0)) begin
        delivered_t named;
        named                             = pending[$];
        redirect.valid                    = 1'b1;
        redirect.ftq_pointer              = named.pointer;
        redirect.kind                     = KIND_NONE;
        redirect.frontend.history_pointer = HISTORY_POINTER_W'(named.offset);
        redirect.pc                       = expected;
        redirects++;
      end

      // A second redirect in the cycle after the first, naming the same
      // micro-op
      if ((cycle % 700 == 351) && (pending.size() > 0)) begin
        delivered_t named;
        named                             = pending[$];
        redirect.valid                    = 1'b1;
        redirect.ftq_pointer              = named.pointer;
        redirect.kind                     = KIND_NONE;
        redirect.frontend.history_pointer = HISTORY_POINTER_W'(named.offset);
        redirect.pc                       = expected;
        redirects++;
      end

      // A flush and a redirect in one cycle: the flush wins
      if ((cycle % 1100 == 550) && (pending.size() > 0)) begin
        delivered_t named;
        named                             = pending[$];
        redirect.valid                    = 1'b1;
        redirect.ftq_pointer              = named.pointer;
        redirect.kind                     = KIND_NONE;
        redirect.frontend.history_pointer = HISTORY_POINTER_W'(named.offset);
        redirect.pc                       = expected;
        flush.valid                       = 1'b1;
        flush.pc                          = jump_pc;
        flush.privilege                   = PRIVILEGE_MACHINE;
        pending.delete();
        commit   = '0;
        expected = jump_pc;
        flushes++;
      end

      // Flush with invalidate back to the start
      if (cycle % 1500 == 1499) begin
        flush.valid      = 1'b1;
        flush.pc         = BASE;
        flush.privilege  = PRIVILEGE_MACHINE;
        flush.invalidate = 1'b1;
        pending.delete();
        commit      = '0;
        redirect    = '0;
        expected    = BASE;
        flush_cycle = cycle;
        measuring   = 1'b1;
        flushes++;
      end

      @(posedge clk);

      // Latency from a flush with invalidate, which always misses, to the
      // first micro-op at the output
      if (measuring && group[0].valid && !flush.valid) begin
        $display("flush at cycle %0d: first micro-op at the output in cycle %0d", flush_cycle,
                 cycle - flush_cycle);
        // The clear walk after reset holds training, which fills the FTQ, so
        // only flushes after it are measured
        if ((flush_cycle > 5000) && (cycle - flush_cycle > 7)) begin
          $display("error: miss latency %0d over 7", cycle - flush_cycle);
          errors++;
        end
        measuring = 1'b0;
      end

      // Group taken at this edge; with a redirect in the same cycle every
      // slot is younger than the named micro-op and the core drops it
      if (rename_ready && !flush.valid && !redirect.valid) begin
        for (int slot = 0; slot < WIDTH; slot++) begin
          if (group[slot].valid) begin
            if (group[slot].pc != expected) begin
              if (errors < 10) begin
                $display("error: cycle %0d slot %0d pc %h expected %h", cycle, slot,
                         group[slot].pc, expected);
              end
              errors++;
            end
            expected = next_pc(group[slot].pc);
            pending.push_back('{group[slot].ftq_pointer, group[slot].uop.offset});
            delivered_count++;
            idle_cycles = 0;
          end
        end
      end
      idle_cycles++;
      if (idle_cycles > 5000) begin
        $display("error: no micro-op for 5000 cycles at cycle %0d", cycle);
        errors++;
        break;
      end
      @(negedge clk);
    end

    $display("delivered %0d micro-ops, %0d redirects, %0d flushes, %0d errors", delivered_count,
             redirects, flushes, errors);
    $display("stream micro-ops %0d, build micro-ops %0d", stream_total, build_total);
    if ((errors == 0) && (delivered_count > 1000)) begin
      $display("PASS");
    end else begin
      $display("FAIL");
    end
    $finish;
  end

  // Path counts from the statistics events
  int unsigned stream_total;
  int unsigned build_total;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stream_total <= 0;
      build_total  <= 0;
    end else begin
      stream_total <= stream_total + 32'(u_dut.statistics.stream_uops);
      build_total  <= build_total + 32'(u_dut.statistics.build_uops);
    end
  end

endmodule : efe_delivery_tb
