// ============================================================================
// efe_build_path_tb.sv : fetch and decode bring-up testbench
// ============================================================================

module efe_build_path_tb;

  import efe_config_pkg::*;
  import efe_pkg::*;
  import efe_fetch_pkg::*;

`include "efe_ref_decoder.svh"

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam longint MEMORY_BASE = 64'h1000;
  localparam int unsigned MEMORY_BYTES = 8192;
  localparam int unsigned RANDOM_CYCLES = 200_000;

  // ==========================================================================
  // Clock, reset and design
  // ==========================================================================
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  block_handout_t ftq_fetch_block;
  logic           fetch_ftq_ready;
  logic           fetch_ftq_straddle_valid;
  ftq_pointer_t   fetch_ftq_straddle_pointer;
  block_end_t     ftq_fetch_end;
  kill_t          ftq_kill;
  prefetch_t      ftq_fetch_prefetch;
  logic           fetch_ftq_prefetch_ready;
  fetch_request_t fetch_memory_request;
  logic           memory_fetch_ready;
  fetch_answer_t  memory_fetch_answer;
  fetch_cancel_t  fetch_memory_cancel;
  prefetch_t      fetch_memory_prefetch;
  logic           memory_fetch_prefetch_ready;
  csr_config_t    csr_config;
  logic           queue_build_hold;
  aligned_chunk_t fetch_decode_chunk;
  uop_chunk_t     decode_queue_chunk;

  efe_fetch u_fetch (
    .clk_i                         (clk),
    .rst_ni                        (rst_n),
    .ftq_fetch_block_i             (ftq_fetch_block),
    .fetch_ftq_ready_o             (fetch_ftq_ready),
    .fetch_ftq_straddle_valid_o    (fetch_ftq_straddle_valid),
    .fetch_ftq_straddle_pointer_o  (fetch_ftq_straddle_pointer),
    .ftq_fetch_end_i               (ftq_fetch_end),
    .ftq_kill_i                    (ftq_kill),
    .ftq_fetch_prefetch_i          (ftq_fetch_prefetch),
    .fetch_ftq_prefetch_ready_o    (fetch_ftq_prefetch_ready),
    .fetch_memory_request_o        (fetch_memory_request),
    .memory_fetch_ready_i          (memory_fetch_ready),
    .memory_fetch_answer_i         (memory_fetch_answer),
    .fetch_memory_cancel_o         (fetch_memory_cancel),
    .fetch_memory_prefetch_o       (fetch_memory_prefetch),
    .memory_fetch_prefetch_ready_i (memory_fetch_prefetch_ready),
    .csr_config_i                  (csr_config),
    .fetch_decode_chunk_o          (fetch_decode_chunk),
    .queue_build_hold_i            (queue_build_hold)
  );

  efe_decode u_decode (
    .clk_i                (clk),
    .rst_ni               (rst_n),
    .fetch_decode_chunk_i (fetch_decode_chunk),
    .ftq_kill_i           (ftq_kill),
    .queue_build_hold_i   (queue_build_hold),
    .decode_queue_chunk_o (decode_queue_chunk)
  );

  bind efe_fetch efe_fetch_checker u_fetch_checker (.*);
  bind efe_decode efe_decode_checker u_decode_checker (.*);

  // ==========================================================================
  // Memory image
  // ==========================================================================
  byte unsigned memory [MEMORY_BYTES];
  bit           faulting_window [longint];

  function automatic byte unsigned read_byte(longint address);
    if (address >= MEMORY_BASE && address < MEMORY_BASE + MEMORY_BYTES) begin
      return memory[address-MEMORY_BASE];
    end
    // Outside the image every half-word starts a 32-bit instruction
    return 8'hff;
  endfunction

  // A window outside the sign-extended range is faulted by the memory side
  function automatic bit outside_range(longint address);
    return vpc_from_full(pc_t'(address)).noncanonical;
  endfunction

  function automatic logic [15:0] read_half(longint address);
    return {read_byte(address + 1), read_byte(address)};
  endfunction

  function automatic longint window_base(longint address);
    return address & ~longint'(WINDOW_BYTES - 1);
  endfunction

  // Random halves, about half of the instructions 32 bits long
  task automatic fill_memory();
    int unsigned position;
    logic [15:0] half;
    position = 0;
    while (position < MEMORY_BYTES) begin
      half = 16'($urandom());
      if ($urandom_range(0, 1) == 1) half[1:0] = 2'b11;
      else if (half[1:0] == 2'b11) half[1:0] = 2'($urandom_range(0, 2));
      memory[position]   = half[7:0];
      memory[position+1] = half[15:8];
      position += 2;
    end
  endtask

  // ==========================================================================
  // Expected stream
  // ==========================================================================
  typedef struct packed {
    bit           empty;
    ftq_pointer_t pointer;
    longint       pc;
    logic [31:0]  bits;
    int           length;
    fault_e       fault;
    longint       fault_value;
    bit           block_last;
  } expected_t;

  expected_t expected[$];
  int unsigned errors;
  int unsigned uops_checked;
  int unsigned chunks_checked;
  int unsigned blocks_checked;
  int unsigned straddles_seen;
  int unsigned moved_starts;
  int unsigned faults_checked;
  int unsigned empty_blocks;
  int unsigned split_chunks;
  int          range_percent;
  int unsigned range_faults;
  int unsigned ideal_cycles;

  // Predecessor as the model sees it
  bit     model_stopped;
  bit     previous_valid;
  bit     previous_carry;
  longint previous_window_end;
  ftq_pointer_t previous_pointer;
  ftq_pointer_t expected_straddle[$];

  task automatic model_restart();
    expected.delete();
    expected_straddle.delete();
    model_stopped  = 1'b0;
    previous_valid = 1'b0;
    previous_carry = 1'b0;
  endtask

  task automatic model_block(block_handout_t block);
    longint window;
    longint address;
    int     length;
    int     count;
    bit     straddled;
    expected_t item;
    window  = window_base(longint'(vpc_full(block.start)));
    address = longint'(vpc_full(block.start));
    if (previous_valid && previous_carry && (address == previous_window_end) &&
        (block.pointer == ftq_next(previous_pointer))) begin
      address += 2;
      if (!model_stopped) begin
        moved_starts++;
        expected_straddle.push_back(block.pointer);
      end
    end
    previous_valid      = 1'b1;
    previous_pointer    = block.pointer;
    previous_window_end = window + WINDOW_BYTES;
    previous_carry      = 1'b0;
    if (model_stopped) return;

    count     = 0;
    straddled = 1'b0;
    while ((window_base(address) == window) &&
           (((address - window) >> 1) <= longint'(block.end_offset))) begin
      item         = '0;
      item.pointer = block.pointer;
      item.pc      = address;
      item.fault   = FAULT_NONE;
      length       = (read_half(address) & 16'h3) == 16'h3 ? 4 : 2;
      item.length  = length;
      item.bits    = (length == 4) ? {read_half(address + 2), read_half(address)} :
                                     {16'h0000, read_half(address)};
      if (faulting_window.exists(window) || outside_range(window)) begin
        item.fault       = FAULT_PAGE;
        item.fault_value = address;
      end else if (address + length > window + WINDOW_BYTES) begin
        straddled = 1'b1;
        if (faulting_window.exists(window + WINDOW_BYTES) ||
            outside_range(window + WINDOW_BYTES)) begin
          item.fault       = FAULT_PAGE;
          item.fault_value = window + WINDOW_BYTES;
        end
      end
      expected.push_back(item);
      count++;
      address += length;
      if (item.fault != FAULT_NONE) begin
        model_stopped = 1'b1;
        break;
      end
    end

    if (count == 0) begin
      item         = '0;
      item.empty   = 1'b1;
      item.pointer = block.pointer;
      item.pc      = address;
      expected.push_back(item);
    end
    expected[$].block_last = 1'b1;
    ideal_cycles += (count + WIDTH - 1) / WIDTH + (count == 0);
    previous_carry = straddled & ~block.ends_taken;
    if (straddled) straddles_seen++;
  endtask

  // ==========================================================================
  // Output check
  // ==========================================================================
  task automatic fail(string message);
    errors++;
    if (errors <= 20) $display("%0t: %s", $time, message);
  endtask

  task automatic check_chunk(uop_chunk_t chunk);
    expected_t      item;
    bit [UOP_W-1:0] reference;
    uop_t           wanted;
    int             last_slot;
    int             dummy;
    chunks_checked++;
    last_slot = -1;
    for (int slot = 0; slot < WIDTH; slot++) begin
      if (chunk.slot_valid[slot]) last_slot = slot;
    end
    for (int slot = 0; slot <= last_slot; slot++) begin
      if (!chunk.slot_valid[slot]) fail("slots not filled from slot 0");
    end
    if (!chunk.last && last_slot != WIDTH - 1) split_chunks++;

    if (last_slot < 0) begin
      if (expected.size() == 0) begin
        fail("empty chunk with nothing expected");
        return;
      end
      item = expected.pop_front();
      if (!item.empty) fail($sformatf("empty chunk, expected pc %h", item.pc));
      if (!chunk.last) fail("empty chunk without last");
      if (chunk.pointer != item.pointer) fail("empty chunk pointer");
      if (vpc_full(chunk.end_address) != pc_t'(item.pc)) fail("empty chunk end address");
      empty_blocks++;
      blocks_checked++;
      return;
    end

    for (int slot = 0; slot <= last_slot; slot++) begin
      if (expected.size() == 0) begin
        fail($sformatf("micro-op with nothing expected, pointer %0d", chunk.pointer.index));
        return;
      end
      item = expected.pop_front();
      uops_checked++;
      if (item.empty) begin
        fail($sformatf("micro-op where an empty block was expected at %h", item.pc));
        continue;
      end
      if (chunk.pointer != item.pointer) begin
        fail($sformatf("pointer %0d, expected %0d at pc %h", chunk.pointer.index,
                       item.pointer.index, item.pc));
      end
      if (chunk.uop[slot].offset != offset_t'(item.pc >> 1)) begin
        fail($sformatf("offset %0d at pc %h", chunk.uop[slot].offset, item.pc));
      end
      if (item.fault != FAULT_NONE) begin
        wanted        = '0;
        wanted.offset = offset_t'(item.pc >> 1);
      end else begin
        dummy  = efe_ref_decode(int'(item.bits), item.pc, WINDOW_BYTES, reference);
        wanted = uop_t'(reference);
      end
      if (chunk.uop[slot] != wanted) begin
        fail($sformatf("micro-op of %h at pc %h differs", item.bits, item.pc));
      end
      if (slot == last_slot) begin
        if (chunk.last != item.block_last) begin
          fail($sformatf("last %0d, expected %0d at pc %h", chunk.last, item.block_last, item.pc));
        end
        if (item.fault != FAULT_NONE) begin
          faults_checked++;
          if (outside_range(item.fault_value)) range_faults++;
          if (chunk.fault != item.fault) fail($sformatf("fault missing at pc %h", item.pc));
          if (chunk.fault_value != pc_t'(item.fault_value)) begin
            fail($sformatf("fault value %h, expected %h", chunk.fault_value, item.fault_value));
          end
        end else begin
          if (chunk.fault != FAULT_NONE) fail($sformatf("unexpected fault at pc %h", item.pc));
          if (vpc_full(chunk.end_address) != pc_t'(item.pc + item.length)) begin
            fail($sformatf("end address %h, expected %h", vpc_full(chunk.end_address),
                           item.pc + item.length));
          end
        end
        if (item.block_last) blocks_checked++;
      end else if (item.block_last) begin
        fail($sformatf("block ends inside a chunk at pc %h", item.pc));
      end
    end

    // Only a chunk that stops before a held straddling instruction, which
    // then ends the block alone, may be short before the block's last
    if (!chunk.last && last_slot != WIDTH - 1) begin
      if (expected.size() == 0 || expected[0].empty || expected[0].length != 4 ||
          !expected[0].block_last || expected[0].pointer != chunk.pointer ||
          (expected[0].pc % WINDOW_BYTES) != WINDOW_BYTES - 2) begin
        fail("chunk before the last is not full");
      end
    end
  endtask

  // ==========================================================================
  // Memory side
  // ==========================================================================
  typedef struct {
    longint address;
    bit     noncanonical;
    epoch_t epoch;
    longint due;
  } pending_t;

  pending_t pending[$];
  longint   cycle;
  int       ready_percent;
  int       hit_percent;
  int       hold_percent;
  int       block_percent;
  int       taken_percent;
  int       kill_permille;
  int unsigned requests;
  int unsigned cancels;

  task automatic drive_memory();
    pending_t    request;
    pending_t    answer;
    bit          late_cancel;
    // A cancel seen late in its cycle still lets one old answer through
    late_cancel = ($urandom_range(0, 1) == 1);
    if (fetch_memory_cancel.valid) begin
      cancels++;
      for (int index = pending.size() - 1; index >= 0; index--) begin
        if (pending[index].epoch != fetch_memory_cancel.epoch && !(late_cancel && index == 0)) begin
          pending.delete(index);
        end
      end
    end
    memory_fetch_ready = ($urandom_range(0, 99) < ready_percent);
    if (fetch_memory_request.valid && memory_fetch_ready) begin
      requests++;
      request.address      = longint'(fetch_memory_request.address);
      request.noncanonical = fetch_memory_request.noncanonical;
      request.epoch        = fetch_memory_request.epoch;
      request.due          = cycle + (($urandom_range(0, 99) < hit_percent) ? 0 :
                                      $urandom_range(1, 8));
      if (request.address % WINDOW_BYTES != 0) fail("request address not window aligned");
      pending.push_back(request);
    end
    memory_fetch_answer = '0;
    if (pending.size() > 0 && pending[0].due <= cycle) begin
      answer                    = pending.pop_front();
      memory_fetch_answer.valid = 1'b1;
      memory_fetch_answer.epoch = answer.epoch;
      memory_fetch_answer.fault = (answer.noncanonical ||
                                   faulting_window.exists(answer.address)) ? FAULT_PAGE : FAULT_NONE;
      for (int index = 0; index < WINDOW_BYTES; index++) begin
        memory_fetch_answer.data[index*8+:8] = read_byte(answer.address + index);
      end
    end
    if (fetch_memory_cancel.valid) begin
      for (int index = pending.size() - 1; index >= 0; index--) begin
        if (pending[index].epoch != fetch_memory_cancel.epoch) pending.delete(index);
      end
    end
  endtask

  // ==========================================================================
  // FTQ side
  // ==========================================================================
  bit             ftq_active;
  ftq_pointer_t   ftq_pointer;
  longint         ftq_next_start;
  block_handout_t presented;
  block_handout_t presented_real;
  int             pending_percent;
  int             end_delay;

  // Ends of blocks taken before their prediction was known
  typedef struct packed {
    block_end_t block_end;
    longint     due;
  } scheduled_end_t;

  scheduled_end_t scheduled_ends[$];

  // Now and then a restart goes to the last half-word below the top of the
  // range, whose 32-bit instruction reaches a faulting window, or to a PC
  // outside the range.
  function automatic longint restart_target();
    int unsigned choice;
    choice = $urandom_range(0, 99);
    if (choice < range_percent) return (longint'(1) << (VA_BITS - 1)) - 2;
    if (choice < 2 * range_percent) return 64'h1234_0000_0000_1000;
    return random_target();
  endfunction

  function automatic longint random_target();
    return MEMORY_BASE + 64 + 2 * longint'($urandom_range(0, (MEMORY_BYTES - 256) / 2));
  endfunction

  task automatic make_block();
    longint start;
    int     start_offset;
    start        = ftq_next_start;
    start_offset = int'((start % WINDOW_BYTES) / 2);
    presented                      = '0;
    presented.valid                = 1'b1;
    presented.pointer              = ftq_pointer;
    presented.start                = vpc_from_full(pc_t'(start));
    presented.privilege            = PRIVILEGE_MACHINE;
    presented.epoch                = '0;
    // Near the end of the image the block is forced to jump back
    if (($urandom_range(0, 99) < taken_percent) ||
        (start > MEMORY_BASE + MEMORY_BYTES - 4 * WINDOW_BYTES)) begin
      presented.ends_taken = 1'b1;
      presented.end_offset = offset_t'($urandom_range(start_offset, LAST_HALF));
    end else begin
      presented.end_offset = offset_t'(LAST_HALF);
    end
    // A block handed over early shows no end until its prediction is written
    presented_real = presented;
    if ($urandom_range(0, 99) < pending_percent) begin
      presented.end_pending = 1'b1;
      presented.end_offset  = offset_t'($urandom());
      presented.ends_taken  = 1'($urandom());
    end
  endtask

  task automatic handout_taken();
    scheduled_end_t scheduled;
    model_block(presented_real);
    if (presented.end_pending) begin
      scheduled.block_end.valid      = 1'b1;
      scheduled.block_end.pointer    = presented_real.pointer;
      scheduled.block_end.end_offset = presented_real.end_offset;
      scheduled.block_end.ends_taken = presented_real.ends_taken;
      scheduled.due                  = cycle + ((end_delay >= 0) ? end_delay :
                                                $urandom_range(0, 3));
      scheduled_ends.push_back(scheduled);
    end
    ftq_pointer    = ftq_next(ftq_pointer);
    ftq_next_start = presented_real.ends_taken ? random_target() :
                                                 window_base(longint'(vpc_full(presented.start))) +
                                                 WINDOW_BYTES;
    presented.valid = 1'b0;
  endtask

  // One end per cycle, the oldest due first
  task automatic drive_end();
    ftq_fetch_end = '0;
    if (scheduled_ends.size() > 0 && scheduled_ends[0].due <= cycle) begin
      ftq_fetch_end = scheduled_ends.pop_front().block_end;
    end
  endtask

  // ==========================================================================
  // Cycle loop
  // ==========================================================================
  // Inputs are driven at the falling edge, and the combinational ready is
  // read after they settle.
  longint kill_cycle;
  int     idle_cycles;
  longint first_uop_cycle;
  bit     measuring;

  task automatic restart(longint start);
    model_restart();
    ftq_active     = 1'b1;
    ftq_next_start = start;
    presented      = '0;
  endtask

  task automatic step(bit force_kill, bit force_block);
    @(negedge clk);
    cycle++;

    ftq_kill         = '0;
    queue_build_hold = ($urandom_range(0, 99) < hold_percent);
    if (force_kill || ($urandom_range(0, 999) < kill_permille)) begin
      ftq_kill.valid  = 1'b1;
      ftq_kill.source = KILL_FLUSH;
    end

    drive_memory();

    if (ftq_active && !presented.valid && !ftq_kill.valid &&
        (force_block || $urandom_range(0, 99) < block_percent)) begin
      make_block();
    end
    ftq_fetch_block = ftq_kill.valid ? '0 : presented;
    ftq_fetch_end   = '0;
    ftq_fetch_prefetch.valid   = ($urandom_range(0, 3) == 0);
    ftq_fetch_prefetch.address = pc_t'(random_target());
    memory_fetch_prefetch_ready = ($urandom_range(0, 1) == 0);

    #1;
    // Watchdog: an expected micro-op must leave within a bounded time
    if (decode_queue_chunk.valid || expected.size() == 0) idle_cycles = 0;
    else idle_cycles++;
    if (idle_cycles == 300) begin
      fail($sformatf("no progress for 300 cycles with %0d micro-ops expected", expected.size()));
      $display("  count %0d head %0d answered %b stopped %0d need_next %0d", u_fetch.count_q,
               u_fetch.head_q, u_fetch.answered_q, u_fetch.stopped_q, u_fetch.need_next_q);
      $display("  head tag extra %0d pointer %0d end_known %0d, next tag extra %0d pointer %0d known %0d, ends scheduled %0d",
               u_fetch.current_tag.extra, u_fetch.current_tag.pointer, u_fetch.current_tag.end_known,
               u_fetch.following_tag.extra, u_fetch.following_tag.pointer, u_fetch.following_tag.end_known,
               scheduled_ends.size());
      $display("  request %p ready %0d", fetch_memory_request, memory_fetch_ready);
      $display("  presented %p", presented);
    end
    if (decode_queue_chunk.valid && !queue_build_hold) begin
      if (measuring && first_uop_cycle < 0) first_uop_cycle = cycle;
      check_chunk(decode_queue_chunk);
    end
    if (fetch_ftq_straddle_valid) begin
      if (expected_straddle.size() == 0 || expected_straddle[0] != fetch_ftq_straddle_pointer) begin
        fail("unexpected straddle report");
      end else begin
        void'(expected_straddle.pop_front());
      end
    end
    // The ready does not depend on the end port, so an end due in the cycle
    // its block is taken is driven after the ready is read.
    if (ftq_fetch_block.valid && fetch_ftq_ready) handout_taken();
    drive_end();
    #1;
    if (ftq_fetch_end.valid && $test$plusargs("trace_ends")) begin
      $display("%0d end for %0d: entries %b handout %0d last %0d count %0d head %0d alloc %0d load %0d",
               cycle, ftq_fetch_end.pointer, u_fetch.entry_end_now, u_fetch.handout_end_now,
               u_fetch.last_end_now, u_fetch.count_q, u_fetch.head_q, u_fetch.allocate_q,
               u_fetch.request_load);
      for (int entry = 0; entry < FETCH_BUFFER_WINDOWS; entry++) begin
        $display("    entry %0d pointer %0d extra %0d known %0d", entry, u_fetch.tag_q[entry].pointer,
                 u_fetch.tag_q[entry].extra, u_fetch.tag_q[entry].end_known);
      end
    end
    if (ftq_kill.valid) begin
      kill_cycle = cycle;
      scheduled_ends.delete();
      restart(restart_target());
    end
  endtask

  // ==========================================================================
  // Latency after a kill
  // ==========================================================================
  // A kill in cycle 0 with the first block handed over in cycle 1 before its
  // prediction is known, its end in cycle 3 and an answer in the request's
  // cycle gives the first micro-op at the decode output in cycle 6, and in
  // cycle 7 when it straddles two windows. With earlier set the block starts
  // with a 16-bit instruction before a straddling one.
  task automatic measure_latency(bit straddle, bit earlier, output longint latency);
    longint start;
    do begin
      start = MEMORY_BASE + 256 + WINDOW_BYTES * longint'($urandom_range(0, 64)) + WINDOW_BYTES -
              (earlier ? 4 : 2);
    end while ((((read_half(start) & 16'h3) == 16'h3) != (straddle && !earlier)) ||
               (earlier && ((read_half(start + 2) & 16'h3) != 16'h3)));
    ready_percent   = 100;
    hit_percent     = 100;
    hold_percent    = 0;
    block_percent   = 0;
    kill_permille   = 0;
    pending_percent = 100;
    end_delay       = 2;
    step(1'b1, 1'b0);
    ftq_next_start  = start;
    measuring       = 1'b1;
    first_uop_cycle = -1;
    step(1'b0, 1'b1);
    block_percent   = 100;
    pending_percent = 0;
    for (int count = 0; count < 20; count++) step(1'b0, 1'b0);
    measuring = 1'b0;
    latency   = first_uop_cycle - kill_cycle;
  endtask

  // ==========================================================================
  // Test
  // ==========================================================================
  initial begin
    longint latency;
    longint straddle_latency;
    longint last_straddle_latency;
    int unsigned seed;
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));

    fill_memory();

    csr_config       = '1;
    ftq_kill         = '0;
    ftq_fetch_block  = '0;
    ftq_fetch_prefetch = '0;
    queue_build_hold = 1'b0;
    memory_fetch_ready = 1'b0;
    memory_fetch_answer = '0;
    memory_fetch_prefetch_ready = 1'b0;
    ftq_pointer = '0;
    ftq_active  = 1'b0;
    presented   = '0;
    range_percent = 0;
    ftq_fetch_end = '0;
    pending_percent = 0;
    end_delay   = -1;
    cycle       = 0;
    measuring   = 1'b0;
    model_restart();

    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (2) @(posedge clk);

    // Latency after a kill, without and with a straddling first instruction
    measure_latency(1'b0, 1'b0, latency);
    measure_latency(1'b1, 1'b0, straddle_latency);
    measure_latency(1'b1, 1'b1, last_straddle_latency);
    $display("kill to first micro-op at the decode output: %0d cycles, %0d when straddling, %0d before a straddling one",
             latency, straddle_latency, last_straddle_latency);
    if (latency != 6) fail($sformatf("latency %0d, target 6", latency));
    if (straddle_latency != 7) fail($sformatf("straddle latency %0d, target 7", straddle_latency));
    if (last_straddle_latency != 6) begin
      fail($sformatf("latency before a straddling instruction %0d, target 6",
                     last_straddle_latency));
    end

    // Throughput on sequential blocks with every answer a hit
    // Each window should cost one cycle per W instructions, rounded up.
    begin
      int unsigned first_uop;
      longint      first_cycle;
      first_cycle   = cycle;
      first_uop     = uops_checked;
      ideal_cycles  = 0;
      taken_percent = 0;
      step(1'b1, 1'b0);
      ideal_cycles = 0;
      for (int count = 0; count < 4000; count++) step(1'b0, 1'b0);
      $display("throughput: %0d micro-ops in 4000 cycles, %0d cycles at W per window pass",
               uops_checked - first_uop, ideal_cycles);
      if (ideal_cycles * 100 < 4000 * 95) fail("build path below one window pass per cycle");
    end

    // Random traffic with kills, faults, holds and slow answers
    for (int count = 0; count < 4; count++) begin
      faulting_window[MEMORY_BASE+WINDOW_BYTES*$urandom_range(4, MEMORY_BYTES/WINDOW_BYTES-4)] = 1'b1;
    end
    ready_percent   = 80;
    hit_percent     = 60;
    hold_percent    = 15;
    block_percent   = 80;
    taken_percent   = 35;
    kill_permille   = 4;
    pending_percent = 20;
    end_delay       = -1;
    range_percent   = 5;
    void'($value$plusargs("pending=%d", pending_percent));
    for (int count = 0; count < RANDOM_CYCLES; count++) step(1'b0, 1'b0);

    $display("build path: %0d cycles, %0d requests, %0d cancels, %0d blocks, %0d chunks, %0d micro-ops",
             cycle, requests, cancels, blocks_checked, chunks_checked, uops_checked);
    $display("            %0d straddles, %0d moved starts, %0d faults (%0d outside the range), %0d empty blocks, %0d short chunks before a held straddle, %0d errors",
             straddles_seen, moved_starts, faults_checked, range_faults, empty_blocks,
             split_chunks, errors);
    if (errors != 0) $error("build path test failed");
    $finish;
  end

endmodule : efe_build_path_tb
