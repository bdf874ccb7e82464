-- ============================================================================
-- els_message.m : two-hart message model of the ordering rules
-- ============================================================================

-- ----------------------------------------------------------------------------
-- Sizes and rule switches
-- ----------------------------------------------------------------------------
const
  PROGRAM_SIZE : 4;
  LOAD_SLOTS   : 3;
  STORE_SLOTS  : 2;
  FLUSH_LIMIT  : 1;
  TEST_COUNT   : 12;

  -- Every committed operation writes at most once, so no line passes this.
  VERSION_MAX  : 2 * PROGRAM_SIZE;

  -- Rule switches. Each true value is the rule of the plan, and false brings
  -- back the failing form for a counterexample run.
  LOSS_CLEARS_RESERVATION : true;
  PROBES_WAIT_FOR_LOCK    : true;
  HOLD_DEFERS_PROBES      : true;

type
  hart_t    : 0..1;
  line_t    : 0..1;
  test_t    : 0..TEST_COUNT-1;
  pos_t     : 0..PROGRAM_SIZE-1;
  count_t   : 0..PROGRAM_SIZE;
  version_t : 0..VERSION_MAX;
  flush_t   : 0..FLUSH_LIMIT;

-- ----------------------------------------------------------------------------
-- Operations
-- ----------------------------------------------------------------------------
  kind_t : enum { NO_KIND, LOAD, STORE, FENCE, AMO, LR, SC };

  -- UNKNOWN    dispatched, address not yet generated
  -- KNOWN      address known, not performed (a parked load waits here)
  -- LOCKED     AMO between its locked read and its unlocking write
  -- PERFORMED  load or barrier performed
  -- COMMITTED  store committed, not drained
  stage_t : enum { EMPTY, UNKNOWN, KNOWN, LOCKED, PERFORMED, COMMITTED, RETIRED };

  instruction_t : record
    kind : kind_t;
    line : line_t;
  end;

  operation_t : record
    kind      : kind_t;
    stage     : stage_t;
    line      : line_t;
    version   : version_t;
    forwarded : boolean;
    source    : pos_t;
    success   : boolean;
    snapshot  : array[line_t] of version_t;
  end;

-- ----------------------------------------------------------------------------
-- Cache and channels
-- ----------------------------------------------------------------------------
  line_state_t : enum { INVALID, SHARED, MODIFIED };
  pending_t    : enum { NO_PENDING, PENDING_S, PENDING_M };

  cache_line_t : record
    state   : line_state_t;
    data    : version_t;
    pending : pending_t;
  end;

  request_t : enum { NO_REQUEST, GET_S, GET_M };
  probe_t   : enum { NO_PROBE, INVALIDATE, DOWNGRADE };
  ack_t     : enum { NO_ACK, ACK, ACK_DATA };
  fill_t    : enum { NO_FILL, FILL_S, FILL_M };

  channel_t : record
    request   : request_t;
    probe     : probe_t;
    ack       : ack_t;
    ack_data  : version_t;
    fill      : fill_t;
    fill_data : version_t;
  end;

  directory_t : record
    memory      : version_t;
    owner_valid : boolean;
    owner       : hart_t;
    sharer      : array[hart_t] of boolean;
    busy        : boolean;
    requester   : hart_t;
    want        : request_t;
    waiting     : array[hart_t] of boolean;
  end;

-- ----------------------------------------------------------------------------
-- Hart
-- ----------------------------------------------------------------------------
  hart_state_t : record
    program           : array[pos_t] of instruction_t;
    size              : count_t;
    operation         : array[pos_t] of operation_t;
    head              : count_t;
    tail              : count_t;
    cache             : array[line_t] of cache_line_t;
    reservation_valid : boolean;
    reservation_line  : line_t;
    hold              : boolean;
    flushes           : flush_t;

    -- Ghost record of what program order has committed
    seen              : array[line_t] of version_t;
    floor             : array[line_t] of version_t;
    last_drain        : pos_t;
    lr_valid          : boolean;
    lr_line           : line_t;
    other_wrote       : array[line_t] of boolean;
  end;

var
  test      : test_t;
  hart      : array[hart_t] of hart_state_t;
  channel   : array[hart_t] of array[line_t] of channel_t;
  directory : array[line_t] of directory_t;
  latest    : array[line_t] of version_t;

-- ============================================================================
-- Helpers
-- ============================================================================
function in_load_queue(kind : kind_t) : boolean;
begin
  return kind != STORE;
end;

