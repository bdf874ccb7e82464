-- ============================================================================
-- els_pipeline_wait.m : pipeline model with store data, retry and wait table
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes and rule switches
-- ----------------------------------------------------------------------------
const
  PROGRAM_SIZE : 3;
  LOAD_SLOTS   : 3;
  STORE_SLOTS  : 2;
  LOSS_LIMIT   : 0;
  RETRY_LIMIT  : 1;
  TEST_COUNT   : 5;
  VERSION_MAX  : LOSS_LIMIT + PROGRAM_SIZE;

  -- Rule switches. Each true value is the rule of the plan or the model's
  -- fix, and false brings back the failing form for a counterexample run.
  PARK_SEES_L2_WAKES   : true;
  CLAMP_RAISED_REPLAY  : true;
  CLAMP_CHECKS         : true;
  LIMIT_SEES_NEW_CHECK : true;
  S3_BYPASS            : true;
  L3_IN_SEARCHES       : true;
  DATA_PARK_SEES_WRITE : true;
  RETRY_TIMER          : true;
  WAIT_CHECK_AT_START  : true;

type
  pos_t        : 0..PROGRAM_SIZE-1;
  count_t      : 0..PROGRAM_SIZE;
  load_slot_t  : 0..LOAD_SLOTS-1;
  load_pick_t  : 0..LOAD_SLOTS;
  store_slot_t : 0..STORE_SLOTS-1;
  store_pick_t : 0..STORE_SLOTS;
  line_t       : 0..1;
  line_pick_t  : 0..2;
  loss_pick_t  : 2..2;
  version_t    : 0..VERSION_MAX;
  loss_count_t : 0..LOSS_LIMIT;
  retry_count_t : 0..RETRY_LIMIT;
  store_event_t : 0..2*STORE_SLOTS;
  wait_t       : 0..1;
  test_t       : 0..TEST_COUNT-1;

  kind_t     : enum { NO_KIND, LOAD, STORE, FENCE };
  response_t : enum { HIT, MISS, TLB_MISS, RETRY };
  wake_t     : enum { NO_WAKE, REFILL, RETRY_TIMEOUT };

  -- WAITING  not issued yet
  -- PIPE     in L1, L2 or L3
  -- READY    parked and woken, waits for the replay scheduler
  load_state_t : enum { FREE, WAITING, PIPE, PARK_FILL, PARK_REFILL, PARK_RETRY,
                        PARK_DATA, PARK_ADDRESSES, READY, PERFORMED };

  instruction_t : record
    kind : kind_t;
    line : line_t;
  end;

  load_entry_t : record
    state     : load_state_t;
    fence     : boolean;
    pos       : pos_t;
    line      : line_t;
    known     : boolean;
    wait      : boolean;
    version   : version_t;
    forwarded : boolean;
    source    : pos_t;
    snapshot  : array[line_t] of version_t;
  end;

  store_entry_t : record
    valid     : boolean;
    pos       : pos_t;
    line      : line_t;
    issued    : boolean;
    known     : boolean;
    completed : boolean;
    data      : boolean;
    committed : boolean;
  end;

  stage_t : record
    valid : boolean;
    slot  : load_slot_t;
  end;

  -- L3 holds the registered response and the wake events of the L2 cycle
  load_l3_t : record
    valid     : boolean;
    slot      : load_slot_t;
    response  : response_t;
    version   : version_t;
    forwarded : boolean;
    source    : pos_t;
    fill_l2   : boolean;
    refill_l2 : boolean;
    any_l2    : boolean;
  end;

  store_stage_t : record
    valid : boolean;
    slot  : store_slot_t;
  end;

  mask_t : array[load_slot_t] of boolean;

  store_s4_t : record
    valid : boolean;
    slot  : store_slot_t;
    mask  : mask_t;
  end;

  loss_stage_t : record
    valid : boolean;
    line  : line_t;
    mask  : mask_t;
  end;

  replay_t : record
    valid : boolean;
    pos   : pos_t;
    wait  : wait_t;
  end;

var
  test           : test_t;
  program        : array[pos_t] of instruction_t;
  size           : count_t;
  head           : count_t;
  tail           : count_t;
  load_queue     : array[load_slot_t] of load_entry_t;
  store_queue    : array[store_slot_t] of store_entry_t;

  load_l1        : stage_t;
  load_l2        : stage_t;
  load_l3        : load_l3_t;
  store_s1       : store_stage_t;
  store_s2       : store_stage_t;
  store_s3       : store_stage_t;
  store_s4       : store_s4_t;
  loss_c1        : loss_stage_t;
  loss_c2        : loss_stage_t;
  replay_out     : replay_t;
  replay_raised  : replay_t;

  issue_allowed  : boolean;
  dispatch_block : boolean;
  commit_limit   : count_t;

  present        : array[line_t] of boolean;
  handle         : array[line_t] of boolean;
  refill_pending : boolean;

  -- Ghost record of the coherence order and of what commit has seen
  latest         : array[line_t] of version_t;
  seen           : array[line_t] of version_t;
  floor          : array[line_t] of version_t;
  losses         : loss_count_t;
  retries        : retry_count_t;

  -- Load-wait table, one bit per program position as the PC hash
  wait_table     : array[pos_t] of boolean;

