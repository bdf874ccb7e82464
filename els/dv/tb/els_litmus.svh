// ============================================================================
// els_litmus.svh : litmus tests and shared counters across the harts
// ============================================================================

`define ELS_LITMUS_TESTS "litmus_mp", "litmus_sb", "litmus_lb", "litmus_corr", "litmus_cowr", \
                         "litmus_2plus2w", "litmus_iriw", "litmus_counters"

localparam int unsigned     LITMUS_ITERATIONS = 200;
localparam int unsigned     LITMUS_START_MAX  = 40;
localparam int unsigned     LITMUS_QUIET      = 6000;
localparam longint unsigned LITMUS_BASE       = SHARED_BASE + 64'h800;
localparam int unsigned     LITMUS_PAIRS      = 4;

int unsigned     litmus_iterations;
int unsigned     litmus_iteration;
bit              litmus_fenced;
int unsigned     litmus_outcomes[string];
int unsigned     litmus_forbidden;
els_op           litmus_thread[HARTS][$];
longint unsigned litmus_probe[HARTS][$];

// Last outcome, for the cover points of els_litmus_cover
int unsigned           litmus_cover_count = 0;
logic [2:0]            litmus_cover_test = '0;
logic                  litmus_cover_fenced = 1'b0;
logic [11:0][1:0]      litmus_cover_values = '0;
int unsigned           litmus_cover_readers = 0;

// Timing is more varied than in the random tests: more evictions, so more
// line losses land between the loads of a test.
function automatic void litmus_knobs(string name);
  active_harts               = (name inside {"litmus_iriw", "litmus_counters", "litmus_corr"}) ?
                               HARTS : 2;
  knobs.other_write_permille = 0;
  knobs.evict_permille       = 40;
  knobs.miss_permille        = 150;
  if (!$value$plusargs("iterations=%d", litmus_iterations)) litmus_iterations = LITMUS_ITERATIONS;
  if (name == "litmus_iriw" && HARTS < 4) els_fail("IRIW needs four harts");
endfunction

// ============================================================================
// Threads
// ============================================================================
function automatic longint unsigned litmus_x(int unsigned pair);
  return LITMUS_BASE + pair * 4 * LINE_BYTES;
endfunction

function automatic longint unsigned litmus_y(int unsigned pair);
  return LITMUS_BASE + pair * 4 * LINE_BYTES + 2 * LINE_BYTES;
endfunction

// Up to two private accesses before each operation vary the timing only
function automatic void litmus_filler(int unsigned hart);
  els_program source = core[hart].source;
  repeat (random.below(3)) begin
    longint unsigned address = source.private_line(random.below(4)) + 8 * random.below(8);
    els_op           op;
    if (random.chance(500)) op = source.make_store(address, 8);
    else op = source.make_load(address, 8);
    litmus_thread[hart].push_back(op);
  end
endfunction

function automatic void litmus_store(int unsigned hart, longint unsigned address,
                                     longint unsigned value);
  els_op op = core[hart].source.make_store(address, 8);
  op.data = value;
  litmus_filler(hart);
  litmus_thread[hart].push_back(op);
endfunction

// A probe is a load whose committed value the test reads back
function automatic void litmus_load(int unsigned hart, longint unsigned address);
  els_op op = core[hart].source.make_load(address, 8);
  litmus_filler(hart);
  litmus_thread[hart].push_back(op);
  litmus_probe[hart].push_back(core[hart].source.generated + core[hart].source.script.size() +
                               litmus_thread[hart].size() - 1);
endfunction

function automatic void litmus_fence(int unsigned hart, bit [3:0] predecessor,
                                     bit [3:0] successor);
  if (!litmus_fenced) return;
  litmus_filler(hart);
  litmus_thread[hart].push_back(core[hart].source.make_fence(predecessor, successor));
endfunction

function automatic void litmus_clear();
  for (int hart = 0; hart < HARTS; hart++) begin
    litmus_thread[hart].delete();
    litmus_probe[hart].delete();
  end
endfunction

// Each hart starts its thread after a random delay of its own
task automatic litmus_launch();
  int unsigned start[HARTS];
  int unsigned launched = 0;
  for (int hart = 0; hart < int'(active_harts); hart++) start[hart] = random.below(LITMUS_START_MAX);
  for (int unsigned cycle = 0; launched < active_harts; cycle++) begin
    for (int hart = 0; hart < int'(active_harts); hart++) begin
      if (start[hart] != cycle) continue;
      litmus_filler(hart);
      for (int i = 0; i < litmus_thread[hart].size(); i++) core[hart].source.add(litmus_thread[hart][i]);
      launched++;
    end
    @(posedge clk_i);
  end
  quiesce(LITMUS_QUIET);
endtask

// Committed value of a probe, by its program position
function automatic longint unsigned litmus_value(int unsigned hart, int unsigned probe);
  longint unsigned position = litmus_probe[hart][probe];
  els_op           op;
  if (!core[hart].last_instance.exists(position)) begin
    els_fail($sformatf("litmus: hart %0d probe %0d never dispatched", hart, probe));
    return 0;
  end
  op = core[hart].last_instance[position];
  if (op.commit_cycle == 0 || op.squashed) begin
    els_fail($sformatf("litmus: hart %0d probe %0d (%s) never committed", hart, probe,
                       op.describe()));
  end
  return op.value;
endfunction

// ============================================================================
// Outcomes
// ============================================================================
// Values are named 0 for what the location held before the iteration and 1
// or 2 for the iteration's stores, which carry values of their own.
function automatic longint unsigned litmus_stored(int unsigned which);
  return (longint'(seed) << 32) ^ (longint'(litmus_iteration + 1) << 4) ^ which;
endfunction

function automatic int litmus_name(longint unsigned value, longint unsigned old);
  if (value == litmus_stored(1)) return 1;
  if (value == litmus_stored(2)) return 2;
  if (value == old) return 0;
  return -1;
endfunction

function automatic void litmus_record(string test, string outcome, bit forbidden, string why);
  string key = $sformatf("%s %s", litmus_fenced ? "fenced  " : "unfenced", outcome);
  if (litmus_outcomes.exists(key)) litmus_outcomes[key]++;
  else litmus_outcomes[key] = 1;
  if (forbidden) begin
    litmus_forbidden++;
    els_fail($sformatf("litmus %s seed %0d iteration %0d %s: outcome %s is forbidden, %s", test,
                       seed, litmus_iteration, litmus_fenced ? "fenced" : "unfenced", outcome,
                       why));
  end
endfunction

// A value outside 0, 1 and 2 is shown as 3, which no point takes
function automatic void litmus_cover(string test, int values[$]);
  litmus_cover_test = (test == "litmus_mp") ? 3'd0 : (test == "litmus_sb") ? 3'd1 :
                      (test == "litmus_lb") ? 3'd2 : (test == "litmus_corr") ? 3'd3 :
                      (test == "litmus_cowr") ? 3'd4 : (test == "litmus_2plus2w") ? 3'd5 : 3'd6;
  litmus_cover_fenced  = litmus_fenced;
  litmus_cover_readers = active_harts - 1;
  litmus_cover_values  = '0;
  foreach (values[i]) begin
    if (i < 12) litmus_cover_values[i] = (values[i] < 0 || values[i] > 2) ? 2'd3 : 2'(values[i]);
  end
  litmus_cover_count++;
endfunction

function automatic void litmus_report(string test, string forbidden_list);
  $display("LITMUS %s: %0d iterations, forbidden outcomes checked: %s", test, litmus_iterations,
           forbidden_list);
  foreach (litmus_outcomes[key]) $display("LITMUS %s %s: %0d", test, key, litmus_outcomes[key]);
  $display("LITMUS %s: %0d forbidden outcomes seen", test, litmus_forbidden);
endfunction

// ============================================================================
// Two-location tests
// ============================================================================
// Forbidden under RVWMO, with the fences of the fenced half:
//   MP     fence w,w / fence r,r     r(y)=1 r(x)=0
//   SB     fence rw,rw on both       r(y)=0 r(x)=0
//   LB     fence r,w on both         r(x)=1 r(y)=1
//   CoRR   any                       a younger read of x older in coherence
//   CoWR   any                       r(x)=0, or r(x)=2 while x ends as 1
//   2+2W   fence w,w on both         x ends as 1 and y ends as 1
//   IRIW   fence r,r on the readers  r(x)=1 r(y)=0 and r(y)=1 r(x)=0
// The unfenced halves of MP, SB, LB, 2+2W and IRIW allow every outcome.
task automatic litmus_iteration_of(string test);
  int unsigned     pair = random.below(LITMUS_PAIRS);
  longint unsigned x = litmus_x(pair);
  longint unsigned y = litmus_y(pair);
  longint unsigned x_before = memory.memory.read_word(x);
  longint unsigned y_before = memory.memory.read_word(y);
  longint unsigned one = litmus_stored(1);
  longint unsigned two = litmus_stored(2);
  int              a;
  int              b;
  int              c;
  int              d;

  litmus_clear();
  case (test)
    "litmus_mp": begin
      litmus_store(0, x, one);
      litmus_fence(0, FENCE_W, FENCE_W);
      litmus_store(0, y, one);
      litmus_load(1, y);
      litmus_fence(1, FENCE_R, FENCE_R);
      litmus_load(1, x);
    end
    "litmus_sb": begin
      litmus_store(0, x, one);
      litmus_fence(0, FENCE_R | FENCE_W, FENCE_R | FENCE_W);
      litmus_load(0, y);
      litmus_store(1, y, one);
      litmus_fence(1, FENCE_R | FENCE_W, FENCE_R | FENCE_W);
      litmus_load(1, x);
    end
    "litmus_lb": begin
      litmus_load(0, x);
      litmus_fence(0, FENCE_R, FENCE_W);
      litmus_store(0, y, one);
      litmus_load(1, y);
      litmus_fence(1, FENCE_R, FENCE_W);
      litmus_store(1, x, one);
    end
    "litmus_corr": begin
      litmus_store(0, x, one);
      litmus_store(0, x, two);
      for (int hart = 1; hart < int'(active_harts); hart++) begin
        for (int i = 0; i < 3; i++) begin
          if (i != 0) litmus_fence(hart, FENCE_R, FENCE_R);
          litmus_load(hart, x);
        end
      end
    end
    "litmus_cowr": begin
      litmus_store(0, x, one);
      litmus_fence(0, FENCE_R | FENCE_W, FENCE_R | FENCE_W);
      litmus_load(0, x);
      litmus_store(1, x, two);
    end
    "litmus_2plus2w": begin
      litmus_store(0, x, one);
      litmus_fence(0, FENCE_W, FENCE_W);
      litmus_store(0, y, two);
      litmus_store(1, y, one);
      litmus_fence(1, FENCE_W, FENCE_W);
      litmus_store(1, x, two);
    end
    "litmus_iriw": begin
      litmus_store(0, x, one);
      litmus_store(1, y, one);
      litmus_load(2, x);
      litmus_fence(2, FENCE_R, FENCE_R);
      litmus_load(2, y);
      litmus_load(3, y);
      litmus_fence(3, FENCE_R, FENCE_R);
      litmus_load(3, x);
    end
    default: ;
  endcase
  litmus_launch();

  case (test)
    "litmus_mp": begin
      a = litmus_name(litmus_value(1, 0), y_before);
      b = litmus_name(litmus_value(1, 1), x_before);
      litmus_record(test, $sformatf("y=%0d x=%0d", a, b),
                    a < 0 || b < 0 || (litmus_fenced && a == 1 && b == 0),
                    "the reader saw the flag and then the old data");
      litmus_cover(test, '{a, b});
    end
    "litmus_sb": begin
      a = litmus_name(litmus_value(0, 0), y_before);
      b = litmus_name(litmus_value(1, 0), x_before);
      litmus_record(test, $sformatf("y=%0d x=%0d", a, b),
                    a < 0 || b < 0 || (litmus_fenced && a == 0 && b == 0),
                    "both loads passed the fence ahead of the other hart's store");
      litmus_cover(test, '{a, b});
    end
    "litmus_lb": begin
      a = litmus_name(litmus_value(0, 0), x_before);
      b = litmus_name(litmus_value(1, 0), y_before);
      litmus_record(test, $sformatf("x=%0d y=%0d", a, b),
                    a < 0 || b < 0 || (litmus_fenced && a == 1 && b == 1),
                    "each load saw a store that its own hart made after it");
      litmus_cover(test, '{a, b});
    end
    "litmus_corr": begin
      string outcome = "";
      bit    bad = 1'b0;
      int    reads[$];
      for (int hart = 1; hart < int'(active_harts); hart++) begin
        int previous = 0;
        outcome = {outcome, $sformatf("%sh%0d=", hart == 1 ? "" : " ", hart)};
        for (int i = 0; i < 3; i++) begin
          a = litmus_name(litmus_value(hart, i), x_before);
          reads.push_back(a);
          outcome = {outcome, $sformatf("%0d", a)};
          if (a < previous) bad = 1'b1;
          if (a >= 0) previous = a;
        end
      end
      litmus_record(test, outcome, bad,
                    "a younger load of x read a write older in coherence than an older load did");
      litmus_cover(test, reads);
    end
    "litmus_cowr": begin
      a = litmus_name(litmus_value(0, 0), x_before);
      b = litmus_name(memory.memory.read_word(x), x_before);
      litmus_record(test, $sformatf("x=%0d final=%0d", a, b),
                    a <= 0 || b <= 0 || (a == 2 && b == 1),
                    "the load read a write older in coherence than its own older store");
      litmus_cover(test, '{a, b});
    end
    "litmus_2plus2w": begin
      a = litmus_name(memory.memory.read_word(x), x_before);
      b = litmus_name(memory.memory.read_word(y), y_before);
      litmus_record(test, $sformatf("final x=%0d y=%0d", a, b),
                    a <= 0 || b <= 0 || (litmus_fenced && a == 1 && b == 1),
                    "the coherence orders of x and y form a cycle with the fenced stores");
      litmus_cover(test, '{a, b});
    end
    "litmus_iriw": begin
      a = litmus_name(litmus_value(2, 0), x_before);
      b = litmus_name(litmus_value(2, 1), y_before);
      c = litmus_name(litmus_value(3, 0), y_before);
      d = litmus_name(litmus_value(3, 1), x_before);
      litmus_record(test, $sformatf("h2 x=%0d y=%0d h3 y=%0d x=%0d", a, b, c, d),
                    a < 0 || b < 0 || c < 0 || d < 0 ||
                    (litmus_fenced && a == 1 && b == 0 && c == 1 && d == 0),
                    "the two readers saw the independent stores in opposite orders");
      litmus_cover(test, '{a, b, c, d});
    end
    default: ;
  endcase
endtask

// ============================================================================
// Shared counters
// ============================================================================
// Every hart adds one to one counter with AMOADD.D and to another with an
// LR.D and SC.D loop. The SC is sent only once its LR has committed, because
// its data is the LR's value plus one. Old values of the increments that
// took effect must be every count from the start value up, each once.
function automatic els_op litmus_atomic(int unsigned hart, els_kind_e kind,
                                        longint unsigned address, longint unsigned data);
  els_op op = core[hart].source.make_atomic(kind, address, 8);
  op.amo  = AMO_ADD;
  op.data = data;
  return op;
endfunction

function automatic longint unsigned litmus_committed(int unsigned hart, longint unsigned position,
                                                     output bit done);
  done = 1'b0;
  if (!core[hart].last_instance.exists(position)) return 0;
  if (core[hart].last_instance[position].commit_cycle == 0) return 0;
  done = 1'b1;
  return core[hart].last_instance[position].value;
endfunction

function automatic void litmus_sequence(string what, longint unsigned start,
                                        ref longint unsigned seen[$], int unsigned total);
  bit taken[longint unsigned];
  foreach (seen[i]) begin
    if (seen[i] < start || seen[i] >= start + total || taken.exists(seen[i])) begin
      els_fail($sformatf("litmus counters seed %0d: %s old value %0h is outside %0h..%0h or repeated",
                         seed, what, seen[i], start, start + total - 1));
    end
    taken[seen[i]] = 1'b1;
  end
endfunction

task automatic litmus_counters();
  longint unsigned amo_counter = litmus_x(0);
  longint unsigned lr_counter  = litmus_y(0);
  longint unsigned amo_start   = memory.memory.read_word(amo_counter);
  longint unsigned lr_start    = memory.memory.read_word(lr_counter);
  int unsigned     per_hart    = litmus_iterations;
  int unsigned     amos_left[HARTS];
  int unsigned     increments_left[HARTS];
  int unsigned     phase[HARTS];
  longint unsigned position[HARTS];
  longint unsigned lr_value[HARTS];
  longint unsigned amo_position[HARTS][$];
  longint unsigned amo_seen[$];
  longint unsigned lr_seen[$];
  int unsigned     sc_failures = 0;
  int unsigned     busy;
  int unsigned     total = per_hart * active_harts;

  for (int hart = 0; hart < int'(active_harts); hart++) begin
    amos_left[hart]       = per_hart;
    increments_left[hart] = per_hart;
    phase[hart]           = 0;
  end

  // one step of each hart's loop per cycle
  do begin
    busy = 0;
    for (int hart = 0; hart < int'(active_harts); hart++) begin
      els_program source = core[hart].source;
      bit         done;
      longint unsigned value;
      case (phase[hart])
        0: begin
          if (amos_left[hart] != 0) begin
            litmus_clear();
            litmus_filler(hart);
            litmus_thread[hart].push_back(litmus_atomic(hart, OP_AMO, amo_counter, 1));
            for (int i = 0; i < litmus_thread[hart].size(); i++) source.add(litmus_thread[hart][i]);
            amo_position[hart].push_back(source.generated + source.script.size() - 1);
            amos_left[hart]--;
          end
          if (increments_left[hart] != 0) begin
            source.add(litmus_atomic(hart, OP_LR, lr_counter, 0));
            position[hart] = source.generated + source.script.size() - 1;
            phase[hart]    = 1;
          end
        end
        1: begin
          value = litmus_committed(hart, position[hart], done);
          if (done) begin
            lr_value[hart] = value;
            source.add(litmus_atomic(hart, OP_SC, lr_counter, value + 1));
            position[hart] = source.generated + source.script.size() - 1;
            phase[hart]    = 2;
          end
        end
        default: begin
          value = litmus_committed(hart, position[hart], done);
          if (done) begin
            if (value == 0) begin
              lr_seen.push_back(lr_value[hart]);
              increments_left[hart]--;
            end else begin
              sc_failures++;
            end
            phase[hart] = 0;
          end
        end
      endcase
      if (phase[hart] != 0 || increments_left[hart] != 0 || amos_left[hart] != 0) busy++;
    end
    @(posedge clk_i);
  end while (busy != 0 && !test_ended);
  quiesce(LITMUS_QUIET);

  for (int hart = 0; hart < int'(active_harts); hart++) begin
    for (int i = 0; i < amo_position[hart].size(); i++) begin
      bit              done;
      longint unsigned value = litmus_committed(hart, amo_position[hart][i], done);
      if (!done) els_fail($sformatf("litmus counters: hart %0d AMO %0d never committed", hart, i));
      amo_seen.push_back(value);
    end
  end
  litmus_sequence("AMOADD", amo_start, amo_seen, total);
  litmus_sequence("LR", lr_start, lr_seen, total);
  begin
    longint unsigned amo_final = memory.memory.read_word(amo_counter);
    longint unsigned lr_final  = memory.memory.read_word(lr_counter);
    $display("LITMUS litmus_counters: %0d harts, %0d increments each, %0d SC failures",
             active_harts, per_hart, sc_failures);
    $display("LITMUS litmus_counters: AMO counter %0d (expected %0d), LR/SC counter %0d (expected %0d)",
             amo_final - amo_start, total, lr_final - lr_start, total);
    require(amo_final - amo_start == total,
            $sformatf("litmus counters seed %0d: AMO counter gained %0d, expected %0d", seed,
                      amo_final - amo_start, total));
    require(lr_final - lr_start == total,
            $sformatf("litmus counters seed %0d: LR/SC counter gained %0d, expected %0d", seed,
                      lr_final - lr_start, total));
  end
endtask

// ============================================================================
// Test body
// ============================================================================
task automatic run_litmus(string test);
  for (int hart = 0; hart < int'(active_harts); hart++) core[hart].source.scripted = 1'b1;
  if (test == "litmus_iriw" && HARTS < 4) return;
  if (test == "litmus_counters") begin
    litmus_counters();
    return;
  end
  litmus_outcomes.delete();
  litmus_forbidden = 0;
  for (litmus_iteration = 0; litmus_iteration < litmus_iterations && !test_ended;
       litmus_iteration++) begin
    int unsigned failures = els_failures;
    litmus_fenced = (litmus_iteration % 2) == 0;
    litmus_iteration_of(test);
    if (els_failures != failures) begin
      $display("LITMUS %s seed %0d iteration %0d (%s): %0d failures", test, seed, litmus_iteration,
               litmus_fenced ? "fenced" : "unfenced", els_failures - failures);
    end
  end
  litmus_report(test, test == "litmus_corr" ? "a read older in coherence than the one before it" :
                test == "litmus_cowr" ? "x=0, or x=2 with final=1 (both halves)" :
                test == "litmus_mp" ? "fenced y=1 x=0" :
                test == "litmus_sb" ? "fenced y=0 x=0" :
                test == "litmus_lb" ? "fenced x=1 y=1" :
                test == "litmus_2plus2w" ? "fenced final x=1 y=1" :
                "fenced h2 x=1 y=0 h3 y=1 x=0");
endtask