function in_store_queue(kind : kind_t) : boolean;
begin
  return kind = STORE | kind = AMO | kind = SC;
end;

function is_barrier(kind : kind_t) : boolean;
begin
  return kind = FENCE | kind = AMO | kind = LR | kind = SC;
end;

-- A store, AMO or SC entry still in the store queue
function undrained(h : hart_t; p : pos_t) : boolean;
begin
  switch hart[h].operation[p].kind
  case STORE:
    return hart[h].operation[p].stage != RETIRED;
  case AMO, SC:
    return hart[h].operation[p].stage != PERFORMED & hart[h].operation[p].stage != RETIRED;
  else
    return false;
  endswitch;
end;

-- A load-queue entry that is dispatched and not committed
function in_flight(h : hart_t; p : pos_t) : boolean;
begin
  return hart[h].operation[p].stage != EMPTY & hart[h].operation[p].stage != RETIRED &
         hart[h].operation[p].stage != COMMITTED & in_load_queue(hart[h].operation[p].kind);
end;

function load_slots_used(h : hart_t) : count_t;
var used : count_t;
begin
  used := 0;
  for p : pos_t do
    if in_flight(h, p) then
      used := used + 1;
    endif;
  endfor;
  return used;
end;

function store_slots_used(h : hart_t) : count_t;
var used : count_t;
begin
  used := 0;
  for p : pos_t do
    if undrained(h, p) then
      used := used + 1;
    endif;
  endfor;
  return used;
end;

function older_stores_drained(h : hart_t; q : pos_t) : boolean;
begin
  for p : pos_t do
    if p < q & undrained(h, p) then
      return false;
    endif;
  endfor;
  return true;
end;

-- Ordering predecessor of a load of line x at position q
function is_predecessor(h : hart_t; p : pos_t; x : line_t) : boolean;
begin
  if !in_flight(h, p) | hart[h].operation[p].stage = PERFORMED then
    return false;
  endif;
  return is_barrier(hart[h].operation[p].kind) | hart[h].operation[p].stage = UNKNOWN |
         (hart[h].operation[p].kind = LOAD & hart[h].operation[p].line = x);
end;

-- An AMO, LR or SC whose first request the memory side has accepted
function irrevocable(h : hart_t; p : pos_t) : boolean;
begin
  return (hart[h].operation[p].kind = AMO | hart[h].operation[p].kind = LR |
          hart[h].operation[p].kind = SC) &
         (hart[h].operation[p].stage = LOCKED | hart[h].operation[p].stage = PERFORMED);
end;

function locked(h : hart_t; x : line_t) : boolean;
begin
  return exists p : pos_t do
    hart[h].operation[p].stage = LOCKED & hart[h].operation[p].line = x
  endexists;
end;

function probe_deferred(h : hart_t; x : line_t) : boolean;
begin
  return (PROBES_WAIT_FOR_LOCK & locked(h, x)) |
         (HOLD_DEFERS_PROBES & hart[h].hold & hart[h].reservation_valid &
          hart[h].reservation_line = x);
end;

procedure clear_operation(var operation : operation_t; stage : stage_t);
begin
  undefine operation;
  operation.stage := stage;
  operation.kind  := NO_KIND;
end;

procedure clear_reservation(h : hart_t);
begin
  hart[h].reservation_valid := false;
  undefine hart[h].reservation_line;
  hart[h].hold := false;
end;

-- Inclusive kill at position q, as the core answers a replay
procedure kill(h : hart_t; q : pos_t);
begin
  for p : pos_t do
    if p >= q & hart[h].operation[p].stage != EMPTY then
      assert hart[h].operation[p].stage != COMMITTED &
             hart[h].operation[p].stage != RETIRED "kill reaches a committed operation";
      assert !irrevocable(h, p) "kill reaches an irrevocable operation";
      clear_operation(hart[h].operation[p], EMPTY);
    endif;
  endfor;
  hart[h].tail := q;
end;

-- ----------------------------------------------------------------------------
-- Line loss
-- ----------------------------------------------------------------------------
-- The replay is raised and the kill applied at once. The pipeline model
-- covers the cycles between the loss and the kill.
procedure line_loss(h : hart_t; x : line_t);
var predecessor : boolean;
    victim      : boolean;
    target      : pos_t;