-- ============================================================================
-- Helpers
-- ============================================================================
procedure clear_load(slot : load_slot_t);
begin
  undefine load_queue[slot];
  load_queue[slot].state := FREE;
  load_queue[slot].fence := false;
end;

procedure clear_store(slot : store_slot_t);
begin
  undefine store_queue[slot];
  store_queue[slot].valid := false;
end;

procedure clear_mask(var mask : mask_t);
begin
  for i : load_slot_t do
    mask[i] := false;
  endfor;
end;

procedure clear_stage(var stage : stage_t);
begin
  undefine stage;
  stage.valid := false;
end;

procedure clear_l3();
begin
  undefine load_l3;
  load_l3.valid := false;
end;

procedure clear_store_stage(var stage : store_stage_t);
begin
  undefine stage;
  stage.valid := false;
end;

procedure clear_s4();
begin
  undefine store_s4;
  store_s4.valid := false;
end;

procedure clear_loss(var stage : loss_stage_t);
begin
  undefine stage;
  stage.valid := false;
end;

procedure clear_replay(var replay : replay_t);
begin
  undefine replay;
  replay.valid := false;
end;

function mask_empty(mask : mask_t) : boolean;
begin
  return forall i : load_slot_t do !mask[i] endforall;
end;

-- Oldest load position in a mask, or PROGRAM_SIZE
function mask_oldest(mask : mask_t) : count_t;
var oldest : count_t;
begin
  oldest := PROGRAM_SIZE;
  for i : load_slot_t do
    if mask[i] & load_queue[i].state != FREE then
      if load_queue[i].pos < oldest then
        oldest := load_queue[i].pos;
      endif;
    endif;
  endfor;
  return oldest;
end;

function store_drained_below(q : pos_t) : boolean;
begin
  return forall j : store_slot_t do
    !store_queue[j].valid | store_queue[j].pos >= q
  endforall;
end;

-- Youngest older store of the line with a known address, or PROGRAM_SIZE.
-- The S3 address of this cycle counts when the bypass is on.
function forward_position(q : pos_t; x : line_t; s3 : store_stage_t) : count_t;
var source : count_t;
    known  : boolean;
begin
  source := PROGRAM_SIZE;
  for j : store_slot_t do
    if store_queue[j].valid then
      known := store_queue[j].known;
      if S3_BYPASS & s3.valid then
        if s3.slot = j then
          known := true;
        endif;
      endif;
      if known & store_queue[j].pos < q & store_queue[j].line = x then
        if source = PROGRAM_SIZE then
          source := store_queue[j].pos;
        elsif store_queue[j].pos > source then
          source := store_queue[j].pos;
        endif;
      endif;
    endif;
  endfor;
  return source;
end;

-- Oldest load-queue entry that is an ordering predecessor for line x
function oldest_predecessor(x : line_t) : count_t;
var oldest : count_t;
begin
  oldest := PROGRAM_SIZE;
  for i : load_slot_t do
    if load_queue[i].state != FREE & load_queue[i].state != PERFORMED then
      if load_queue[i].fence | !load_queue[i].known | load_queue[i].line = x then
        if load_queue[i].pos < oldest then
          oldest := load_queue[i].pos;
        endif;
      endif;
    endif;
  endfor;
  return oldest;
end;

function oldest_unperformed() : count_t;
var oldest : count_t;
begin
  oldest := PROGRAM_SIZE;
  for i : load_slot_t do
    if load_queue[i].state != FREE & load_queue[i].state != PERFORMED then
      if load_queue[i].pos < oldest then
        oldest := load_queue[i].pos;
      endif;
    endif;
  endfor;
  return oldest;
end;

function store_slot_of(q : pos_t) : store_slot_t;
var slot : store_slot_t;
begin
  for j : store_slot_t do
    if store_queue[j].valid then
      if store_queue[j].pos = q then
        slot := j;
      endif;
    endif;
  endfor;
  return slot;
end;

