// ============================================================================
// efe_tb_fetch_tests.svh : straddle, stream rate and cache enable tests
// ============================================================================

// ----------------------------------------------------------------------------
// Common steps
// ----------------------------------------------------------------------------
localparam logic [4:0] REG_GP = 5'd3;

task automatic read_register(logic [CSR_ADDRESS_W-1:0] address,
                             output logic [CSR_DATA_W-1:0] value);
  csr.read(address);
  while (!csr.idle()) @(posedge clk_i);
  value = csr.data.exists(address) ? csr.data[address] : '0;
endtask


// ----------------------------------------------------------------------------
// Flush latency with straddling instructions
// ----------------------------------------------------------------------------
localparam pc_t STRADDLE_WINDOW[3] = '{64'h2_0580, 64'h2_0600, 64'h2_0680};
localparam pc_t PLAIN_DISTANCE     = 64'h1000;
localparam int  LATENCY_ROUNDS     = 4;
localparam int  LATENCY_GAP        = 40;

// Start offsets of the flushes: next to last, middle and first half-word
function automatic pc_t latency_start(pc_t window, int index);
  int offset;
  case (index)
    0:       offset = WINDOW_HALVES - 2;
    1:       offset = (WINDOW_HALVES - 1) / 2;
    default: offset = 0;
  endcase
  return window + 64'(2 * offset);
endfunction