begin
  predecessor := false;
  victim      := false;
  for p : pos_t do
    if !victim then
      if predecessor & in_flight(h, p) &
         hart[h].operation[p].kind = LOAD & hart[h].operation[p].stage = PERFORMED &
         hart[h].operation[p].line = x then
        victim := true;
        target := p;
      endif;
      if is_predecessor(h, p, x) then
        predecessor := true;
      endif;
    endif;
  endfor;
  if victim then
    kill(h, target);
  endif;

  if LOSS_CLEARS_RESERVATION & hart[h].reservation_valid &
     hart[h].reservation_line = x then
    clear_reservation(h);
  endif;
end;

-- ----------------------------------------------------------------------------
-- Writes
-- ----------------------------------------------------------------------------
procedure write_line(h : hart_t; x : line_t);
begin
  assert hart[h].cache[x].state = MODIFIED "write without permission";
  assert latest[x] < VERSION_MAX "version range too small";
  latest[x] := latest[x] + 1;
  hart[h].cache[x].data := latest[x];
  for k : hart_t do
    if k != h then
      hart[k].other_wrote[x] := true;
    endif;
  endfor;
end;

-- Forwarded loads take the version of their store once it drains
procedure resolve_forwards(h : hart_t; q : pos_t; version : version_t);
begin
  for p : pos_t do
    if in_flight(h, p) & hart[h].operation[p].kind = LOAD &
       hart[h].operation[p].stage = PERFORMED & hart[h].operation[p].forwarded then
      if hart[h].operation[p].source = q then
        hart[h].operation[p].forwarded := false;
        undefine hart[h].operation[p].source;
        hart[h].operation[p].version := version;
      endif;
    endif;
  endfor;
end;

procedure take_snapshot(var operation : operation_t);
begin
  for y : line_t do
    operation.snapshot[y] := latest[y];
  endfor;
end;

-- ----------------------------------------------------------------------------
-- Committed value checks
-- ----------------------------------------------------------------------------
procedure check_read(h : hart_t; x : line_t; version : version_t);
begin
  assert version >= hart[h].seen[x] "CoRR or own older store broken";
  assert version >= hart[h].floor[x] "load older than its fence allows";
  hart[h].seen[x] := version;
end;

procedure raise_floor(h : hart_t; p : pos_t);
begin
  for y : line_t do
    if hart[h].operation[p].snapshot[y] > hart[h].floor[y] then
      hart[h].floor[y] := hart[h].operation[p].snapshot[y];
    endif;
  endfor;
end;

-- ----------------------------------------------------------------------------
-- Litmus programs
-- ----------------------------------------------------------------------------
procedure give(h : hart_t; kind : kind_t; x : line_t);
begin
  hart[h].program[hart[h].size].kind := kind;
  if kind != FENCE then
    hart[h].program[hart[h].size].line := x;
  endif;
  hart[h].size := hart[h].size + 1;
end;

procedure load_test();
begin
  switch test
  case 0:
    -- CoRR
    give(0, LOAD, 0); give(0, LOAD, 0); give(0, LOAD, 0);
    give(1, STORE, 0); give(1, STORE, 0);
  case 1:
    -- fence between two loads of one line
    give(0, LOAD, 0); give(0, FENCE, 0); give(0, LOAD, 0);
    give(1, STORE, 0); give(1, STORE, 0);
  case 2:
    -- MP with a fence on the reader
    give(0, STORE, 0); give(0, STORE, 1);
    give(1, LOAD, 1); give(1, FENCE, 0); give(1, LOAD, 0);
  case 3:
    -- SB with fences
    give(0, STORE, 0); give(0, FENCE, 0); give(0, LOAD, 1);
    give(1, STORE, 1); give(1, FENCE, 0); give(1, LOAD, 0);
  case 4:
    -- own older stores and forwarding
    give(0, STORE, 0); give(0, LOAD, 0); give(0, STORE, 0); give(0, LOAD, 0);
    give(1, STORE, 0); give(1, LOAD, 0);
  case 5:
    -- loads ahead of an unknown store address
    give(0, LOAD, 1); give(0, STORE, 0); give(0, LOAD, 0);
    give(1, STORE, 0); give(1, STORE, 1);
  case 6:
    -- two lines and a fence between loads
    give(0, LOAD, 0); give(0, LOAD, 1); give(0, FENCE, 0); give(0, LOAD, 0);
    give(1, STORE, 1); give(1, STORE, 0);
  case 7:
    -- AMO counter
    give(0, AMO, 0); give(0, LOAD, 0); give(0, AMO, 0);
    give(1, AMO, 0); give(1, LOAD, 0);
  case 8:
    -- LR/SC counter
    give(0, LR, 0); give(0, SC, 0); give(0, LOAD, 0);
    give(1, LR, 0); give(1, SC, 0); give(1, LOAD, 0);
  case 9:
    -- loads to the line of an LR
    give(0, LOAD, 0); give(0, LR, 0); give(0, LOAD, 0); give(0, SC, 0);
    give(1, STORE, 0); give(1, LOAD, 0);
  case 10:
    -- a load behind a store and an AMO of one line
    give(0, STORE, 0); give(0, AMO, 0); give(0, LOAD, 0);
    give(1, STORE, 0);
  case 11:
    -- a store between LR and SC, against an AMO
    give(0, LR, 0); give(0, STORE, 0); give(0, SC, 0);
    give(1, AMO, 0); give(1, LOAD, 0);
  endswitch;