-- An older store address not yet written into the queue. The address that
-- S3 writes in this cycle counts as known only in the failing form.
function older_address_unknown(q : pos_t; s3 : store_stage_t) : boolean;
var unknown : boolean;
begin
  unknown := false;
  for j : store_slot_t do
    if store_queue[j].valid then
      if store_queue[j].pos < q & !store_queue[j].known then
        if WAIT_CHECK_AT_START | !s3.valid then
          unknown := true;
        elsif s3.slot != j then
          unknown := true;
        endif;
      endif;
    endif;
  endfor;
  return unknown;
end;

function min_count(a : count_t; b : count_t) : count_t;
begin
  if a < b then
    return a;
  endif;
  return b;
end;

-- A fence point is the latest read or drain among its predecessors, so
-- every younger fence takes the versions current at one.
procedure raise_fence_points(q : pos_t);
begin
  for i : load_slot_t do
    if load_queue[i].fence & load_queue[i].state != FREE then
      if load_queue[i].pos > q then
        for y : line_t do
          if latest[y] > load_queue[i].snapshot[y] then
            load_queue[i].snapshot[y] := latest[y];
          endif;
        endfor;
      endif;
    endif;
  endfor;
end;

-- ----------------------------------------------------------------------------
-- Kill
-- ----------------------------------------------------------------------------
-- Inclusive kill at position k. Pipe stages, masks and a replay of a killed
-- load go with it.
procedure kill(k : pos_t);
begin
  assert k >= head "kill reaches a committed operation";

  if load_l1.valid then
    if load_queue[load_l1.slot].pos >= k then clear_stage(load_l1); endif;
  endif;
  if load_l2.valid then
    if load_queue[load_l2.slot].pos >= k then clear_stage(load_l2); endif;
  endif;
  if load_l3.valid then
    if load_queue[load_l3.slot].pos >= k then clear_l3(); endif;
  endif;
  if store_s1.valid then
    if store_queue[store_s1.slot].pos >= k then clear_store_stage(store_s1); endif;
  endif;
  if store_s2.valid then
    if store_queue[store_s2.slot].pos >= k then clear_store_stage(store_s2); endif;
  endif;
  if store_s3.valid then
    if store_queue[store_s3.slot].pos >= k then clear_store_stage(store_s3); endif;
  endif;
  if store_s4.valid then
    if store_queue[store_s4.slot].pos >= k then clear_s4(); endif;
  endif;
  if replay_out.valid then
    if replay_out.pos >= k then clear_replay(replay_out); endif;
  endif;
  if replay_raised.valid then
    if replay_raised.pos >= k then clear_replay(replay_raised); endif;
  endif;

  for i : load_slot_t do
    if load_queue[i].state != FREE then
      if load_queue[i].pos >= k then
        if store_s4.valid then store_s4.mask[i] := false; endif;
        if loss_c1.valid then loss_c1.mask[i] := false; endif;
        if loss_c2.valid then loss_c2.mask[i] := false; endif;
        clear_load(i);
      endif;
    endif;
  endfor;
  for j : store_slot_t do
    if store_queue[j].valid then
      if store_queue[j].pos >= k then
        assert !store_queue[j].committed "kill reaches a committed store";
        clear_store(j);
      endif;
    endif;
  endfor;
  tail := k;
end;

-- ----------------------------------------------------------------------------
-- Commit checks
-- ----------------------------------------------------------------------------
procedure commit_load(slot : load_slot_t);
var x      : line_t;
    source : count_t;
begin
  if load_queue[slot].fence then
    for y : line_t do
      if load_queue[slot].snapshot[y] > floor[y] then
        floor[y] := load_queue[slot].snapshot[y];
      endif;
    endfor;
  else
    x := load_queue[slot].line;
    source := PROGRAM_SIZE;
    for j : store_slot_t do
      if store_queue[j].valid then
        if store_queue[j].pos < load_queue[slot].pos & store_queue[j].line = x then
          source := store_queue[j].pos;
        endif;
      endif;
    endfor;
    if load_queue[slot].forwarded then
      assert source = load_queue[slot].source "forward not from the youngest older store";
    else
      assert source = PROGRAM_SIZE "load missed its own older store";
      assert load_queue[slot].version >= seen[x] "stale load committed (CoRR)";
      assert load_queue[slot].version >= floor[x] "stale load committed (fence)";
      seen[x] := load_queue[slot].version;
    endif;
  endif;
  clear_load(slot);
end;

-- ----------------------------------------------------------------------------
-- Reset and programs
-- ----------------------------------------------------------------------------
procedure give(kind : kind_t; x : line_t);
begin
  program[size].kind := kind;
  if kind != FENCE then
    program[size].line := x;
  endif;
  size := size + 1;
end;

