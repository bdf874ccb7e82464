// ============================================================================
// efe_direction_unit_tb.sv : direction predictor against its model
// ============================================================================

module efe_direction_unit_tb;

  import efe_config_pkg::*;
  import efe_pkg::*;
  import efe_predict_pkg::*;
  import efe_direction_model_pkg::*;

  // --------------------------------------------------------------------------
  // Settings
  // --------------------------------------------------------------------------
  localparam int unsigned RANDOM_CYCLES = 40_000;
  localparam int unsigned CONTEXTS = 24;
  localparam int unsigned REPORT_LIMIT = 30;
  localparam int unsigned LOOP_RUNS = 40;
  localparam int unsigned LOOP_SETTLED_RUNS = 5;
  localparam int unsigned LOOP_TRAINING_LAG = 16;
  localparam int unsigned TRAIN_DELAY_MAX = 20;
  localparam int unsigned TRAIN_QUEUE_MAX = 32;

  // Loop exits are learned up to 16 trips where a table holds 16 history
  // bits. The formal build's one table of four rows is compared with the
  // model on short loops, but is not expected to learn them.
  localparam int unsigned LONGEST_HISTORY = TAGGED_HISTORY[TAGGED_TABLES-1];
  localparam bit LOOP_LEARNING = (LONGEST_HISTORY >= 16);
  localparam int unsigned LOOP_TRIP_MAX = LOOP_LEARNING ? 16 : LONGEST_HISTORY;

  // --------------------------------------------------------------------------
  // Unit under test
  // --------------------------------------------------------------------------
  logic                                  clk = 1'b0;
  logic                                  rst_n = 1'b0;
  logic                                  tagged_enable;
  logic                                  advance;
  logic                                  hold;
  vpc_t                                  lookup_pc;
  direction_history_t                    lookup_history;
  direction_slot_t    [BRANCH_SLOTS-1:0] slot_seen;
  direction_meta_t                       meta_seen;
  direction_update_t                     update;

  always #5 clk = ~clk;

  efe_direction u_direction (
    .clk_i              (clk),
    .rst_ni             (rst_n),
    .tagged_enable_i    (tagged_enable),
    .advance_i          (advance),
    .hold_i             (hold),
    .lookup_pc_p0_i     (lookup_pc),
    .lookup_history_p0_i(lookup_history),
    .direction_slot_p2_o(slot_seen),
    .direction_meta_p2_o(meta_seen),
    .update_i           (update)
  );

  bind efe_direction efe_direction_checker u_checker (.*);

  // --------------------------------------------------------------------------
  // Random contexts
  // --------------------------------------------------------------------------
  // A context is one block start with its folds and the behaviour of its
  // two branch slots.
  typedef struct {
    vpc_t                    pc;
    direction_history_t      history;
    logic [BRANCH_SLOTS-1:0] outcome_valid;
    int unsigned             bias[BRANCH_SLOTS];
    int unsigned             count;
  } context_t;

  typedef struct {
    int unsigned     context_id;
    direction_meta_t meta;
    int unsigned     due;
  } pending_t;

  context_t           contexts        [CONTEXTS];

  // --------------------------------------------------------------------------
  // Compare
  // --------------------------------------------------------------------------
  efe_direction_model model;
  string              phase;
  int unsigned        cycle;
  int unsigned        compared;
  int unsigned        mismatched;
  int unsigned        directed_checks;
  int unsigned        directed_failed;
  int unsigned        reported;

  function automatic void field(string name, logic [63:0] seen, logic [63:0] want,
                                inout string text);
    if (seen !== want) text = {text, $sformatf(" %s=%0h/%0h", name, seen, want)};
  endfunction

  // Every slot and metadata field of P2, as name=seen/expected
  function automatic string differences();
    string           text;
    direction_meta_t want;
    want = model.p2_meta;
    text = "";
    for (int slot = 0; slot < BRANCH_SLOTS; slot++) begin
      field($sformatf("taken[%0d]", slot), 64'(slot_seen[slot].taken),
            64'(model.p2_slot[slot].taken), text);
      field($sformatf("low_confidence[%0d]", slot), 64'(slot_seen[slot].low_confidence),
            64'(model.p2_slot[slot].low_confidence), text);
    end
    field("bimodal_index", 64'(meta_seen.bimodal_index), 64'(want.bimodal_index), text);
    field("bimodal_counter", 64'(meta_seen.bimodal_counter), 64'(want.bimodal_counter), text);
    for (int table_id = 0; table_id < TAGGED_TABLES; table_id++) begin
      field($sformatf("index[%0d]", table_id), 64'(meta_seen.index[table_id]),
            64'(want.index[table_id]), text);
      field($sformatf("tag[%0d]", table_id), 64'(meta_seen.tag[table_id]), 64'(want.tag[table_id]),
            text);
    end
    field("provider", 64'(meta_seen.provider), 64'(want.provider), text);
    field("provider_counter", 64'(meta_seen.provider_counter), 64'(want.provider_counter), text);
    field("alternate_taken", 64'(meta_seen.alternate_taken), 64'(want.alternate_taken), text);
    field("not_useful", 64'(meta_seen.not_useful), 64'(want.not_useful), text);
    return text;
  endfunction

  function automatic void compare();
    string text;
    if (!model.p2_valid) return;
    compared++;
    text = differences();
    if (text != "") begin
      mismatched++;
      if (reported++ < REPORT_LIMIT)
        $display("%s cycle %0d: pc %0h seen/expected%s", phase, cycle, vpc_full(model.p2_pc), text);
    end
  endfunction

  function automatic void check(bit condition, string text);
    directed_checks++;
    if (!condition) begin
      directed_failed++;
      if (reported++ < REPORT_LIMIT) $display("%s cycle %0d: %s", phase, cycle, text);
    end
  endfunction

  // --------------------------------------------------------------------------
  // Cycle
  // --------------------------------------------------------------------------
  // Inputs are set at the falling edge, the model takes the cycle, and the
  // outputs after the next rising edge are compared at the next falling edge.
  task automatic tick(bit lookup_advance, vpc_t pc, direction_history_t history,
                      direction_update_t training);
    advance        = lookup_advance;
    hold           = model.p2_valid && !lookup_advance;
    lookup_pc      = pc;
    lookup_history = history;
    update         = training;
    model.step(lookup_advance, pc, history, tagged_enable, training);
    @(negedge clk);
    cycle++;
    compare();
  endtask

  function automatic vpc_t random_pc();
    vpc_t pc;
    pc              = '0;
    pc.address      = VA_BITS'({$urandom, $urandom});
    pc.address[0]   = 1'b0;
    pc.noncanonical = 1'b0;
    return pc;
  endfunction

  function automatic direction_history_t random_history();
    logic [$bits(direction_history_t)+31:0] bits;
    for (int word = 0; word <= $bits(direction_history_t) / 32; word++)
    bits[word*32+:32] = $urandom;
    return direction_history_t'(bits[$bits(direction_history_t)-1:0]);
  endfunction

  function automatic direction_meta_t random_meta();
    logic            [$bits(direction_meta_t)+31:0] bits;
    direction_meta_t                                meta;
    for (int word = 0; word <= $bits(direction_meta_t) / 32; word++) bits[word*32+:32] = $urandom;
    meta          = direction_meta_t'(bits[$bits(direction_meta_t)-1:0]);
    meta.provider = TABLE_ID_W'($urandom_range(0, TAGGED_TABLES));
    if ($urandom_range(0, 9) < 8) meta.not_useful = '0;
    return meta;
  endfunction

  task automatic idle(int unsigned cycles);
    repeat (cycles) tick(1'b0, random_pc(), random_history(), '0);
  endtask

  // A context with a row that the walk writes in this cycle, so that its
  // read is forwarded
  function automatic int walk_row_context(int unsigned row);
    for (int id = 0; id < CONTEXTS; id++)
    for (int table_id = 0; table_id < TAGGED_TABLES; table_id++)
    if (tagged_index(contexts[id].pc, contexts[id].history, table_id) == row) return id;
    for (int id = 0; id < CONTEXTS; id++) if (bimodal_index(contexts[id].pc) == row) return id;
    return -1;
  endfunction

  // Reset, then the clear walk over the largest table. Lookups during the
  // walk are made only when the tables hold known rows from an earlier walk.
  task automatic reset_and_clear(bit walk_lookups = 1'b0);
    direction_update_t clear;
    advance = 1'b0;
    hold    = 1'b0;
    update  = '0;
    rst_n   = 1'b0;
    model.reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    clear = '0;
    for (int unsigned row = 0; row < CLEAR_ROWS; row++) begin
      clear.clear     = 1'b1;
      clear.clear_row = CLEAR_ROW_W'(row);
      if (walk_lookups && ($urandom_range(0, 1) == 0 || walk_row_context(row) >= 0)) begin
        int id;
        id = walk_row_context(row);
        if (id < 0) id = $urandom_range(0, CONTEXTS - 1);
        tick(1'b1, contexts[id].pc, contexts[id].history, clear);
      end else begin
        tick(1'b0, random_pc(), random_history(), clear);
      end
    end
    idle(2);
  endtask

  // Lookup of one block, its P2 result on return
  task automatic lookup(vpc_t pc, direction_history_t history);
    tick(1'b1, pc, history, '0);
    tick(1'b1, random_pc(), random_history(), '0);
  endtask

  task automatic train(direction_meta_t meta, logic [BRANCH_SLOTS-1:0] outcome_valid,
                       logic [BRANCH_SLOTS-1:0] outcome_taken, bit training_enable = 1'b1);
    direction_update_t training;
    training               = '0;
    training.valid         = 1'b1;
    training.tagged_enable = training_enable;
    training.meta          = meta;
    training.outcome_valid = outcome_valid;
    training.outcome_taken = outcome_taken;
    tick(1'b0, random_pc(), random_history(), training);
  endtask

  // --------------------------------------------------------------------------
  // Folded history from a global history, newest bit first
  // --------------------------------------------------------------------------
  function automatic logic [31:0] fold(bit history[$], int unsigned length, int unsigned width);
    logic [31:0] result;
    result = '0;
    for (int unsigned position = 0; position < length; position++)
    if (position < history.size()) result[position%width] ^= history[position];
    return result;
  endfunction

  function automatic direction_history_t folds_of(bit history[$]);
    direction_history_t folds;
    for (int table_id = 0; table_id < TAGGED_TABLES; table_id++) begin
      folds.index_fold[table_id] =
        TAGGED_INDEX_W'(fold(history, TAGGED_HISTORY[table_id], TAGGED_INDEX_W));
      folds.tag_fold[table_id] =
        TAGGED_TAG_W'(fold(history, TAGGED_HISTORY[table_id], TAGGED_TAG_W));
      folds.tag_fold_short[table_id] = (TAGGED_TAG_W - 1)
        '(fold(history, TAGGED_HISTORY[table_id], TAGGED_TAG_W - 1));
    end
    return folds;
  endfunction

  // --------------------------------------------------------------------------
  // Directed: allocation into a longer table at each mispredict
  // --------------------------------------------------------------------------
  // Alternating outcomes of one branch mispredict every time, so each
  // training moves the provider one table longer until the longest.
  task automatic directed_allocation();
    vpc_t               pc;
    direction_history_t history;
    bit                 outcome;
    phase   = "allocation";
    pc      = random_pc();
    history = random_history();
    outcome = 1'b1;
    for (int step = 0; step <= TAGGED_TABLES + 1; step++) begin
      int unsigned provider_expected;
      provider_expected = (step < TAGGED_TABLES) ? step : TAGGED_TABLES;
      lookup(pc, history);
      check(int'(meta_seen.provider) == provider_expected, $sformatf(
            "step %0d: provider %0d, expected %0d", step, meta_seen.provider, provider_expected));
      if (step > 0 && step <= TAGGED_TABLES)
        check(
          meta_seen.provider_counter[0] == (outcome ? 3'd3 : 3'd4) &&
              meta_seen.provider_counter[1] == 3'd3,
          $sformatf("step %0d: new entry counters %0h", step, meta_seen.provider_counter));
      check(slot_seen[0].taken != outcome, $sformatf("step %0d: not a mispredict", step));
      train(model.p2_meta, 2'b01, {1'b0, outcome});
      outcome = !outcome;
    end

    // The enable of the cycle in which the lookup leaves P1 decides
    tagged_enable = 1'b1;
    tick(1'b1, pc, history, '0);
    tagged_enable = 1'b0;
    tick(1'b1, random_pc(), random_history(), '0);
    check(meta_seen.provider == 0, $sformatf("enable off in P1: provider %0d", meta_seen.provider));
    tick(1'b1, pc, history, '0);
    tagged_enable = 1'b1;
    tick(1'b1, random_pc(), random_history(), '0);
    check(int'(meta_seen.provider) == TAGGED_TABLES, $sformatf(
          "enable on in P1: provider %0d", meta_seen.provider));
  endtask

  // --------------------------------------------------------------------------
  // Directed: a useful entry is not replaced
  // --------------------------------------------------------------------------
  // Block A gets a table 0 entry that is right where the bimodal table is
  // wrong, which sets its useful bit. Block B maps to the same table 0 row
  // with another tag, and its mispredict must allocate past that row.
  task automatic directed_useful();
    vpc_t                                    pc_a;
    vpc_t                                    pc_b;
    direction_history_t                      history_a;
    direction_history_t                      history_b;
    logic               [TAGGED_INDEX_W-1:0] row_a;
    direction_meta_t                         failing;
    int unsigned                             failures;
    phase = "useful";
    pc_a = random_pc();
    history_a = random_history();
    pc_b = pc_a;
    pc_b.address[1] = !pc_a.address[1];
    history_b = random_history();
    row_a = tagged_index(pc_a, history_a, 0);
    history_b.index_fold[0] = row_a ^ pc_b.address[TAGGED_INDEX_W:1] ^
      pc_b.address[2*TAGGED_INDEX_W:TAGGED_INDEX_W+1];
    if (tagged_tag(pc_b, history_b, 0) == tagged_tag(pc_a, history_a, 0))
      history_b.tag_fold[0] ^= 1;

    // A: bimodal to strongly not taken, then a taken outcome allocates
    lookup(pc_a, history_a);
    train(model.p2_meta, 2'b01, 2'b00);
    lookup(pc_a, history_a);
    train(model.p2_meta, 2'b01, 2'b01);
    lookup(pc_a, history_a);
    check(meta_seen.provider == 1 && slot_seen[0].taken && !meta_seen.alternate_taken[0], $sformatf(
          "A: provider %0d taken %0d alternate %0d",
          meta_seen.provider,
          slot_seen[0].taken,
          meta_seen.alternate_taken[0]
          ));
    train(model.p2_meta, 2'b01, 2'b01);
    lookup(pc_a, history_a);
    check(!meta_seen.not_useful[0], "A: useful bit not set");

    // B misses on the useful row and mispredicts
    lookup(pc_b, history_b);
    check(meta_seen.index[0] == row_a && meta_seen.provider == 0 && !meta_seen.not_useful[0],
          $sformatf(
          "B: row %0h provider %0d not_useful %b",
          meta_seen.index[0],
          meta_seen.provider,
          meta_seen.not_useful
          ));
    train(model.p2_meta, 2'b01, 2'b01);

    // A keeps its entry, and B went to table 1 where there is one
    lookup(pc_a, history_a);
    check(meta_seen.provider == 1 && meta_seen.provider_counter[0] == 3'd5, $sformatf(
          "A after B: provider %0d counter %0d", meta_seen.provider, meta_seen.provider_counter[0]
          ));
    lookup(pc_b, history_b);
    check(int'(meta_seen.provider) == ((TAGGED_TABLES > 1) ? 2 : 0), $sformatf(
          "B after training: provider %0d", meta_seen.provider));

    // The 256th failed allocation clears every useful bit. B's failed in
    // the one-table build.
    failures                = (TAGGED_TABLES > 1) ? 0 : 1;
    failing                 = '0;
    failing.bimodal_index   = ~bimodal_index(pc_a);
    failing.bimodal_counter = {2'd1, 2'd1};
    for (; failures < 255; failures++) train(failing, 2'b01, 2'b01);
    lookup(pc_a, history_a);
    check(!meta_seen.not_useful[0], "A: useful bit cleared before the 256th failure");
    train(failing, 2'b01, 2'b01);
    lookup(pc_a, history_a);
    check(
      meta_seen.not_useful[0] && meta_seen.provider == 1, $sformatf(
      "A after 256 failures: not_useful %b provider %0d", meta_seen.not_useful, meta_seen.provider
      ));
  endtask

  // --------------------------------------------------------------------------
  // Directed: a read of a row written in the same cycle is forwarded
  // --------------------------------------------------------------------------
  task automatic directed_forward();
    vpc_t               pc;
    direction_history_t history;
    direction_meta_t    meta;
    direction_update_t  training;
    phase   = "forward";
    pc      = random_pc();
    history = random_history();

    // Bimodal counters to 3 with the tagged tables off at training
    lookup(pc, history);
    train(model.p2_meta, 2'b11, 2'b11, 1'b0);
    lookup(pc, history);
    meta = model.p2_meta;
    train(meta, 2'b11, 2'b11, 1'b0);
    lookup(pc, history);
    check(meta_seen.bimodal_counter == {2'd3, 2'd3}, "bimodal counters did not reach 3");

    // The same block read again while a stale update rewrites its row
    training               = '0;
    training.valid         = 1'b1;
    training.meta          = meta;
    training.outcome_valid = 2'b01;
    training.outcome_taken = 2'b00;
    tick(1'b1, pc, history, training);
    tick(1'b1, random_pc(), random_history(), '0);
    check(
      meta_seen.bimodal_counter == {2'd2, 2'd1} && !slot_seen[0].taken &&
          slot_seen[0].low_confidence && slot_seen[1].taken,
      $sformatf("read in the write cycle gave %0h", meta_seen.bimodal_counter));
    lookup(pc, history);
    check(meta_seen.bimodal_counter == {2'd2, 2'd1}, $sformatf(
          "row after the write %0h", meta_seen.bimodal_counter));
  endtask

  // --------------------------------------------------------------------------
  // Directed: loop exit
  // --------------------------------------------------------------------------
  // One conditional branch taken trips - 1 times and then not taken, with
  // the global history holding its own outcomes. Each block is trained
  // LOOP_TRAINING_LAG blocks after its prediction, as at commit. The last
  // runs must be predicted without a mispredict.
  task automatic directed_loop(int unsigned trips, output int unsigned settled_mispredicts);
    vpc_t            pc;
    bit              history        [$];
    direction_meta_t lagging_meta   [$];
    bit              lagging_outcome[$];
    phase               = $sformatf("loop %0d", trips);
    pc                  = random_pc();
    settled_mispredicts = 0;
    for (int unsigned run = 0; run < LOOP_RUNS; run++) begin
      for (int unsigned trip = 0; trip < trips; trip++) begin
        bit outcome;
        outcome = (trip != trips - 1);
        lookup(pc, folds_of(history));
        if (run >= LOOP_RUNS - LOOP_SETTLED_RUNS && slot_seen[0].taken != outcome)
          settled_mispredicts++;
        lagging_meta.push_back(model.p2_meta);
        lagging_outcome.push_back(outcome);
        if (lagging_meta.size() > LOOP_TRAINING_LAG)
          train(lagging_meta.pop_front(), 2'b01, {1'b0, lagging_outcome.pop_front()});
        else idle(1);
        history.push_front(outcome);
        if (history.size() > LONGEST_HISTORY) void'(history.pop_back());
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Random lookups and training
  // --------------------------------------------------------------------------

  function automatic bit outcome_of(int unsigned bias, int unsigned count);
    case (bias)
      0:       return 1'b1;
      1:       return 1'b0;
      2:       return $urandom_range(0, 9) != 0;
      3:       return $urandom_range(0, 9) == 0;
      4:       return (count % 3) != 2;
      default: return $urandom_range(0, 1) == 1;
    endcase
  endfunction

  // Half the contexts share a few start PCs and folds, so rows and tags
  // collide and reads meet writes to their rows.
  function automatic void make_contexts();
    vpc_t               shared_pc     [4];
    direction_history_t shared_history[4];
    for (int index = 0; index < 4; index++) begin
      shared_pc[index]      = random_pc();
      shared_history[index] = random_history();
    end
    for (int id = 0; id < CONTEXTS; id++) begin
      contexts[id].pc = ($urandom_range(0, 1) == 0) ? shared_pc[$urandom_range(0, 3)] : random_pc();
      contexts[id].history = ($urandom_range(0, 1) == 0) ? shared_history[$urandom_range(0, 3)] :
        random_history();
      case ($urandom_range(
        0, 5
      ))
        0, 1:    contexts[id].outcome_valid = 2'b01;
        2, 3:    contexts[id].outcome_valid = 2'b11;
        4:       contexts[id].outcome_valid = 2'b10;
        default: contexts[id].outcome_valid = 2'b00;
      endcase
      for (int slot = 0; slot < BRANCH_SLOTS; slot++)
      contexts[id].bias[slot] = $urandom_range(0, 5);
      contexts[id].count = 0;
    end
  endfunction

  task automatic random_phase(int unsigned cycles);
    pending_t pending    [$];
    int       p1_context;
    int       p2_context;
    phase      = "random";
    p1_context = -1;
    make_contexts();
    for (int unsigned step = 0; step < cycles; step++) begin
      bit                 lookup_advance;
      vpc_t               pc;
      direction_history_t history;
      direction_update_t  training;
      int                 context_id;
      bit                 p1_was_valid;

      // Reset in mid-traffic, once
      if (step == cycles * 3 / 4) begin
        reset_and_clear(1'b1);
        pending.delete();
        p1_context = -1;
        phase      = "random";
      end

      if ($urandom_range(0, 999) < 3) tagged_enable = !tagged_enable;

      lookup_advance = ($urandom_range(0, 3) != 0);
      context_id     = $urandom_range(0, CONTEXTS - 1);
      pc             = lookup_advance ? contexts[context_id].pc : random_pc();
      history        = lookup_advance ? contexts[context_id].history : random_history();

      // Training of an earlier prediction, or one with arbitrary metadata
      training       = '0;
      if (pending.size() != 0 && pending[0].due <= cycle && $urandom_range(0, 9) < 7) begin
        pending_t    item;
        int unsigned id;
        item                   = pending.pop_front();
        id                     = item.context_id;
        training.valid         = 1'b1;
        training.tagged_enable = ($urandom_range(0, 99) < 3) ? !tagged_enable : tagged_enable;
        training.meta          = item.meta;
        training.outcome_valid = contexts[id].outcome_valid;
        for (int slot = 0; slot < BRANCH_SLOTS; slot++)
        training.outcome_taken[slot] = contexts[id].outcome_valid[slot] &&
          outcome_of(contexts[id].bias[slot], contexts[id].count);
        contexts[id].count++;
      end else if ($urandom_range(0, 99) < 15) begin
        training.valid         = 1'b1;
        training.tagged_enable = tagged_enable;
        training.meta          = random_meta();
        training.outcome_valid = BRANCH_SLOTS'($urandom_range(1, 3));
        training.outcome_taken = BRANCH_SLOTS'($urandom);
      end

      p1_was_valid = model.p1_valid;
      tick(lookup_advance, pc, history, training);

      // Follow which context reached P2 and queue its training
      if (lookup_advance) begin
        p2_context = p1_was_valid ? p1_context : -1;
        p1_context = context_id;
        if (p2_context >= 0)
          pending.push_back('{p2_context, model.p2_meta, cycle + $urandom_range(0, TRAIN_DELAY_MAX)
                            });
        if (pending.size() > TRAIN_QUEUE_MAX) void'(pending.pop_front());
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Sequence
  // --------------------------------------------------------------------------
  initial begin
    int unsigned seed;
    int unsigned random_cycles;
    int unsigned loop_failures;
    model = new();
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("random_cycles=%d", random_cycles)) random_cycles = RANDOM_CYCLES;
    void'($urandom(seed));

    phase          = "reset";
    tagged_enable  = 1'b1;
    advance        = 1'b0;
    hold           = 1'b0;
    lookup_pc      = '0;
    lookup_history = '0;
    update         = '0;

    reset_and_clear();
    directed_allocation();
    reset_and_clear();
    directed_useful();
    reset_and_clear();
    directed_forward();

    loop_failures = 0;
    for (int unsigned trips = 2; trips <= LOOP_TRIP_MAX; trips++) begin
      int unsigned settled;
      reset_and_clear();
      directed_loop(trips, settled);
      if (settled != 0 && LOOP_LEARNING) begin
        loop_failures++;
        $display("loop of %0d trips: %0d mispredicts in the last %0d runs", trips, settled,
                 LOOP_SETTLED_RUNS);
      end
    end
    if (!LOOP_LEARNING)
      $display(
        "loops of up to %0d trips compared with the model, learning not checked", LOOP_TRIP_MAX
      );

    reset_and_clear();
    random_phase(random_cycles);

    $display("direction seed %0d: %0d results compared, %0d mismatched", seed, compared,
             mismatched);
    $display("direction seed %0d: %0d directed checks, %0d failed, %0d loops not learned", seed,
             directed_checks, directed_failed, loop_failures);
    $display(
      "direction model: %0d allocations, %0d failed, %0d useful clears, %0d forwarded reads",
      model.allocations, model.failed_allocations, model.useful_clears, model.forwarded_reads);
    $display("direction model: %0d useful clears in a training that also set or cleared a bit",
             model.useful_clears_with_change);
    if (mismatched == 0 && directed_failed == 0 && loop_failures == 0 && compared > 0)
      $display("PASS");
    else $error("FAIL");
    $finish;
  end

endmodule : efe_direction_unit_tb