end;

-- ----------------------------------------------------------------------------
-- Reset
-- ----------------------------------------------------------------------------
procedure initialize();
begin
  for h : hart_t do
    for p : pos_t do
      clear_operation(hart[h].operation[p], EMPTY);
      hart[h].program[p].kind := NO_KIND;
      undefine hart[h].program[p].line;
    endfor;
    hart[h].size := 0;
    hart[h].head := 0;
    hart[h].tail := 0;
    for x : line_t do
      hart[h].cache[x].state   := INVALID;
      undefine hart[h].cache[x].data;
      hart[h].cache[x].pending := NO_PENDING;
      hart[h].seen[x]          := 0;
      hart[h].floor[x]         := 0;
      hart[h].other_wrote[x]   := false;
      channel[h][x].request    := NO_REQUEST;
      channel[h][x].probe      := NO_PROBE;
      channel[h][x].ack        := NO_ACK;
      undefine channel[h][x].ack_data;
      channel[h][x].fill       := NO_FILL;
      undefine channel[h][x].fill_data;
    endfor;
    clear_reservation(h);
    hart[h].flushes := 0;
    undefine hart[h].last_drain;
    hart[h].lr_valid := false;
    undefine hart[h].lr_line;
  endfor;

  for x : line_t do
    directory[x].memory      := 0;
    directory[x].owner_valid := false;
    undefine directory[x].owner;
    directory[x].busy        := false;
    undefine directory[x].requester;
    undefine directory[x].want;
    for h : hart_t do
      directory[x].sharer[h]  := false;
      directory[x].waiting[h] := false;
    endfor;
    latest[x] := 0;
  endfor;
  load_test();
end;

ruleset t : test_t do
  startstate "reset"
  begin
    test := t;
    initialize();
  end;
endruleset;

-- ============================================================================
-- Dispatch
-- ============================================================================
ruleset h : hart_t do
  rule "dispatch"
    hart[h].tail < hart[h].size &
    (!in_load_queue(hart[h].program[hart[h].tail].kind) | load_slots_used(h) < LOAD_SLOTS) &
    (!in_store_queue(hart[h].program[hart[h].tail].kind) | store_slots_used(h) < STORE_SLOTS)
  ==>
  var p : pos_t;
  begin
    p := hart[h].tail;
    clear_operation(hart[h].operation[p], UNKNOWN);
    hart[h].operation[p].kind := hart[h].program[p].kind;
    if hart[h].program[p].kind = FENCE then
      hart[h].operation[p].stage := KNOWN;
    else
      hart[h].operation[p].line := hart[h].program[p].line;
    endif;
    hart[h].tail := p + 1;
  end;
endruleset;

-- ============================================================================
-- Address generation
-- ============================================================================
ruleset h : hart_t; p : pos_t do
  rule "load address"
    hart[h].operation[p].stage = UNKNOWN &
    (hart[h].operation[p].kind = LOAD | hart[h].operation[p].kind = LR)
  ==>
  begin
    hart[h].operation[p].stage := KNOWN;
  end;

  -- The violation search replays the oldest younger performed load of the
  -- line whose forward source is older than this store or absent.
  rule "store address"
    hart[h].operation[p].stage = UNKNOWN & in_store_queue(hart[h].operation[p].kind)
  ==>
  var victim : boolean;
      target : pos_t;
  begin
    hart[h].operation[p].stage := KNOWN;
    victim := false;
    for q : pos_t do
      if !victim & q > p & hart[h].operation[q].kind = LOAD &
         hart[h].operation[q].stage = PERFORMED &
         hart[h].operation[q].line = hart[h].operation[p].line then
        if !hart[h].operation[q].forwarded then
          victim := true;
          target := q;
        elsif hart[h].operation[q].source < p then
          victim := true;
          target := q;
        endif;
      endif;
    endfor;
    if victim then
      kill(h, target);
    endif;
  end;