// Window of c.addi x3, 0 whose last half-word starts addi x3, x3, 1 when it
// straddles, and a jump to itself after it
function automatic void build_latency_window(pc_t window, bit straddle);
  assembler.at = window;
  for (int i = 0; i < WINDOW_HALVES - 1; i++) assembler.c_addi(REG_GP, 0);
  if (straddle) assembler.addi(REG_GP, REG_GP, 1);
  else assembler.c_addi(REG_GP, 0);
  assembler.jal(5'd0, assembler.at);
endfunction

// Cycles from a flush with invalidate to the first valid slot
task automatic flush_latency(pc_t pc, output int latency);
  int waited;
  latency = 1000;
  run_cycles(LATENCY_GAP);
  if (directed_over()) return;
  flush_to(pc, pc, 1'b1);
  core.latency_seen = 1'b0;
  waited            = 0;
  while (!core.latency_seen && waited < 300) begin
    @(posedge clk_i);
    waited++;
  end
  if (!core.latency_seen) begin
    efe_fail($sformatf("flush to 0x%016h gave no micro-op within 300 cycles", pc));
    return;
  end
  latency = core.last_latency;
endtask

task automatic straddle_latency();
  pc_t start[7];
  int  sample[7];
  int  low[5];
  int  high[5];
  int  latency;
  bit  finished;

  knobs.quiet();
  efe_iss_clear_memory();
  foreach (STRADDLE_WINDOW[i]) begin
    build_latency_window(STRADDLE_WINDOW[i], 1'b1);
    build_latency_window(STRADDLE_WINDOW[i] + PLAIN_DISTANCE, 1'b0);
  end
  start[0] = latency_start(STRADDLE_WINDOW[0], 2);
  start_built_code(start[0], start[0], 64'h2_0000, 64'h3_0000);

  // Samples 0 to 2 straddle last, 3 has no straddle, 4 straddles first
  foreach (STRADDLE_WINDOW[i]) begin
    start[i]    = latency_start(STRADDLE_WINDOW[i], i);
    sample[i]   = i;
    start[i+3]  = latency_start(STRADDLE_WINDOW[i] + PLAIN_DISTANCE, i);
    sample[i+3] = 3;
  end
  start[6]  = STRADDLE_WINDOW[0] + 64'(WINDOW_BYTES) - 64'd2;
  sample[6] = 4;
  foreach (low[i]) begin
    low[i]  = 1000;
    high[i] = 0;
  end

  // Clear walk first
  run_cycles(6000);

  finished = 1'b0;
  for (int round = 0; round < LATENCY_ROUNDS && !directed_over(); round++) begin
    foreach (start[i]) begin
      flush_latency(start[i], latency);
      if (directed_over()) break;
      if (latency < low[sample[i]]) low[sample[i]] = latency;
      if (latency > high[sample[i]]) high[sample[i]] = latency;
    end
    if (round == LATENCY_ROUNDS - 1 && !directed_over()) finished = 1'b1;
  end

  if (finished) begin
    for (int i = 0; i < 3; i++) begin
      figure($sformatf("flush to first micro-op, miss, start offset %0d, last straddling",
                       efe_offset(start[i])),
             $sformatf("%0d to %0d cycles", low[i], high[i]), "7 cycles", high[i] <= 7);
    end
    figure("flush to first micro-op, miss, same starts without a straddle",
           $sformatf("%0d to %0d cycles", low[3], high[3]), "7 cycles", high[3] <= 7);
    figure("flush to first micro-op, miss, first instruction straddling",
           $sformatf("%0d to %0d cycles", low[4], high[4]), "8 cycles", high[4] <= 8);
  end
  end_phases(finished);
  run_cycles(cycle_limit);
endtask

// ----------------------------------------------------------------------------
// Taken slot inside a straddling instruction
// ----------------------------------------------------------------------------
// The run region lies 2^25 bytes above the training region, so both share
// every predictor row and tag.
localparam pc_t HANDOUT_RUN          = 64'h201_0000;
localparam pc_t ALIAS_DISTANCE       = 64'h200_0000;
localparam pc_t HANDOUT_BEFORE       = HANDOUT_RUN + 64'(WINDOW_BYTES);
localparam pc_t HANDOUT_ENTRY        = HANDOUT_BEFORE + 64'(WINDOW_BYTES / 2);
localparam pc_t HANDOUT_AFTER        = HANDOUT_BEFORE + 64'(WINDOW_BYTES);
localparam pc_t HANDOUT_ALIAS        = HANDOUT_AFTER - ALIAS_DISTANCE;
localparam pc_t HANDOUT_END          = HANDOUT_RUN + 64'h400;
localparam pc_t SET_STRIDE           = 64'(UOP_CACHE_SETS * WINDOW_BYTES);
localparam int  HANDOUT_RUNS         = 5;
localparam int  HANDOUT_TRAIN_CYCLES = 800;
localparam int  HANDOUT_RUN_CYCLES   = 300;

longint unsigned handouts_past_end;

// Blocks handed to fetch with their start past the last admitted offset. A
// flat netlist has no fetch unit to probe, so the probe is left out there and
// straddle_handout fails.
`ifndef EFE_GATE_LEVEL
always @(posedge clk_i) begin
  if (rst_ni && u_top.u_fetch.ftq_fetch_block_i.valid && u_top.u_fetch.fetch_ftq_ready_o &&
      !u_top.u_fetch.ftq_fetch_block_i.end_pending &&
      u_top.u_fetch.ftq_fetch_block_i.start.address[WINDOW_SHIFT-1:1] >
      u_top.u_fetch.ftq_fetch_block_i.end_offset) begin
    handouts_past_end++;
  end
end
`endif

// The run region's second window ends in addi x3, x3, 1, which straddles into
// the third. The training region jumps from the start of the third window's
// alias through twice as many windows of its micro-op cache set as the set
// has ways, so each training pass trains a taken slot at offset 0 for the
// third window and evicts the third window's lines.
function automatic void build_handout();
  pc_t next;
  assembler.at = HANDOUT_BEFORE;
  for (int i = 0; i < WINDOW_HALVES - 1; i++) assembler.c_addi(REG_GP, 1);
  assembler.addi(REG_GP, REG_GP, 1);
  for (int i = 0; i < WINDOW_HALVES - 3; i++) assembler.c_addi(REG_GP, 1);
  assembler.jal(5'd0, HANDOUT_END);
  assembler.at = HANDOUT_END;
  assembler.jal(5'd0, HANDOUT_END);

  for (int way = 0; way < 2 * UOP_CACHE_WAYS; way++) begin
    assembler.at = HANDOUT_ALIAS + 64'(way) * SET_STRIDE;
    next = (way == 2 * UOP_CACHE_WAYS - 1) ? HANDOUT_ALIAS
                                           : HANDOUT_ALIAS + 64'(way + 1) * SET_STRIDE;
    assembler.jal(5'd0, next);
  end
endfunction

task automatic straddle_handout();
  logic [CSR_DATA_W-1:0] redirects_before;
  logic [CSR_DATA_W-1:0] redirects_after;
  logic [CSR_DATA_W-1:0] hits_before;
  logic [CSR_DATA_W-1:0] hits_after;
  longint unsigned       handouts;
  bit                    finished;

  knobs.quiet();
  efe_iss_clear_memory();
  build_handout();
  start_built_code(HANDOUT_ALIAS, HANDOUT_ALIAS, HANDOUT_RUN, HANDOUT_RUN + 64'h1000);

  // The next-block predictor is off, so that the training loop leaves the
  // lookup idle cycles in which its lines can be written
  csr.write(CSR_CONTROL, 64'(CONTROL_ALL & ~CONTROL_NEXT_BLOCK));

  // The clear walk ends and the first training pass runs
  run_cycles(6000);

  finished = 1'b0;
  for (int run = 0; run < HANDOUT_RUNS && !directed_over(); run++) begin
    if (run != 0) begin
      flush_to(HANDOUT_ALIAS, HANDOUT_ALIAS, 1'b0);
      run_cycles(HANDOUT_TRAIN_CYCLES);
    end
    read_register(CSR_FRONTEND_REDIRECTS, redirects_before);
    read_register(CSR_UOP_CACHE_HITS, hits_before);
    handouts = handouts_past_end;
    flush_to(HANDOUT_ENTRY, HANDOUT_ENTRY, 1'b0);
    run_cycles(HANDOUT_RUN_CYCLES);
    read_register(CSR_FRONTEND_REDIRECTS, redirects_after);
    read_register(CSR_UOP_CACHE_HITS, hits_after);
    if (directed_over()) break;
    $display("handout run %0d: front-end redirects %0d, cache hits %0d, handouts past the end %0d",
             run, redirects_after - redirects_before, hits_after - hits_before,
             handouts_past_end - handouts);
    if (redirects_after == redirects_before) begin
      efe_fail($sformatf("run %0d: no front-end redirect in the run region", run));
    end
    if (run == HANDOUT_RUNS - 1) finished = 1'b1;
  end

  $display("cover: blocks handed to fetch with the start past the last admitted offset %0d",
           handouts_past_end);
  if (finished && handouts_past_end == 0) begin
    efe_fail("no block reached fetch with its start past its last admitted offset");
  end
  end_phases(finished);
  run_cycles(cycle_limit);
endtask

// ----------------------------------------------------------------------------
// Micro-op cache enable toggled under fills
// ----------------------------------------------------------------------------
// Code of twice the windows that the cache holds, so the build path keeps
// filling
localparam pc_t DISABLE_CODE   = 64'h10_0000;
localparam pc_t DISABLE_BYTES  = 64'(2 * UOP_CACHE_SETS * UOP_CACHE_WAYS * WINDOW_BYTES);
localparam int  DISABLE_MARGIN = 400;

// Straight code, 30 % of it compressed, closed by a jump back
function automatic void build_mixed_code();
  logic [4:0] register;
  assembler.at = DISABLE_CODE;
  while (assembler.at + 64'd4 < DISABLE_CODE + DISABLE_BYTES) begin
    register = 5'(random.range(5, 15));
    if (random.chance(300)) assembler.c_addi(register, int'(random.range(1, 31)));
    else assembler.addi(register, register, int'(random.below(4096)) - 2048);
  end
  assembler.jal(5'd0, DISABLE_CODE);
endfunction

task automatic cache_disable();
  logic [CSR_DATA_W-1:0] control;
  logic [CSR_DATA_W-1:0] fills_off;
  logic [CSR_DATA_W-1:0] hits_off;
  logic [CSR_DATA_W-1:0] fills_on;
  logic [CSR_DATA_W-1:0] hits_on;
  logic [CSR_DATA_W-1:0] fills_last;
  longint unsigned       toggles;
  longint unsigned       fills_enabled;

  efe_iss_clear_memory();
  build_mixed_code();
  start_built_code(DISABLE_CODE, DISABLE_CODE, DISABLE_CODE, DISABLE_CODE + DISABLE_BYTES);
  read_register(CSR_UOP_CACHE_FILLS, fills_last);

  toggles       = 0;
  fills_enabled = 0;
  while (!directed_over() && efe_cycle + DISABLE_MARGIN < cycle_limit) begin
    run_cycles(random.range(20, 200));
    if (directed_over()) break;

    // Requests in consecutive cycles from the write in cycle w. The fill
    // count read in w + 2 holds every line written up to cycle w.
    csr.write(CSR_CONTROL, 64'(CONTROL_ALL & ~CONTROL_UOP_CACHE));
    csr.read(CSR_CONTROL);
    csr.read(CSR_UOP_CACHE_FILLS);
    csr.read(CSR_UOP_CACHE_HITS);
    while (!csr.idle()) @(posedge clk_i);
    control   = csr.data.exists(CSR_CONTROL) ? csr.data[CSR_CONTROL] : '0;
    fills_off = csr.data.exists(CSR_UOP_CACHE_FILLS) ? csr.data[CSR_UOP_CACHE_FILLS] : '0;
    hits_off  = csr.data.exists(CSR_UOP_CACHE_HITS) ? csr.data[CSR_UOP_CACHE_HITS] : '0;
    if (control != 64'(CONTROL_ALL & ~CONTROL_UOP_CACHE)) begin
      efe_fail($sformatf("CONTROL reads 0x%0h after the disable", control));
    end
    fills_enabled += fills_off - fills_last;

    run_cycles(random.range(20, 60));

    // The enable written in cycle e takes effect after it, so the fill count
    // read in e + 2 holds every line written while the enable was clear
    csr.write(CSR_CONTROL, 64'(CONTROL_ALL));
    csr.read(CSR_UOP_CACHE_HITS);
    csr.read(CSR_UOP_CACHE_FILLS);
    while (!csr.idle()) @(posedge clk_i);
    fills_on = csr.data.exists(CSR_UOP_CACHE_FILLS) ? csr.data[CSR_UOP_CACHE_FILLS] : '0;
    hits_on  = csr.data.exists(CSR_UOP_CACHE_HITS) ? csr.data[CSR_UOP_CACHE_HITS] : '0;
    if (fills_on != fills_off) begin
      efe_fail($sformatf("UOP_CACHE_FILLS grew by %0d while UOP_CACHE_ENABLE was clear",
                         fills_on - fills_off));
    end
    if (hits_on != hits_off) begin
      efe_fail($sformatf("UOP_CACHE_HITS grew by %0d while UOP_CACHE_ENABLE was clear",
                         hits_on - hits_off));
    end
    fills_last = fills_on;
    toggles++;
  end

  $display("cover: enable toggles %0d, lines filled while enabled %0d", toggles, fills_enabled);
  if (fills_enabled == 0) efe_fail("no line was filled while the micro-op cache was enabled");
  end_phases(toggles != 0);
  run_cycles(cycle_limit);
endtask

// ----------------------------------------------------------------------------
// Stream path rate on windows with straddling last instructions
// ----------------------------------------------------------------------------
// One window per micro-op cache set, so every line of the loop stays cached
localparam pc_t STREAM_CODE    = 64'h10_0000;
localparam int  STREAM_WINDOWS = UOP_CACHE_SETS;
localparam pc_t STREAM_END     = STREAM_CODE + 64'(STREAM_WINDOWS * WINDOW_BYTES);
localparam int  STREAM_WARM    = 14000;
localparam int  STREAM_CYCLES  = 2000;

// Positions of counters in the reads of read_counters
function automatic int counter_position(logic [CSR_ADDRESS_W-1:0] address);
  return int'((address - CSR_BLOCKS_PREDICTED) >> 3);
endfunction

localparam int COUNT_FRONTEND_REDIRECTS = counter_position(CSR_FRONTEND_REDIRECTS);
localparam int COUNT_CORE_REDIRECTS     = counter_position(CSR_CORE_REDIRECTS);
localparam int COUNT_FLUSHES            = counter_position(CSR_FLUSHES);
localparam int COUNT_LOOKUPS            = counter_position(CSR_UOP_CACHE_LOOKUPS);
localparam int COUNT_HITS               = counter_position(CSR_UOP_CACHE_HITS);
localparam int COUNT_PATH_SWITCHES      = counter_position(CSR_PATH_SWITCHES);
localparam int COUNT_BUILD_UOPS         = counter_position(CSR_BUILD_UOPS);
localparam int COUNT_RENAME_STALLS      = counter_position(CSR_RENAME_STALLS);

// Instructions that start in each window, and the windows whose last
// half-word starts a 32-bit instruction
int unsigned stream_starts[STREAM_WINDOWS];
bit          stream_straddles[STREAM_WINDOWS];

function automatic int stream_window(pc_t pc);
  return int'((pc - STREAM_CODE) >> WINDOW_SHIFT);
endfunction

// Straight code of c.addi rd, 0 and addi rd, rs, imm at equal chance, closed
// by a jump back. Without straddles the last half-word of a window always
// takes the 16-bit instruction.
function automatic void build_stream_code(bit straddles);
  logic [4:0] register;
  bit         last_half;
  foreach (stream_starts[i]) begin
    stream_starts[i]    = 0;
    stream_straddles[i] = 1'b0;
  end
  assembler.at = STREAM_CODE;
  while (assembler.at < STREAM_END - 64'd8) begin
    stream_starts[stream_window(assembler.at)]++;
    last_half = efe_offset(assembler.at) == offset_t'(WINDOW_HALVES - 1);
    register  = 5'(random.range(5, 15));
    if (random.chance(500) || (last_half && !straddles)) begin
      assembler.c_addi(register, 0);
    end else begin
      if (last_half) stream_straddles[stream_window(assembler.at)] = 1'b1;
      assembler.addi(register, 5'(random.range(5, 15)), int'(random.below(4096)) - 2048);
    end
  end
  stream_starts[stream_window(assembler.at)]++;
  assembler.jal(5'd0, STREAM_CODE);
endfunction

task automatic stream_straddle();
  logic [CSR_DATA_W-1:0] earlier[COUNTERS];
  logic [CSR_DATA_W-1:0] later[COUNTERS];
  logic [CSR_DATA_W-1:0] change[COUNTERS];
  int unsigned           line_uops[$];
  int unsigned           uops;
  int unsigned           lines;
  int unsigned           straddles;
  int unsigned           left;
  int unsigned           segment;
  int unsigned           segment_uops;
  longint unsigned       delivered;
  longint unsigned       trips;
  real                   expected;
  real                   with_split;
  real                   measured;
  real                   phase_error;
  real                   tolerance;
  string                 text;

  // +no_straddle gives code without straddles, to tell the loss of straddling
  // windows from any other
  directed_knobs();
  efe_iss_clear_memory();
  build_stream_code(!$test$plusargs("no_straddle"));

  // Lines of each window: full ones, then the rest
  uops      = 0;
  straddles = 0;
  foreach (stream_starts[i]) begin
    left = stream_starts[i];
    while (left > WIDTH) begin
      line_uops.push_back(WIDTH);
      left -= WIDTH;
    end
    line_uops.push_back(left);
    uops += stream_starts[i];
    straddles += stream_straddles[i];
  end
  lines      = line_uops.size();
  expected   = real'(uops) / real'(lines);
  with_split = real'(uops) / real'(lines + straddles);

  // The interval holds whole trips and one run of the remaining lines, which
  // can start at any line of the loop
  segment     = STREAM_CYCLES % lines;
  phase_error = 0.0;
  for (int first = 0; first < lines; first++) begin
    segment_uops = 0;
    for (int i = 0; i < segment; i++) segment_uops += line_uops[(first + i) % lines];
    if (real'(segment) * expected - real'(segment_uops) > phase_error) begin
      phase_error = real'(segment) * expected - real'(segment_uops);
    end
  end

  // Every cycle of the interval takes one line, so only the phase of the
  // loop moves the rate. One line more is allowed for margin, far below the
  // cost of an extra line in each straddling window.
  tolerance = (phase_error + real'(WIDTH)) / real'(STREAM_CYCLES);

  $display("stream code: %0d windows, %0d instructions, %0d lines, %0d straddling windows",
           STREAM_WINDOWS, uops, lines, straddles);
  if (!$test$plusargs("no_straddle") && 5 * straddles < STREAM_WINDOWS) begin
    efe_fail($sformatf("only %0d of %0d windows straddle", straddles, STREAM_WINDOWS));
  end

  start_built_code(STREAM_CODE, STREAM_CODE, STREAM_CODE, STREAM_END);
  run_cycles(STREAM_WARM);
  if (directed_over()) begin
    end_phases(1'b0);
    return;
  end

  // Measured interval
  read_counters(earlier);
  core.count_pc = STREAM_CODE;
  delivered     = core.delivered;
  trips         = core.count_hits;
  run_cycles(STREAM_CYCLES);
  delivered  = core.delivered - delivered;
  trips      = core.count_hits - trips;
  read_counters(later);
  if (directed_over()) begin
    end_phases(1'b0);
    return;
  end

  text = "";
  foreach (change[i]) begin
    change[i] = later[i] - earlier[i];
    text      = {text, $sformatf(" %0d", change[i])};
  end
  $display("counters over %0d cycles of the stream code (0x100 to 0x170):%s", STREAM_CYCLES,
           text);

  // A build-path micro-op, a miss or a redirect means the loop was not
  // streaming, so the rate below would measure something else
  if (change[COUNT_BUILD_UOPS] != 0 || change[COUNT_LOOKUPS] != change[COUNT_HITS] ||
      change[COUNT_PATH_SWITCHES] != 0) begin
    efe_fail($sformatf("not on the stream path alone: %0d build-path micro-ops, %0d misses, %0d path switches",
                       change[COUNT_BUILD_UOPS], change[COUNT_LOOKUPS] - change[COUNT_HITS],
                       change[COUNT_PATH_SWITCHES]));
  end
  if (change[COUNT_FRONTEND_REDIRECTS] != 0 || change[COUNT_CORE_REDIRECTS] != 0 ||
      change[COUNT_FLUSHES] != 0 || change[COUNT_RENAME_STALLS] != 0) begin
    efe_fail($sformatf("not in steady state: %0d front-end redirects, %0d core redirects, %0d flushes, %0d rename stall cycles",
                       change[COUNT_FRONTEND_REDIRECTS], change[COUNT_CORE_REDIRECTS],
                       change[COUNT_FLUSHES], change[COUNT_RENAME_STALLS]));
  end

  measured = real'(delivered) / real'(STREAM_CYCLES);
  $display("stream rate: %0d micro-ops in %0d cycles over %0d trips, %0d straddling windows",
           delivered, STREAM_CYCLES, trips, straddles);
  $display("stream rate: measured %.3f, expected %.3f, with one more line per straddling window %.3f, tolerance %.3f",
           measured, expected, with_split, tolerance);
  figure("stream path micro-ops per cycle, straddling windows",
         $sformatf("%.3f", measured), $sformatf("%.3f", expected),
         measured >= expected - tolerance);
  end_phases(!directed_over());
endtask

// ----------------------------------------------------------------------------
// Block ends that come after the handover
// ----------------------------------------------------------------------------
// Two loops run with the micro-op cache off. The first jumps back at offset
// 1, so its block cannot straddle. The second ends its first window with c.j
// to the next window, which ends the block taken on its last half-word.
localparam pc_t LATE_SHORT        = 64'h3_0000;
localparam pc_t LATE_TAKEN        = 64'h3_1000;
localparam pc_t LATE_TAKEN_TARGET = LATE_TAKEN + 64'(WINDOW_BYTES);
localparam int  LATE_REFUSED      = 6;
localparam int  LATE_ROUNDS       = 4;
localparam int  LATE_ROUND_CYCLES = 60;
localparam int  LATE_TRAIN_CYCLES = 600;

// First block after each restart, taken by fetch before its end came
ftq_pointer_t    late_pointer;
bit              late_waiting;
longint unsigned late_ends;
longint unsigned late_end_cycle;
offset_t         late_end_offset;
logic            late_ends_taken;

// Left out of a flat netlist like the handout probe, so late_end fails there
`ifndef EFE_GATE_LEVEL
always @(posedge clk_i) begin
  if (!rst_ni || u_top.u_fetch.ftq_kill_i.valid) begin
    late_waiting <= 1'b0;
  end else begin
    if (late_waiting && u_top.u_fetch.ftq_fetch_end_i.valid &&
        u_top.u_fetch.ftq_fetch_end_i.pointer == late_pointer) begin
      late_ends++;
      late_end_cycle  = efe_cycle;
      late_end_offset = u_top.u_fetch.ftq_fetch_end_i.end_offset;
      late_ends_taken = u_top.u_fetch.ftq_fetch_end_i.ends_taken;
      late_waiting <= 1'b0;
    end
    if (u_top.u_fetch.ftq_fetch_block_i.valid && u_top.u_fetch.fetch_ftq_ready_o &&
        u_top.u_fetch.ftq_fetch_block_i.end_pending &&
        !(u_top.u_fetch.ftq_fetch_end_i.valid &&
          u_top.u_fetch.ftq_fetch_end_i.pointer == u_top.u_fetch.ftq_fetch_block_i.pointer)) begin
      late_waiting <= 1'b1;
      late_pointer <= u_top.u_fetch.ftq_fetch_block_i.pointer;
    end
  end
end
`endif

function automatic void build_late_loops();
  assembler.at = LATE_SHORT;
  assembler.c_addi(REG_GP, 1);
  assembler.jal(5'd0, LATE_SHORT);
  assembler.pad_to(LATE_SHORT + 64'(2 * WINDOW_BYTES));

  assembler.at = LATE_TAKEN;
  for (int i = 0; i < WINDOW_HALVES - 1; i++) assembler.c_addi(REG_GP, 1);
  assembler.c_j(LATE_TAKEN_TARGET);
  assembler.c_addi(REG_GP, 1);
  assembler.jal(5'd0, LATE_TAKEN);
  assembler.pad_to(LATE_TAKEN_TARGET + 64'(WINDOW_BYTES));
endfunction

// Flush to the loop and log the requests taken. The first block's end comes
// in cycle 3, so refusing cycles 1 to 6 moves the choice of the second
// request past it.
task automatic late_round(pc_t loop, offset_t end_offset, output pc_t requests[$]);
  longint unsigned ends;
  longint unsigned flush_cycle;
  ends = late_ends;
  flush_to(loop, loop, 1'b0);
  flush_cycle          = efe_cycle;
  memory.refuse_cycles = LATE_REFUSED;
  memory.request_log.delete();
  memory.log_requests = 1'b1;
  run_cycles(LATE_ROUND_CYCLES);
  memory.log_requests = 1'b0;
  requests = memory.request_log;
  if (late_ends != ends + 1 || late_end_cycle > flush_cycle + LATE_REFUSED ||
      late_end_offset != end_offset || !late_ends_taken) begin
    efe_fail($sformatf(
             "loop 0x%016h: the first block did not get its end (offset %0d, taken) after the handover and while its request was refused",
             loop, end_offset));
  end
endtask

task automatic late_end();
  pc_t requests[$];
  pc_t expected[3];
  bit  finished;

  directed_knobs();
  efe_iss_clear_memory();
  build_late_loops();
  start_built_code(LATE_SHORT, LATE_SHORT, LATE_SHORT, LATE_TAKEN_TARGET + 64'(WINDOW_BYTES));
  write_control(CONTROL_ALL & ~CONTROL_UOP_CACHE);

  // The clear walk ends and the jump is trained
  run_cycles(6000);

  // A block that ends before its last half-word owes no window after its own
  finished = 1'b0;
  for (int round = 0; round < LATE_ROUNDS && !directed_over(); round++) begin
    late_round(LATE_SHORT, offset_t'(1), requests);
    if (requests.size() == 0) efe_fail($sformatf("short loop round %0d: no request", round));
    foreach (requests[i]) begin
      if (requests[i] != LATE_SHORT) begin
        efe_fail($sformatf("short loop round %0d: request %0d reads 0x%016h, expected only 0x%016h",
                           round, i, requests[i], LATE_SHORT));
        break;
      end
    end
  end

  // A block that ends taken on its last half-word gets an extra read of the
  // next window before the target's own read of it
  flush_to(LATE_TAKEN, LATE_TAKEN, 1'b0);
  run_cycles(LATE_TRAIN_CYCLES);
  expected = '{LATE_TAKEN, LATE_TAKEN_TARGET, LATE_TAKEN_TARGET};
  for (int round = 0; round < LATE_ROUNDS && !directed_over(); round++) begin
    late_round(LATE_TAKEN, offset_t'(WINDOW_HALVES - 1), requests);
    foreach (expected[i]) begin
      if (requests.size() <= i || requests[i] != expected[i]) begin
        efe_fail($sformatf("taken loop round %0d: request %0d reads 0x%016h, expected 0x%016h",
                           round, i, (requests.size() > i) ? requests[i] : '0, expected[i]));
        break;
      end
    end
    if (round == LATE_ROUNDS - 1 && !directed_over()) finished = 1'b1;
  end

  $display("cover: first blocks whose end came after the handover %0d", late_ends);
  end_phases(finished);
  run_cycles(cycle_limit);
endtask