procedure initialize();
begin
  for p : pos_t do
    program[p].kind := NO_KIND;
    undefine program[p].line;
  endfor;
  size := 0;
  switch test
  case 0:
    give(STORE, 0); give(LOAD, 0); give(LOAD, 0);
  case 1:
    give(LOAD, 1); give(STORE, 0); give(LOAD, 0);
  case 2:
    give(STORE, 1); give(STORE, 0); give(LOAD, 0);
  case 3:
    give(LOAD, 0); give(LOAD, 0); give(LOAD, 0);
  case 4:
    give(STORE, 0); give(STORE, 0); give(LOAD, 0);
  endswitch;

  head := 0;
  tail := 0;
  for i : load_slot_t do clear_load(i); endfor;
  for j : store_slot_t do clear_store(j); endfor;
  clear_stage(load_l1);
  clear_stage(load_l2);
  clear_l3();
  clear_store_stage(store_s1);
  clear_store_stage(store_s2);
  clear_store_stage(store_s3);
  clear_s4();
  clear_loss(loss_c1);
  clear_loss(loss_c2);
  clear_replay(replay_out);
  clear_replay(replay_raised);
  issue_allowed  := true;
  dispatch_block := false;
  commit_limit   := PROGRAM_SIZE;
  refill_pending := false;
  for x : line_t do
    present[x] := false;
    handle[x]  := false;
    latest[x]  := 0;
    seen[x]    := 0;
    floor[x]   := 0;
  endfor;
  losses  := 0;
  retries := 0;
  for p : pos_t do
    wait_table[p] := false;
  endfor;
end;

ruleset t : test_t do
  startstate "reset"
  begin
    test := t;
    initialize();
  end;
endruleset;

-- ============================================================================
-- One clock cycle
-- ============================================================================
-- The inputs of the cycle are the rule's parameters: the load the core
-- issues, the store the core issues, the memory side's response to the load
-- in L2, a line loss, a fill (by line, one handle per line), a TLB refill and
-- the core's kill for a raised replay. The store event is an address issue
-- (slots 0 to 1) or a data write (2 to 3), and the wake is a TLB refill or the
-- timeout of a retried load, which stands for its 16 cycles.
ruleset issue : load_pick_t; store_event : store_event_t; response : response_t;
        loss : loss_pick_t; fill : line_pick_t; wake : wake_t; kill_now : boolean do
rule "cycle"
  -- Core issue needs a waiting load and issue allowed
  (issue = LOAD_SLOTS |
   (issue_allowed & load_queue[issue].state = WAITING & !load_queue[issue].fence)) &
  (store_event = 2*STORE_SLOTS |
   (store_event < STORE_SLOTS &
    store_queue[store_event].valid & !store_queue[store_event].issued) |
   (store_event >= STORE_SLOTS & store_event < 2*STORE_SLOTS &
    store_queue[store_event-STORE_SLOTS].valid &
    !store_queue[store_event-STORE_SLOTS].data)) &

  -- Memory side events
  (loss = 2 | (losses < LOSS_LIMIT & present[loss])) &
  (fill = 2 | handle[fill]) &
  (wake != REFILL | refill_pending) &
  (wake != RETRY_TIMEOUT |
   (RETRY_TIMER & exists i : load_slot_t do load_queue[i].state = PARK_RETRY endexists)) &
  (response != RETRY | retries < RETRY_LIMIT) &

  -- Response only for a load in L2, hit only on a line that is present
  -- after this cycle's loss
  (load_l2.valid |  response = HIT) &
  (!load_l2.valid |
   (response = HIT  -> (present[load_queue[load_l2.slot].line] &
                        loss != load_queue[load_l2.slot].line)) &
   (response = MISS -> !(present[load_queue[load_l2.slot].line] &
                         loss != load_queue[load_l2.slot].line))) &

  -- Kill one or two cycles after the cycle in which the replay left
  (!kill_now | replay_raised.valid) &
  (kill_now | !replay_raised.valid | replay_raised.wait < 1)
==>
var l1          : stage_t;
    l2          : stage_t;
    l3          : load_l3_t;
    s1          : store_stage_t;
    s2          : store_stage_t;
    s3          : store_stage_t;
    s4          : store_s4_t;
    c1          : loss_stage_t;
    c2          : loss_stage_t;
    new_c1      : loss_stage_t;
    new_c2      : loss_stage_t;
    new_s4      : store_s4_t;
    new_l3      : load_l3_t;
    pick_mask   : mask_t;
    pick        : count_t;
    predecessor : count_t;
    limit       : count_t;
    source      : count_t;
    x           : line_t;
    slot        : load_slot_t;
    found       : boolean;
    committed   : boolean;
    fill_event  : array[line_t] of boolean;
    refill      : boolean;
    data_write  : boolean;
    data_slot   : store_slot_t;
    performs    : boolean;
    holds       : boolean;