endruleset;

-- ============================================================================
-- Load perform
-- ============================================================================
-- Youngest older store entry of the line whose address is known, or
-- PROGRAM_SIZE when there is none
function forward_position(h : hart_t; q : pos_t) : count_t;
var source : count_t;
begin
  source := PROGRAM_SIZE;
  for p : pos_t do
    if p < q & undrained(h, p) &
       hart[h].operation[p].stage != UNKNOWN &
       hart[h].operation[p].line = hart[h].operation[q].line then
      source := p;
    endif;
  endfor;
  return source;
end;

function forward_kind(h : hart_t; q : pos_t) : kind_t;
var source : count_t;
begin
  source := forward_position(h, q);
  if source = PROGRAM_SIZE then
    return LOAD;
  endif;
  return hart[h].operation[source].kind;
end;

-- Loads never forward from an AMO or SC entry. They park until it drains.
ruleset h : hart_t; p : pos_t do
  rule "load forwards"
    hart[h].operation[p].kind = LOAD & hart[h].operation[p].stage = KNOWN &
    forward_kind(h, p) = STORE
  ==>
  begin
    hart[h].operation[p].stage     := PERFORMED;
    hart[h].operation[p].forwarded := true;
    hart[h].operation[p].source    := forward_position(h, p);
  end;

  rule "load hits"
    hart[h].operation[p].kind = LOAD & hart[h].operation[p].stage = KNOWN &
    hart[h].cache[hart[h].operation[p].line].state != INVALID &
    forward_kind(h, p) = LOAD
  ==>
  begin
    hart[h].operation[p].stage     := PERFORMED;
    hart[h].operation[p].forwarded := false;
    hart[h].operation[p].version   := hart[h].cache[hart[h].operation[p].line].data;
  end;
endruleset;

-- ============================================================================
-- Fence perform
-- ============================================================================
ruleset h : hart_t; p : pos_t do
  rule "fence performs"
    hart[h].operation[p].kind = FENCE & hart[h].operation[p].stage = KNOWN &
    older_stores_drained(h, p) &
    (forall q : pos_t do
       q >= p | !in_flight(h, q) |
       hart[h].operation[q].stage = PERFORMED
     endforall)
  ==>
  begin
    assert older_stores_drained(h, p) "fence performed before its older stores drained";
    hart[h].operation[p].stage := PERFORMED;
    take_snapshot(hart[h].operation[p]);
  end;
endruleset;

-- ============================================================================
-- Atomic sequencer
-- ============================================================================
-- Starts at the head once every older store has drained. LR reads with
-- write permission, so its hold keeps the line until the SC.
function sequencer_ready(h : hart_t; kind : kind_t) : boolean;
var p : pos_t;
begin
  if hart[h].head = hart[h].size then
    return false;
  endif;
  p := hart[h].head;
  return hart[h].operation[p].kind = kind & hart[h].operation[p].stage = KNOWN &
         older_stores_drained(h, p);
end;

ruleset h : hart_t do
  rule "LR reads"
    sequencer_ready(h, LR) &
    hart[h].cache[hart[h].operation[hart[h].head].line].state = MODIFIED
  ==>
  var p : pos_t;
      x : line_t;
  begin
    p := hart[h].head;
    x := hart[h].operation[p].line;
    hart[h].operation[p].stage   := PERFORMED;
    hart[h].operation[p].version := hart[h].cache[x].data;
    take_snapshot(hart[h].operation[p]);
    hart[h].reservation_valid := true;
    hart[h].reservation_line  := x;
    hart[h].hold              := true;
    hart[h].lr_valid          := true;
    hart[h].lr_line           := x;
    hart[h].other_wrote[x]    := false;
  end;

  rule "AMO locked read"
    sequencer_ready(h, AMO) &
    hart[h].cache[hart[h].operation[hart[h].head].line].state = MODIFIED
  ==>
  var p : pos_t;
      x : line_t;
  begin
    p := hart[h].head;
    x := hart[h].operation[p].line;
    hart[h].operation[p].stage   := LOCKED;
    hart[h].operation[p].version := hart[h].cache[x].data;
    check_read(h, x, hart[h].operation[p].version);
  end;

  rule "AMO unlocking write"
    hart[h].head < PROGRAM_SIZE &
    hart[h].operation[hart[h].head].stage = LOCKED
  ==>
  var p : pos_t;
      x : line_t;
  begin
    p := hart[h].head;
    x := hart[h].operation[p].line;
    write_line(h, x);
    assert hart[h].cache[x].data = hart[h].operation[p].version + 1 "AMO not atomic";
    hart[h].operation[p].stage := PERFORMED;
    hart[h].seen[x]            := hart[h].cache[x].data;
    take_snapshot(hart[h].operation[p]);
  end;

  rule "SC fails"
    sequencer_ready(h, SC) &
    !(hart[h].reservation_valid &
      hart[h].reservation_line = hart[h].operation[hart[h].head].line)
  ==>
  var p : pos_t;
  begin
    p := hart[h].head;
    hart[h].operation[p].stage   := PERFORMED;
    hart[h].operation[p].success := false;
    take_snapshot(hart[h].operation[p]);
    clear_reservation(h);
    hart[h].lr_valid := false;
    undefine hart[h].lr_line;
  end;

  rule "SC writes"
    sequencer_ready(h, SC) &
    hart[h].reservation_valid &
    hart[h].reservation_line = hart[h].operation[hart[h].head].line &
    hart[h].cache[hart[h].operation[hart[h].head].line].state = MODIFIED
  ==>
  var p : pos_t;
      x : line_t;
  begin
    p := hart[h].head;
    x := hart[h].operation[p].line;
    assert hart[h].lr_valid & hart[h].lr_line = x & !hart[h].other_wrote[x]
      "SC succeeds after another hart wrote its reservation set";
    write_line(h, x);
    hart[h].operation[p].stage   := PERFORMED;
    hart[h].operation[p].success := true;
    hart[h].seen[x]              := hart[h].cache[x].data;
    take_snapshot(hart[h].operation[p]);
    clear_reservation(h);
    hart[h].lr_valid := false;
    undefine hart[h].lr_line;
  end;

  rule "hold expires"
    hart[h].hold
  ==>
  begin
    hart[h].hold := false;
  end;
endruleset;

-- ============================================================================
-- Commit
-- ============================================================================
ruleset h : hart_t do
  rule "commit"
    hart[h].head < hart[h].size &
    (hart[h].operation[hart[h].head].stage = PERFORMED |
     (hart[h].operation[hart[h].head].kind = STORE &
      hart[h].operation[hart[h].head].stage = KNOWN))
  ==>
  var p      : pos_t;
      x      : line_t;
      source : count_t;
  begin
    p := hart[h].head;
    switch hart[h].operation[p].kind
    case LOAD:
      x := hart[h].operation[p].line;
      source := forward_position(h, p);
      if hart[h].operation[p].forwarded then
        assert source = hart[h].operation[p].source
          "load forwarded from a store that is not the youngest older one";
      else
        assert source = PROGRAM_SIZE "load missed its own older store";
        check_read(h, x, hart[h].operation[p].version);
      endif;
      clear_operation(hart[h].operation[p], RETIRED);
    case STORE:
      hart[h].operation[p].stage := COMMITTED;
    case LR:
      x := hart[h].operation[p].line;
      check_read(h, x, hart[h].operation[p].version);
      raise_floor(h, p);
      clear_operation(hart[h].operation[p], RETIRED);
    else
      raise_floor(h, p);
      clear_operation(hart[h].operation[p], RETIRED);
    endswitch;
    hart[h].head := p + 1;
  end;
endruleset;

-- ============================================================================
-- Drain
-- ============================================================================
ruleset h : hart_t; p : pos_t do
  rule "store drains"
    hart[h].operation[p].kind = STORE & hart[h].operation[p].stage = COMMITTED &
    older_stores_drained(h, p) &
    hart[h].cache[hart[h].operation[p].line].state = MODIFIED
  ==>
  var x : line_t;
  begin
    x := hart[h].operation[p].line;
    if !isundefined(hart[h].last_drain) then
      assert hart[h].last_drain < p "stores drained out of program order";
    endif;
    write_line(h, x);
    hart[h].last_drain := p;
    resolve_forwards(h, p, hart[h].cache[x].data);
    hart[h].seen[x] := hart[h].cache[x].data;
    clear_operation(hart[h].operation[p], RETIRED);
  end;
endruleset;

-- ============================================================================
-- Flush
-- ============================================================================
-- An interrupt squashes every uncommitted operation except an irrevocable
-- one at the head and clears the reservation.
ruleset h : hart_t do
  rule "flush"
    hart[h].flushes < FLUSH_LIMIT & hart[h].head < hart[h].tail
  ==>
  var first : count_t;
  begin
    first := hart[h].head;
    if irrevocable(h, first) then
      first := first + 1;
    endif;
    if first < hart[h].tail then
      kill(h, first);
    endif;
    clear_reservation(h);
    hart[h].flushes := hart[h].flushes + 1;
  end;