begin
  -- Kill from the core
  if kill_now then
    kill(replay_raised.pos);
  endif;

  for y : line_t do
    fill_event[y] := fill != 2 & fill = y;
  endfor;
  refill := wake = REFILL;
  data_write := store_event >= STORE_SLOTS & store_event < 2*STORE_SLOTS;
  if data_write then
    data_slot := store_event - STORE_SLOTS;
  endif;

  -- Registers as they stand after the kill
  l1 := load_l1;
  l2 := load_l2;
  l3 := load_l3;
  s1 := store_s1;
  s2 := store_s2;
  s3 := store_s3;
  s4 := store_s4;
  c1 := loss_c1;
  c2 := loss_c2;
  clear_loss(new_c1);
  clear_loss(new_c2);
  clear_s4();
  new_s4 := store_s4;
  clear_l3();
  new_l3 := load_l3;

  -- An L3 load performs with a hit or a forward whose data is present,
  -- unless its wait bit holds it for an older store address
  performs := false;
  if l3.valid then
    holds := load_queue[l3.slot].wait &
             older_address_unknown(load_queue[l3.slot].pos, s3);
    if l3.response = TLB_MISS | holds then
      performs := false;
    elsif l3.forwarded then
      performs := store_queue[store_slot_of(l3.source)].data;
    else
      performs := l3.response = HIT;
    endif;
  endif;

  -- --------------------------------------------------------------------------
  -- Line loss, cycle c: compare and performed set
  -- --------------------------------------------------------------------------
  if loss != 2 then
    new_c1.valid := true;
    new_c1.line  := loss;
    for i : load_slot_t do
      new_c1.mask[i] := load_queue[i].state = PERFORMED & !load_queue[i].fence &
                        load_queue[i].line = loss;
    endfor;
    if L3_IN_SEARCHES & l3.valid then
      if performs & load_queue[l3.slot].line = loss then
        new_c1.mask[l3.slot] := true;
      endif;
    endif;
    present[loss] := false;
    latest[loss]  := latest[loss] + 1;
    losses        := losses + 1;
  endif;

  -- Cycle c+1: oldest predecessor and the younger performed loads
  if c1.valid then
    predecessor := oldest_predecessor(c1.line);
    new_c2.valid := true;
    new_c2.line  := c1.line;
    for i : load_slot_t do
      new_c2.mask[i] := c1.mask[i] & load_queue[i].state != FREE &
                        predecessor != PROGRAM_SIZE & load_queue[i].pos > predecessor;
    endfor;
  endif;

  -- --------------------------------------------------------------------------
  -- Store pipe
  -- --------------------------------------------------------------------------
  -- S3: address write and violation search
  if s3.valid then
    new_s4.valid := true;
    new_s4.slot  := s3.slot;
    x := store_queue[s3.slot].line;
    for i : load_slot_t do
      new_s4.mask[i] := false;
    endfor;
    for i : load_slot_t do
      if load_queue[i].state = PERFORMED & !load_queue[i].fence then
        if load_queue[i].pos > store_queue[s3.slot].pos & load_queue[i].line = x then
          if !load_queue[i].forwarded then
            new_s4.mask[i] := true;
          elsif load_queue[i].source < store_queue[s3.slot].pos then
            new_s4.mask[i] := true;
          endif;
        endif;
      endif;
    endfor;
    if L3_IN_SEARCHES & l3.valid then
      if performs &
         load_queue[l3.slot].pos > store_queue[s3.slot].pos &
         load_queue[l3.slot].line = x then
        if !l3.forwarded then
          new_s4.mask[l3.slot] := true;
        elsif l3.source < store_queue[s3.slot].pos then
          new_s4.mask[l3.slot] := true;
        endif;
      endif;
    endif;
  endif;

  -- A load that waited for every older store address never reads stale data
  if new_s4.valid then
    for i : load_slot_t do
      if new_s4.mask[i] then
        assert !load_queue[i].wait "store-load violation of a load held by the wait table";
      endif;
    endfor;
  endif;

  -- --------------------------------------------------------------------------
  -- Load pipe, L2: lookup and store-queue search
  -- --------------------------------------------------------------------------
  if l2.valid then
    slot := l2.slot;
    x    := load_queue[slot].line;
    source := forward_position(load_queue[slot].pos, x, s3);
    new_l3.valid     := true;
    new_l3.slot      := slot;
    new_l3.response  := response;
    new_l3.forwarded := source != PROGRAM_SIZE;
    if source != PROGRAM_SIZE then
      new_l3.source := source;
    endif;
    if response = HIT & source = PROGRAM_SIZE then
      new_l3.version := latest[x];
    endif;
    new_l3.fill_l2   := fill_event[x];
    new_l3.refill_l2 := refill;
    new_l3.any_l2    := fill != 2;
    if response = RETRY then
      retries := retries + 1;
    endif;

    -- Ghost fence point: the latest versions at the reads of older loads
    if response != TLB_MISS & (response = HIT | source != PROGRAM_SIZE) then
      raise_fence_points(load_queue[slot].pos);
    endif;

    -- A miss takes a handle unless the fill of this cycle is the one it names
    if response = MISS & source = PROGRAM_SIZE & !handle[x] then
      handle[x] := true;
    endif;
    if response = TLB_MISS & !refill_pending then
      refill_pending := true;
    endif;
  endif;

  -- --------------------------------------------------------------------------
  -- Fills and refills
  -- --------------------------------------------------------------------------
  if fill != 2 then
    present[fill] := true;
    handle[fill]  := false;
    for i : load_slot_t do
      if load_queue[i].state = PARK_FILL & load_queue[i].line = fill then
        load_queue[i].state := READY;
      endif;
      if load_queue[i].state = PARK_RETRY then
        load_queue[i].state := READY;
      endif;
    endfor;
  endif;
  if wake = RETRY_TIMEOUT then
    for i : load_slot_t do
      if load_queue[i].state = PARK_RETRY then
        load_queue[i].state := READY;
      endif;
    endfor;
  endif;
  if refill then
    refill_pending := false;
    for i : load_slot_t do
      if load_queue[i].state = PARK_REFILL then
        load_queue[i].state := READY;
      endif;
    endfor;
  endif;

  -- Store data wakes the loads parked on it before this cycle
  if data_write then
    for i : load_slot_t do
      if load_queue[i].state = PARK_DATA then
        if load_queue[i].source = store_queue[data_slot].pos then
          load_queue[i].state := READY;
          undefine load_queue[i].source;
        endif;
      endif;
    endfor;
  endif;

  -- --------------------------------------------------------------------------
  -- L3: entry write or park
  -- --------------------------------------------------------------------------
  if l3.valid then
    slot := l3.slot;
    if l3.response = TLB_MISS then
      if refill | (PARK_SEES_L2_WAKES & l3.refill_l2) then
        load_queue[slot].state := READY;
      else
        load_queue[slot].state := PARK_REFILL;
      endif;
    elsif holds then
      -- The level wake below wakes it at the end of the cycle
      load_queue[slot].known := true;
      load_queue[slot].state := PARK_ADDRESSES;
    elsif l3.forwarded & !performs then
      -- Data written in this cycle lands at its end, so the load parks woken
      load_queue[slot].known  := true;
      load_queue[slot].source := l3.source;
      if DATA_PARK_SEES_WRITE & data_write & data_slot = store_slot_of(l3.source) then
        load_queue[slot].state := READY;
      else
        load_queue[slot].state := PARK_DATA;
      endif;
    elsif l3.forwarded then
      load_queue[slot].state     := PERFORMED;
      load_queue[slot].known     := true;
      load_queue[slot].forwarded := true;
      load_queue[slot].source    := l3.source;
      undefine load_queue[slot].version;
    elsif l3.response = HIT then
      load_queue[slot].state     := PERFORMED;
      load_queue[slot].known     := true;
      load_queue[slot].forwarded := false;
      undefine load_queue[slot].source;
      load_queue[slot].version   := l3.version;
    elsif l3.response = RETRY then
      load_queue[slot].known := true;
      if fill != 2 | (PARK_SEES_L2_WAKES & l3.any_l2) then
        load_queue[slot].state := READY;
      else
        load_queue[slot].state := PARK_RETRY;
      endif;
    else
      load_queue[slot].known := true;
      if fill_event[load_queue[slot].line] |
         (PARK_SEES_L2_WAKES & l3.fill_l2) then
        load_queue[slot].state := READY;
      else
        load_queue[slot].state := PARK_FILL;
      endif;
    endif;
  endif;

  -- --------------------------------------------------------------------------
  -- Oldest pick of the violation and loss masks, and the replay output
  -- --------------------------------------------------------------------------
  clear_mask(pick_mask);
  if s4.valid then
    for i : load_slot_t do pick_mask[i] := pick_mask[i] | s4.mask[i]; endfor;
  endif;
  if c2.valid then
    for i : load_slot_t do pick_mask[i] := pick_mask[i] | c2.mask[i]; endfor;
  endif;
  pick := mask_oldest(pick_mask);

  -- Wait-table training by the oldest store-load violation
  if s4.valid then
    if !mask_empty(s4.mask) then
      wait_table[mask_oldest(s4.mask)] := true;
    endif;
  endif;

  -- The replay output of this cycle reaches the core
  if replay_raised.valid then
    replay_raised.wait := replay_raised.wait + 1;
  endif;
  if replay_out.valid then
    if !replay_raised.valid then
      replay_raised.valid := true;
      replay_raised.pos   := replay_out.pos;
      replay_raised.wait  := 0;
    elsif replay_out.pos < replay_raised.pos then
      replay_raised.pos  := replay_out.pos;
      replay_raised.wait := 0;
    endif;
  endif;
  clear_replay(replay_out);
  if pick != PROGRAM_SIZE then
    replay_out.valid := true;
    replay_out.pos   := pick;
    replay_out.wait  := 0;
  endif;

  -- S4: completion
  if s4.valid then
    store_queue[s4.slot].known     := true;
    store_queue[s4.slot].completed := true;
  endif;
  if s3.valid then
    store_queue[s3.slot].known := true;
  endif;

  -- Store data lands at the end of the cycle
  if data_write then
    store_queue[data_slot].data := true;
  endif;

  -- Level wake of loads held for older store addresses
  for i : load_slot_t do
    if load_queue[i].state = PARK_ADDRESSES then
      if !older_address_unknown(load_queue[i].pos, store_s3) then
        load_queue[i].state := READY;
      endif;
    endif;
  endfor;

  -- --------------------------------------------------------------------------
  -- Commit limit, from this cycle's state and checks
  -- --------------------------------------------------------------------------
  limit := oldest_unperformed();
  if CLAMP_CHECKS then
    if LIMIT_SEES_NEW_CHECK then
      if new_c1.valid then limit := min_count(limit, mask_oldest(new_c1.mask)); endif;
      if new_s4.valid then limit := min_count(limit, mask_oldest(new_s4.mask)); endif;
    endif;
    if c1.valid then limit := min_count(limit, mask_oldest(c1.mask)); endif;
    if new_c2.valid then limit := min_count(limit, mask_oldest(new_c2.mask)); endif;
    limit := min_count(limit, pick);
  endif;
  if CLAMP_RAISED_REPLAY then
    if replay_out.valid then limit := min_count(limit, replay_out.pos); endif;
    if replay_raised.valid then limit := min_count(limit, replay_raised.pos); endif;
  endif;

  -- --------------------------------------------------------------------------
  -- Commit and drain
  -- --------------------------------------------------------------------------
  -- The core commits at the first chance, with last cycle's limit.
  committed := false;
  if head < tail then
    for i : load_slot_t do
      if !committed & load_queue[i].state = PERFORMED then
        if load_queue[i].pos = head & head < commit_limit then
          commit_load(i);
          committed := true;
        endif;
      endif;
    endfor;
    for j : store_slot_t do
      if !committed & store_queue[j].valid then
        if store_queue[j].pos = head & store_queue[j].completed &
           store_queue[j].data & !store_queue[j].committed then
          store_queue[j].committed := true;
          committed := true;
        endif;
      endif;
    endfor;
  endif;
  if committed then
    head := head + 1;
  endif;

  -- One committed store drains per cycle, after this cycle's lookups
  found := false;
  for j : store_slot_t do
    if !found & store_queue[j].valid then
      if store_queue[j].committed & store_drained_below(store_queue[j].pos) then
        found := true;
        x := store_queue[j].line;
        latest[x] := latest[x] + 1;
        for i : load_slot_t do
          if load_queue[i].state = PERFORMED & !load_queue[i].fence then
            if load_queue[i].forwarded then
              if load_queue[i].source = store_queue[j].pos then
                load_queue[i].forwarded := false;
                undefine load_queue[i].source;
                load_queue[i].version := latest[x];
              endif;
            endif;
          endif;
        endfor;
        -- A drained source counts as older than every store in the queue.
        if new_l3.valid then
          if new_l3.forwarded then
            if new_l3.source = store_queue[j].pos then
              new_l3.forwarded := false;
              undefine new_l3.source;
              new_l3.version := latest[x];
              if new_l3.response = MISS then
                new_l3.response := HIT;
              endif;
            endif;
          endif;
        endif;
        for i : load_slot_t do
          if load_queue[i].state = PARK_DATA then
            if load_queue[i].source = store_queue[j].pos then
              load_queue[i].state := READY;
              undefine load_queue[i].source;
            endif;
          endif;
        endfor;
        raise_fence_points(store_queue[j].pos);
        seen[x] := latest[x];
        clear_store(j);
      endif;
    endif;
  endfor;

  -- Fences perform once every older entry has performed and older stores
  -- have drained
  for i : load_slot_t do
    if load_queue[i].fence & load_queue[i].state = WAITING then
      if forall k : load_slot_t do
           load_queue[k].state = FREE | load_queue[k].state = PERFORMED |
           load_queue[k].pos >= load_queue[i].pos
         endforall & store_drained_below(load_queue[i].pos) then
        load_queue[i].state := PERFORMED;
      endif;
    endif;
  endfor;

  -- --------------------------------------------------------------------------
  -- Issue
  -- --------------------------------------------------------------------------
  -- The replay scheduler owns the slot when issue allowed was lowered.
  clear_stage(load_l1);
  if !issue_allowed then
    pick := PROGRAM_SIZE;
    for i : load_slot_t do
      if load_queue[i].state = READY then
        if load_queue[i].pos < pick then
          pick := load_queue[i].pos;
          slot := i;
        endif;
      endif;
    endfor;
    if pick != PROGRAM_SIZE then
      load_queue[slot].state := PIPE;
      load_l1.valid := true;
      load_l1.slot  := slot;
    endif;
  elsif issue != LOAD_SLOTS then
    if load_queue[issue].state = WAITING then
      load_queue[issue].state := PIPE;
      load_l1.valid := true;
      load_l1.slot  := issue;
    endif;
  endif;
  issue_allowed := !exists i : load_slot_t do load_queue[i].state = READY endexists;

  clear_store_stage(store_s1);
  if store_event < STORE_SLOTS then
    if store_queue[store_event].valid & !store_queue[store_event].issued then
      store_queue[store_event].issued := true;
      store_s1.valid := true;
      store_s1.slot  := store_event;
    endif;
  endif;

  -- Advance the pipes
  load_l2  := l1;
  load_l3  := new_l3;
  store_s2 := s1;
  store_s3 := s2;
  store_s4 := new_s4;
  loss_c1  := new_c1;
  loss_c2  := new_c2;
  commit_limit := limit;

  -- --------------------------------------------------------------------------
  -- Dispatch, one operation per cycle, dropped in a kill cycle
  -- --------------------------------------------------------------------------
  if kill_now then
    dispatch_block := true;
  elsif dispatch_block then
    dispatch_block := false;
  elsif tail < size then
    if program[tail].kind = STORE then
      found := false;
      for j : store_slot_t do
        if !found & !store_queue[j].valid then
          found := true;
          store_queue[j].valid     := true;
          store_queue[j].pos       := tail;
          store_queue[j].line      := program[tail].line;
          store_queue[j].issued    := false;
          store_queue[j].known     := false;
          store_queue[j].completed := false;
          store_queue[j].data      := false;
          store_queue[j].committed := false;
        endif;
      endfor;
    else
      found := false;
      for i : load_slot_t do
        if !found & load_queue[i].state = FREE then
          found := true;
          load_queue[i].state := WAITING;
          load_queue[i].fence := program[tail].kind = FENCE;
          load_queue[i].pos   := tail;
          load_queue[i].known := false;
          if program[tail].kind = LOAD then
            load_queue[i].line := program[tail].line;
            load_queue[i].wait := wait_table[tail];
          else
            for y : line_t do
              load_queue[i].snapshot[y] := 0;
            endfor;
          endif;
        endif;
      endfor;
    endif;
    if found then
      tail := tail + 1;
    endif;
  endif;

end;
endruleset;

-- ============================================================================
-- Restart
-- ============================================================================
rule "restart"
  head = size & tail = size &
  (forall j : store_slot_t do !store_queue[j].valid endforall) &
  !replay_out.valid & !replay_raised.valid
==>
begin
  initialize();
end;

-- ============================================================================
-- Wake invariants
-- ============================================================================
invariant "no lost fill wake"
  forall i : load_slot_t do
    load_queue[i].state = PARK_FILL -> handle[load_queue[i].line]
  endforall;

invariant "no lost refill wake"
  forall i : load_slot_t do
    load_queue[i].state = PARK_REFILL -> refill_pending
  endforall;

invariant "no lost data wake"
  forall i : load_slot_t do
    load_queue[i].state = PARK_DATA ->
      exists j : store_slot_t do
        store_queue[j].valid & store_queue[j].pos = load_queue[i].source &
        !store_queue[j].data
      endexists
  endforall;

invariant "no lost address wake"
  forall i : load_slot_t do
    load_queue[i].state = PARK_ADDRESSES ->
      exists j : store_slot_t do
        store_queue[j].valid & store_queue[j].pos < load_queue[i].pos &
        !store_queue[j].known
      endexists
  endforall;