endruleset;

-- ============================================================================
-- Cache requests
-- ============================================================================
function wants_shared(h : hart_t; x : line_t) : boolean;
begin
  return exists p : pos_t do
    hart[h].operation[p].kind = LOAD & hart[h].operation[p].stage = KNOWN &
    hart[h].operation[p].line = x
  endexists;
end;

function wants_modified(h : hart_t; x : line_t) : boolean;
var p : pos_t;
begin
  for q : pos_t do
    if hart[h].operation[q].kind = STORE & hart[h].operation[q].stage = COMMITTED &
       hart[h].operation[q].line = x & older_stores_drained(h, q) then
      return true;
    endif;
  endfor;
  if hart[h].head = hart[h].size then
    return false;
  endif;
  p := hart[h].head;
  return hart[h].operation[p].stage = KNOWN &
         (hart[h].operation[p].kind = AMO | hart[h].operation[p].kind = LR |
          (hart[h].operation[p].kind = SC & hart[h].reservation_valid)) &
         hart[h].operation[p].line = x & older_stores_drained(h, p);
end;

ruleset h : hart_t; x : line_t do
  rule "request shared"
    hart[h].cache[x].state = INVALID & hart[h].cache[x].pending = NO_PENDING &
    wants_shared(h, x)
  ==>
  begin
    assert channel[h][x].request = NO_REQUEST "request channel busy";
    channel[h][x].request   := GET_S;
    hart[h].cache[x].pending := PENDING_S;
  end;

  rule "request modified"
    hart[h].cache[x].state != MODIFIED & hart[h].cache[x].pending = NO_PENDING &
    wants_modified(h, x)
  ==>
  begin
    assert channel[h][x].request = NO_REQUEST "request channel busy";
    channel[h][x].request   := GET_M;
    hart[h].cache[x].pending := PENDING_M;
  end;
endruleset;

-- ============================================================================
-- Directory
-- ============================================================================
procedure send_fill(x : line_t);
var h : hart_t;
begin
  h := directory[x].requester;
  assert channel[h][x].fill = NO_FILL "fill channel busy";
  channel[h][x].fill_data := directory[x].memory;
  if directory[x].want = GET_S then
    channel[h][x].fill     := FILL_S;
    directory[x].sharer[h] := true;
  else
    channel[h][x].fill := FILL_M;
    for k : hart_t do
      directory[x].sharer[k] := false;
    endfor;
    directory[x].owner_valid := true;
    directory[x].owner       := h;
  endif;
end;

ruleset h : hart_t; x : line_t do
  rule "directory takes request"
    channel[h][x].request != NO_REQUEST & !directory[x].busy
  ==>
  var probed : boolean;
  begin
    directory[x].busy      := true;
    directory[x].requester := h;
    directory[x].want      := channel[h][x].request;
    probed := false;
    for k : hart_t do
      if k != h then
        if directory[x].owner_valid & directory[x].owner = k then
          assert channel[k][x].probe = NO_PROBE "probe channel busy";
          if channel[h][x].request = GET_S then
            channel[k][x].probe := DOWNGRADE;
          else
            channel[k][x].probe := INVALIDATE;
          endif;
          directory[x].waiting[k] := true;
          probed := true;
        elsif directory[x].sharer[k] & channel[h][x].request = GET_M then
          assert channel[k][x].probe = NO_PROBE "probe channel busy";
          channel[k][x].probe     := INVALIDATE;
          directory[x].waiting[k] := true;
          probed := true;
        endif;
      endif;
    endfor;
    channel[h][x].request := NO_REQUEST;
    if !probed then
      send_fill(x);
    endif;
  end;

  rule "directory takes ack"
    channel[h][x].ack != NO_ACK
  ==>
  begin
    if !directory[x].busy | !directory[x].waiting[h] then
      error "unexpected ack";
    endif;
    if channel[h][x].ack = ACK_DATA then
      if !(directory[x].owner_valid & directory[x].owner = h) then
        error "data ack from a hart that is not the owner";
      endif;
      directory[x].memory      := channel[h][x].ack_data;
      directory[x].owner_valid := false;
      undefine directory[x].owner;
    endif;
    directory[x].sharer[h]  := directory[x].want = GET_S;
    directory[x].waiting[h] := false;
    channel[h][x].ack := NO_ACK;
    undefine channel[h][x].ack_data;
    if forall k : hart_t do !directory[x].waiting[k] endforall then
      send_fill(x);
    endif;
  end;
endruleset;

-- ============================================================================
-- Hart side of the cache
-- ============================================================================
ruleset h : hart_t; x : line_t do
  rule "fill arrives"
    channel[h][x].fill != NO_FILL
  ==>
  begin
    if hart[h].cache[x].pending = NO_PENDING then
      error "fill with no request";
    endif;
    if channel[h][x].fill = FILL_S then
      if hart[h].cache[x].state != INVALID | hart[h].cache[x].pending != PENDING_S then
        error "shared fill in an unexpected state";
      endif;
      hart[h].cache[x].state := SHARED;
    else
      if hart[h].cache[x].state = MODIFIED | hart[h].cache[x].pending != PENDING_M then
        error "modified fill in an unexpected state";
      endif;
      hart[h].cache[x].state := MODIFIED;
    endif;
    hart[h].cache[x].data    := channel[h][x].fill_data;
    hart[h].cache[x].pending := NO_PENDING;
    channel[h][x].fill := NO_FILL;
    undefine channel[h][x].fill_data;

    -- The completion unblocks the directory in the same step.
    assert directory[x].busy & directory[x].requester = h "fill without a transaction";
    directory[x].busy := false;
    undefine directory[x].requester;
    undefine directory[x].want;
  end;

  rule "probe arrives"
    channel[h][x].probe != NO_PROBE & !probe_deferred(h, x)
  ==>
  begin
    assert channel[h][x].ack = NO_ACK "ack channel busy";
    switch channel[h][x].probe
    case INVALIDATE:
      switch hart[h].cache[x].state
      case SHARED:
        channel[h][x].ack := ACK;
      case MODIFIED:
        channel[h][x].ack      := ACK_DATA;
        channel[h][x].ack_data := hart[h].cache[x].data;
      else
        error "invalidate to an invalid line";
      endswitch;
      hart[h].cache[x].state := INVALID;
      undefine hart[h].cache[x].data;
    case DOWNGRADE:
      if hart[h].cache[x].state != MODIFIED then
        error "downgrade to a line that is not modified";
      endif;
      channel[h][x].ack      := ACK_DATA;
      channel[h][x].ack_data := hart[h].cache[x].data;
      hart[h].cache[x].state := SHARED;
    endswitch;
    channel[h][x].probe := NO_PROBE;
    line_loss(h, x);
  end;

  rule "eviction"
    hart[h].cache[x].state != INVALID & hart[h].cache[x].pending = NO_PENDING &
    !directory[x].busy & channel[h][x].probe = NO_PROBE & !locked(h, x)
  ==>
  begin
    if hart[h].cache[x].state = MODIFIED then
      directory[x].memory      := hart[h].cache[x].data;
      directory[x].owner_valid := false;
      undefine directory[x].owner;
    else
      directory[x].sharer[h] := false;
    endif;
    hart[h].cache[x].state := INVALID;
    undefine hart[h].cache[x].data;
    line_loss(h, x);
  end;
endruleset;

-- ============================================================================
-- Restart
-- ============================================================================
-- Both programs finished: run the test again from reset.
rule "restart"
  (forall h : hart_t do
     hart[h].head = hart[h].size &
     forall p : pos_t do p >= hart[h].size | hart[h].operation[p].stage = RETIRED endforall
   endforall) &
  (forall x : line_t do
     !directory[x].busy &
     forall h : hart_t do
       channel[h][x].request = NO_REQUEST & channel[h][x].probe = NO_PROBE &
       channel[h][x].ack = NO_ACK & channel[h][x].fill = NO_FILL
     endforall
   endforall)
==>
begin
  initialize();
end;

-- ============================================================================
-- Coherence invariants
-- ============================================================================
invariant "one writer"
  forall x : line_t do forall h : hart_t do forall k : hart_t do
    (h != k & hart[h].cache[x].state = MODIFIED) -> hart[k].cache[x].state = INVALID
  endforall endforall endforall;

invariant "cached data is the latest write"
  forall x : line_t do forall h : hart_t do
    hart[h].cache[x].state != INVALID -> hart[h].cache[x].data = latest[x]
  endforall endforall;

invariant "memory holds the latest write when no hart owns the line"
  forall x : line_t do
    (forall h : hart_t do hart[h].cache[x].state != MODIFIED endforall &
     forall h : hart_t do channel[h][x].ack != ACK_DATA endforall) ->
    directory[x].memory = latest[x]
  endforall;
