const
  LINES: 3;
  WAYS: 2;
  SLOTS: 2;
  QUEUE: 3;
  SNOOP_BOUND: 12;
  BUDGET: 1;
  SNOOPS: 2;
  GROUP_CHOICES: 1;
  WALK_WAY: WAYS-1;
  GROUPS: true;
  NEW_GROUP: false;
  WALK: true;
  DIRTY_START: false;

  -- configuration switches
  FILL_TAKES_TWO_SLOTS: true;
  PARK_SEES_UNLOCK: true;
  WALK_WAITS_IN_PIPELINE: false;
  EXCEPTION_FILL: true;
  EXCEPTION_NEEDS_OLD_EPOCH: true;
  EXCEPTION_NEEDS_FULL_SET: true;
  WALK_PASSES_OVER: true;
  REVISIT_PASSED: true;
  REVISIT_FILLED: true;
  REVISIT_PASSES_OVER: false;
  DONE_WAITS_FOR_DRAIN: true;
  UPGRADE_DATA_KEEPS_PIN: false;
  CHECK_SNOOP_BOUND: false;

type
  line_t: 0..LINES-1;
  way_t: 0..WAYS-1;
  slot_t: 0..SLOTS-1;
  queue_t: 0..QUEUE-1;
  qcount_t: 0..QUEUE;
  age_t: 0..SNOOP_BOUND+1;
  index_t: 0..2;
  buffer_t: 0..1;
  core_in_t: 0..4+2*LINES;
  input_t: 0..8+2*LINES;
  length_t: 0..2;

  mesi_t: enum { ST_I, ST_S, ST_E, ST_M };
  presence_t: enum { PR_NONE, PR_SHARED, PR_OWNER };
  snoop_t: enum { SN_SHARED, SN_UNIQUE, SN_PREFETCH };
  op_t: enum { OP_NONE, OP_SNOOP, OP_FILL, OP_LOCK, OP_WALK };
  result_t: enum { RS_NONE, RS_ANSWER, RS_ANSWER_DATA, RS_ANSWER_BUFFER, RS_PARK, RS_NACK,
                   RS_FILLED, RS_NOT_ALLOCATED, RS_LOCKED, RS_FAIL_S, RS_FAIL_I, RS_SQUASHED,
                   RS_WALKED, RS_PASSED };
  mshr_state_t: enum { MS_IDLE, MS_SENT, MS_GRANTED, MS_ISSUED };
  request_t: enum { RQ_READ_SHARED, RQ_PREFETCH, RQ_READ_UNIQUE, RQ_UPGRADE };
  phase_t: enum { GP_IDLE, GP_PREPARE, GP_LOCK, GP_DRAIN, GP_ORDER, GP_WAIT, GP_WRITE, GP_UNLOCK };
  buffer_state_t: enum { WB_IDLE, WB_RESERVED, WB_FULL };
  walk_t: enum { WK_IDLE, WK_PENDING, WK_ISSUED, WK_WALKED };
  change_t: enum { CH_NONE, CH_BUSY, CH_DONE };

  way_rec: record
    tag: line_t;
    state: mesi_t;
    locked: boolean;
    pinned: boolean;
  end;

  data_rec: record
    line: line_t;
    version: boolean;
  end;

  op_rec: record
    kind: op_t;
    line: line_t;
    snoop: snoop_t;
    replay: boolean;
    slot: slot_t;
    tracked: boolean;
    reserved: boolean;
    has_buffer: boolean;
    grant: mesi_t;
    dataless: boolean;
    pass: boolean;
    index: index_t;
    way: way_t;
    tags: array [way_t] of line_t;
    result: result_t;
    victim_dirty: boolean;
    victim: line_t;
    revisit: boolean;
  end;

  queue_rec: record
    line: line_t;
    snoop: snoop_t;
    tracked: boolean;
  end;

  park_rec: record
    valid: boolean;
    ready: boolean;
    line: line_t;
    snoop: snoop_t;
  end;

  mshr_rec: record
    state: mshr_state_t;
    kind: request_t;
    line: line_t;
    grant: mesi_t;
    dataless: boolean;
    way: way_t;
  end;

  buffer_rec: record
    state: buffer_state_t;
    line: line_t;
    taken: boolean;
    data: boolean;
    version: boolean;
  end;

var
  ways: array [way_t] of way_rec;
  data: array [way_t] of data_rec;
  m1: op_rec;
  m2: op_rec;
  m3_fill: boolean;
  m3_way: way_t;
  fill_bubble: boolean;

  squash_valid: boolean;
  squash_pass: boolean;

  queue: array [queue_t] of queue_rec;
  queued: qcount_t;
  parked: array [slot_t] of park_rec;
  replay_passed: boolean;
  accepted: array [0..2] of boolean;
  unlock_last: boolean;
  tracking: boolean;
  tracked_age: age_t;

  mshr: mshr_rec;
  reserved: mshr_rec;
  buffers: array [buffer_t] of buffer_rec;

  budget: 0..BUDGET;
  snoops_left: 0..SNOOPS;
  phase: phase_t;
  group: array [0..1] of line_t;
  length: length_t;
  old_group: boolean;
  issue: index_t;
  held: index_t;
  pass: boolean;
  outstanding: index_t;
  change: change_t;
  walk: walk_t;
  revisit: boolean;

  presence: array [line_t] of presence_t;
  snooping: array [line_t] of boolean;
  acking: array [line_t] of boolean;
  version: array [line_t] of boolean;

-- rank of a line is its index, all lines share the one set

function holds(w: way_t; line: line_t): boolean;
begin
  return ways[w].state != ST_I & ways[w].tag = line;
end;

function present(line: line_t): boolean;
begin
  return exists w: way_t do holds(w, line) end;
end;

function owned(line: line_t): boolean;
begin
  return exists w: way_t do holds(w, line) & (ways[w].state = ST_E | ways[w].state = ST_M) end;
end;

function busy_line(line: line_t): boolean;
begin
  return (mshr.state != MS_IDLE & mshr.line = line)
       | (reserved.state != MS_IDLE & reserved.line = line)
       | exists b: buffer_t do buffers[b].state = WB_FULL & buffers[b].line = line end;
end;

function park_empty(): boolean;
begin
  return forall s: slot_t do !parked[s].valid end;
end;

function free_slot_count(): 0..SLOTS;
var n: 0..SLOTS;
begin
  n := 0;
  for s: slot_t do
    if !parked[s].valid then n := n + 1; end;
  end;
  return n;
end;

function replay_ready(): boolean;
begin
  return exists s: slot_t do parked[s].valid & parked[s].ready end;
end;

function snoop_legal(input: 0..LINES*3): boolean;
var count: 0..3;
    line: line_t;
begin
  if input = 0 then
    return true;
  end;
  line := (input - 1) / 3;
  count := 0;
  for i: 0..2 do
    if accepted[i] then count := count + 1; end;
  end;
  return !snooping[line] & !acking[line] & count < 3 & queued < QUEUE
       & (SNOOPS = 0 | snoops_left > 0);
end;

function way_enabled(w: way_t): boolean;
begin
  return change = CH_NONE | w != WALK_WAY;
end;

function drained(): boolean;
begin
  return !old_group;
end;

function head_line(line: line_t): boolean;
begin
  return phase != GP_IDLE & (group[0] = line | (length = 2 & group[1] = line));
end;

-- the way being disabled, for a fill of an old-epoch group whose set is otherwise full
function exception_fill(reserved_fill: boolean): boolean;
var old: boolean;
    full: boolean;
begin
  old := old_group & (reserved_fill | mshr.kind = RQ_PREFETCH);
  full := forall w: way_t do w = WALK_WAY | ways[w].locked | ways[w].pinned end;
  return EXCEPTION_FILL & change != CH_NONE
       & (old | !EXCEPTION_NEEDS_OLD_EPOCH) & (full | !EXCEPTION_NEEDS_FULL_SET);
end;

function victim_ok(w: way_t; buffer_free: boolean; exception: boolean): boolean;
begin
  return (way_enabled(w) | exception) & !ways[w].locked & !ways[w].pinned
       & (ways[w].state != ST_M | buffer_free);
end;

-- a walk step without its buffer stalls in M1 on a dirty line
function walk_stalls(): boolean;
begin
  return m1.kind = OP_WALK & !m1.has_buffer & ways[WALK_WAY].state = ST_M
       & buffers[0].state != WB_IDLE;
end;

function revisit_due(): boolean;
begin
  return change = CH_BUSY & walk = WK_WALKED & revisit & drained();
end;

function walk_waiting(): boolean;
begin
  return walk = WK_PENDING | revisit_due();
end;

-- an exception fill without the full-set condition is tried in the way being disabled first
function choose_victim(buffer_free: boolean; exception: boolean): 0..WAYS;
begin
  if exception & !EXCEPTION_NEEDS_FULL_SET & victim_ok(WALK_WAY, buffer_free, true) then
    return WALK_WAY;
  end;
  for w: way_t do
    if victim_ok(w, buffer_free, exception) & ways[w].state = ST_I then return w; end;
  end;
  for w: way_t do
    if victim_ok(w, buffer_free, exception) then return w; end;
  end;
  return WAYS;
end;

procedure clear_op(var op: op_rec);
begin
  undefine op;
  op.kind := OP_NONE;
end;

procedure clear_way(w: way_t);
begin
  ways[w].state := ST_I;
  undefine ways[w].tag;
end;

-- M1: the single decision stage

procedure decide(var op: op_rec);
var hit: 0..WAYS;
    victim: 0..WAYS;
    b: buffer_t;
    placed: boolean;
begin
  -- invalidation leaves the tag RAM alone, so only valid ways are compared
  for w: way_t do
    if ways[w].state != ST_I then
      if isundefined(op.tags[w]) then
        error "op acts on a stale tag";
      elsif op.tags[w] != ways[w].tag then
        error "op acts on a stale tag";
      end;
    end;
  end;
  hit := WAYS;
  if op.kind != OP_WALK then
    for w: way_t do
      if holds(w, op.line) then hit := w; end;
    end;
  end;

  switch op.kind
  case OP_SNOOP:
    if hit != WAYS & ways[hit].locked then
      if op.snoop = SN_PREFETCH then
        op.result := RS_NACK;
      else
        op.result := RS_PARK;
      end;
    elsif hit != WAYS then
      op.way := hit;
      if ways[hit].state = ST_M then
        op.result := RS_ANSWER_DATA;
      else
        op.result := RS_ANSWER;
      end;
      if op.snoop = SN_SHARED then
        ways[hit].state := ST_S;
      else
        clear_way(hit);
      end;
    else
      op.result := RS_ANSWER;
      for c: buffer_t do
        if buffers[c].state = WB_FULL & buffers[c].line = op.line & !buffers[c].taken then
          buffers[c].taken := true;
          op.result := RS_ANSWER_BUFFER;
        end;
      end;
    end;

  case OP_WALK:
    op.way := WALK_WAY;
    op.victim_dirty := false;
    if !op.revisit then
      walk := WK_WALKED;
    end;

    -- pass over a held line, and revisit the set after the drain
    if ways[WALK_WAY].state != ST_I & WALK_PASSES_OVER & (!op.revisit | REVISIT_PASSES_OVER)
       & (ways[WALK_WAY].locked | ways[WALK_WAY].pinned | head_line(ways[WALK_WAY].tag)) then
      if REVISIT_PASSED then
        revisit := true;
      end;
      op.result := RS_PASSED;
      return;
    end;

    if ways[WALK_WAY].state != ST_I then
      assert !ways[WALK_WAY].locked & !ways[WALK_WAY].pinned "walk evicts a locked or pinned line";
    end;
    if ways[WALK_WAY].state = ST_M then
      assert buffers[0].state = WB_IDLE | (op.has_buffer & buffers[0].state = WB_RESERVED)
        "walk step has no write-back buffer";
      op.victim_dirty := true;
      op.victim := ways[WALK_WAY].tag;
      buffers[0].state := WB_FULL;
      buffers[0].line := ways[WALK_WAY].tag;
      buffers[0].taken := false;
      buffers[0].data := false;
    end;
    clear_way(WALK_WAY);
    op.result := RS_WALKED;

  case OP_FILL:
    if op.reserved then
      b := 1;
    else
      b := 0;
    end;
    op.victim_dirty := false;
    placed := true;
    victim := WAYS;
    if op.reserved & reserved.kind = RQ_UPGRADE then
      op.way := reserved.way;
      assert ways[op.way].pinned "upgrade way not pinned";
      if op.dataless then
        if !holds(op.way, op.line) | ways[op.way].state != ST_S then
          error "dataless grant without the shared copy";
        end;
        placed := false;
      elsif ways[op.way].state != ST_I then
        error "upgrade data grant while the shared copy is held";
      end;
      ways[op.way].pinned := false;
      victim := op.way;

      -- a data grant whose pinned way is being disabled is placed as a ReadUnique fill
      if !op.dataless & !UPGRADE_DATA_KEEPS_PIN & change != CH_NONE & op.way = WALK_WAY
         & !exception_fill(true) then
        victim := WAYS;
      end;
    elsif hit != WAYS then
      assert !op.reserved & mshr.kind = RQ_PREFETCH & ways[hit].state = ST_S
        "fill for a line already held";
      victim := hit;
      placed := false;
    end;
    if placed & victim = WAYS then
      victim := choose_victim(op.has_buffer, exception_fill(op.reserved));
      if victim != WAYS & ways[victim].state != ST_I then
        assert !ways[victim].locked "locked line evicted";
        if ways[victim].state = ST_M then
          op.victim_dirty := true;
          op.victim := ways[victim].tag;
          buffers[b].state := WB_FULL;
          buffers[b].line := ways[victim].tag;
          buffers[b].taken := false;
          buffers[b].data := false;
        end;
      end;
    end;
    if victim = WAYS then
      assert !op.reserved "ordered fill has no way";
      op.result := RS_NOT_ALLOCATED;
    else
      if placed & victim = WALK_WAY & change != CH_NONE then
        assert exception_fill(op.reserved) "fill takes the way being disabled";
        if walk = WK_WALKED & REVISIT_FILLED & old_group then
          revisit := true;
        end;
      end;
      op.way := victim;
      ways[victim].tag := op.line;
      ways[victim].state := op.grant;
      if op.reserved then
        assert op.line = group[held] "ordered fill for the wrong line";
        if held = 1 then
          assert exists w: way_t do holds(w, group[0]) & ways[w].locked end
            "lock taken before the lower rank is held";
        end;
        ways[victim].locked := true;
      end;
      op.result := RS_FILLED;
    end;

  case OP_LOCK:
    if squash_valid & squash_pass = op.pass then
      op.result := RS_SQUASHED;
    else
      squash_valid := false;
      if hit != WAYS & (ways[hit].state = ST_E | ways[hit].state = ST_M) then
        for i: 0..1 do
          if i < op.index then
            assert owned(group[i])
                 & exists w: way_t do holds(w, group[i]) & ways[w].locked end
              "lock taken before the lower rank is held";
          end;
        end;
        ways[hit].locked := true;
        op.way := hit;
        op.result := RS_LOCKED;
      elsif hit != WAYS then
        ways[hit].pinned := true;
        op.way := hit;
        op.result := RS_FAIL_S;
        squash_valid := true;
        squash_pass := op.pass;
      else
        op.result := RS_FAIL_I;
        squash_valid := true;
        squash_pass := op.pass;
      end;
    end;
  else
  end;
end;

-- M2: the one data access and the results

procedure finish(var op: op_rec);
var slot: 0..SLOTS;
begin
  if m3_fill & op.kind != OP_NONE then
    error "data bank used by two stages";
  end;

  -- the tracked snoop has its result now
  if op.kind = OP_SNOOP & !op.replay & op.tracked then
    if CHECK_SNOOP_BOUND & tracked_age + 1 > SNOOP_BOUND then
      error "snoop to an unlocked line answered late";
    end;
    tracking := false;
    undefine tracked_age;
  end;

  switch op.kind
  case OP_SNOOP:
    switch op.result
    case RS_PARK:
      if !op.replay then
        slot := SLOTS;
        for s: slot_t do
          if !parked[s].valid then slot := s; end;
        end;
        if slot = SLOTS then
          error "parking buffer overflow";
        end;
      else
        slot := op.slot;
      end;
      parked[slot].valid := true;
      parked[slot].line := op.line;
      parked[slot].snoop := op.snoop;
      parked[slot].ready := PARK_SEES_UNLOCK & unlock_last;
    case RS_NACK:
      assert !op.replay "replayed prefetch snoop";
      snooping[op.line] := false;
    else
      if op.result = RS_ANSWER_DATA then
        if data[op.way].line != op.line | data[op.way].version != version[op.line] then
          error "snoop supplies stale data";
        end;
      end;
      if !op.replay then
      else
        undefine parked[op.slot];
        parked[op.slot].valid := false;
      end;
      if op.snoop = SN_SHARED & (op.result = RS_ANSWER | op.result = RS_ANSWER_DATA)
         & present(op.line) then
        presence[op.line] := PR_SHARED;
      else
        presence[op.line] := PR_NONE;
      end;
      snooping[op.line] := false;
    end;

  case OP_FILL:
    if op.result = RS_FILLED then
      if op.reserved & op.dataless then
        if data[op.way].line != op.line | data[op.way].version != version[op.line] then
          error "dataless grant merges stale data";
        end;
      end;
      if op.victim_dirty then
        if data[op.way].line != op.victim | data[op.way].version != version[op.victim] then
          error "victim read stale data";
        end;
      end;
    end;
    if op.reserved then
      if !op.victim_dirty & buffers[1].state = WB_RESERVED then
        buffers[1].state := WB_IDLE;
      end;
      undefine reserved;
      reserved.state := MS_IDLE;
      held := held + 1;
      if held = length then
        phase := GP_WRITE;
      else
        phase := GP_LOCK;
        issue := held;
      end;
    else
      if op.has_buffer & !op.victim_dirty then
        buffers[0].state := WB_IDLE;
      end;
      undefine mshr;
      mshr.state := MS_IDLE;
    end;
    acking[op.line] := false;

  case OP_LOCK:
    outstanding := outstanding - 1;
    switch op.result
    case RS_LOCKED:
      if phase = GP_LOCK then
        assert op.index = held "lock result out of order";
        if data[op.way].line != op.line | data[op.way].version != version[op.line] then
          error "lock merges stale data";
        end;
        held := held + 1;
        if held = length then
          phase := GP_WRITE;
        end;
      else
        error "lock taken after a failed lock";
      end;
    case RS_FAIL_S, RS_FAIL_I:
      assert phase = GP_LOCK & op.index = held "failed lock out of order";
      phase := GP_DRAIN;
      pass := !pass;
      reserved.line := op.line;
      if op.result = RS_FAIL_S then
        reserved.kind := RQ_UPGRADE;
        reserved.way := op.way;
      else
        reserved.kind := RQ_READ_UNIQUE;
      end;
    case RS_SQUASHED:
      assert phase = GP_DRAIN "lock squashed without a failure";
    else
    end;

  case OP_WALK:
    if op.victim_dirty then
      if data[op.way].line != op.victim | data[op.way].version != version[op.victim] then
        error "walk reads stale data";
      end;
    elsif op.has_buffer then
      buffers[0].state := WB_IDLE;
    end;
  else
  end;
end;

startstate
begin
  for w: way_t do
    undefine ways[w];
    ways[w].state := ST_I;
    ways[w].locked := false;
    ways[w].pinned := false;
    undefine data[w];
  end;
  clear_op(m1);
  clear_op(m2);
  m3_fill := false;
  undefine m3_way;
  fill_bubble := false;
  squash_valid := false;
  squash_pass := false;
  for q: queue_t do undefine queue[q]; end;
  queued := 0;
  for s: slot_t do
    undefine parked[s];
    parked[s].valid := false;
  end;
  replay_passed := false;
  for i: 0..2 do accepted[i] := false; end;
  unlock_last := false;
  tracking := false;
  undefine tracked_age;
  undefine mshr;
  mshr.state := MS_IDLE;
  undefine reserved;
  reserved.state := MS_IDLE;
  for b: buffer_t do
    undefine buffers[b];
    buffers[b].state := WB_IDLE;
  end;
  budget := BUDGET;
  snoops_left := SNOOPS;
  phase := GP_IDLE;
  undefine group;
  length := 0;
  old_group := false;
  undefine issue;
  undefine held;
  pass := false;
  outstanding := 0;
  change := CH_NONE;
  walk := WK_IDLE;
  revisit := false;
  for l: line_t do
    presence[l] := PR_NONE;
    snooping[l] := false;
    acking[l] := false;
    version[l] := false;
  end;
  -- both ways dirty, as a finished group leaves them
  if DIRTY_START then
    for w: way_t do
      ways[w].tag := w;
      ways[w].state := ST_M;
      data[w].line := w;
      data[w].version := false;
      presence[w] := PR_OWNER;
    end;
  end;
end;

-- one input a cycle from the home or the core side
function home_part(input: input_t): 0..4;
begin
  if input <= 4 then return input; else return 0; end;
end;

function core_part(input: input_t): core_in_t;
begin
  if input <= 4 then return 0; else return input - 4; end;
end;

-- an input that cannot change the cycle would only repeat the idle one
function input_useful(home_in: 0..4; core_in: core_in_t): boolean;
var idle: boolean;
begin
  idle := phase = GP_IDLE | phase = GP_UNLOCK;
  switch home_in
  case 1, 2:
    if mshr.state != MS_SENT then return false; end;
  case 3:
    if reserved.state != MS_SENT then return false; end;
  case 4:
    if !exists b: buffer_t do buffers[b].state = WB_FULL end then return false; end;
  else
  end;
  if core_in = 0 then
    return true;
  elsif core_in <= 3 then
    return (phase = GP_PREPARE & core_in <= length)
         | (GROUPS & core_in <= GROUP_CHOICES & idle & budget > 0 & change = CH_NONE);
  elsif core_in < 4 + LINES then
    return idle & budget > 0 & (mshr.state = MS_IDLE | mshr.state = MS_ISSUED);
  elsif core_in = 4 + LINES then
    return WALK & change = CH_NONE;
  else
    return NEW_GROUP & idle & budget > 0 & change != CH_NONE;
  end;
end;

-- one clock cycle: environment inputs are the ruleset parameters

-- one snoop at a time carries an age, and any accepted snoop may be the one
ruleset snoop_in: 0..LINES*3 do
ruleset track: 0..1 do
ruleset input: input_t do
  rule "cycle"
    snoop_legal(snoop_in) & (track = 1 -> CHECK_SNOOP_BOUND & snoop_in > 0 & !tracking)
    & input_useful(home_part(input), core_part(input))
  ==>
  var home_in: 0..4;
      core_in: core_in_t;
      next0: op_rec;
      entered_fill: boolean;
      slot: 0..SLOTS;
      line: line_t;
      unlock_now: boolean;
      stall: boolean;
  begin
    home_in := home_part(input);
    core_in := core_part(input);

    -- a stalled walk step holds M1, and nothing enters behind it
    stall := walk_stalls();

    -- M0 arbitration, tags read at the start of the cycle
    clear_op(next0);
    entered_fill := false;
    if !fill_bubble & !stall then
      if queued > 0 & !(replay_ready() & !replay_passed) then
        next0.kind := OP_SNOOP;
        next0.line := queue[0].line;
        next0.snoop := queue[0].snoop;
        next0.tracked := queue[0].tracked;
        next0.replay := false;
        for q: queue_t do
          if q < QUEUE - 1 then
            queue[q] := queue[q + 1];
          end;
        end;
        undefine queue[QUEUE - 1];
        queued := queued - 1;
        replay_passed := false;
      elsif replay_ready() then
        slot := SLOTS;
        for s: slot_t do
          if parked[s].valid & parked[s].ready then slot := s; end;
        end;
        next0.kind := OP_SNOOP;
        next0.line := parked[slot].line;
        next0.snoop := parked[slot].snoop;
        next0.replay := true;
        next0.slot := slot;
        parked[slot].ready := false;
        replay_passed := queued > 0;
      elsif reserved.state = MS_GRANTED then
        next0.kind := OP_FILL;
        next0.reserved := true;
        next0.has_buffer := true;
        next0.line := reserved.line;
        next0.grant := ST_E;
        next0.dataless := reserved.dataless;
        reserved.state := MS_ISSUED;
        entered_fill := true;
      elsif mshr.state = MS_GRANTED then
        -- an ordinary fill never waits for a buffer, and the walk has first claim
        next0.kind := OP_FILL;
        next0.reserved := false;
        next0.has_buffer := buffers[0].state = WB_IDLE & !walk_waiting();
        if next0.has_buffer then
          buffers[0].state := WB_RESERVED;
        end;
        next0.line := mshr.line;
        next0.grant := mshr.grant;
        next0.dataless := false;
        mshr.state := MS_ISSUED;
        entered_fill := true;
      elsif walk_waiting() & (WALK_WAITS_IN_PIPELINE | buffers[0].state = WB_IDLE) then
        next0.kind := OP_WALK;
        next0.has_buffer := buffers[0].state = WB_IDLE;
        if next0.has_buffer then
          buffers[0].state := WB_RESERVED;
        end;
        if walk = WK_PENDING then
          next0.revisit := false;
          walk := WK_ISSUED;
        else
          next0.revisit := true;
          revisit := false;
        end;
      elsif phase = GP_LOCK & issue < length then
        next0.kind := OP_LOCK;
        next0.line := group[issue];
        next0.index := issue;
        next0.pass := pass;
        issue := issue + 1;
        outstanding := outstanding + 1;
      end;
      if next0.kind != OP_NONE then
        for w: way_t do
          if isundefined(ways[w].tag) then
            undefine next0.tags[w];
          else
            next0.tags[w] := ways[w].tag;
          end;
        end;
      end;
    end;

    -- M3, M2, M1
    unlock_now := phase = GP_UNLOCK;
    finish(m2);
    if m1.kind != OP_NONE & !stall then
      decide(m1);
    end;
    if m2.kind = OP_FILL & m2.result = RS_FILLED then
      m3_fill := true;
      m3_way := m2.way;
      data[m2.way].line := m2.line;
      data[m2.way].version := version[m2.line];
    else
      m3_fill := false;
      undefine m3_way;
    end;
    if (m2.kind = OP_FILL | m2.kind = OP_WALK) & m2.victim_dirty then
      if m2.kind = OP_FILL & m2.reserved then
        buffers[1].data := true;
        buffers[1].version := version[m2.victim];
      else
        buffers[0].data := true;
        buffers[0].version := version[m2.victim];
      end;
    end;

    -- advance
    if stall then
      clear_op(m2);
    else
      m2 := m1;
      m1 := next0;
      if FILL_TAKES_TWO_SLOTS then
        fill_bubble := entered_fill;
      else
        fill_bubble := false;
      end;
    end;
    if m2.kind = OP_NONE then clear_op(m2); end;

    -- bulk write, then unlock with every lock bit cleared at once
    if phase = GP_UNLOCK then
      for w: way_t do
        ways[w].locked := false;
      end;
      for s: slot_t do
        if parked[s].valid then parked[s].ready := true; end;
      end;
      phase := GP_IDLE;
      undefine group;
      length := 0;
      old_group := false;
      undefine issue;
      undefine held;
    elsif phase = GP_WRITE then
      for i: 0..1 do
        for w: way_t do
          if i < length & holds(w, group[i]) then
            assert ways[w].locked "bulk write to an unlocked line";
            ways[w].state := ST_M;
            version[group[i]] := !version[group[i]];
            data[w].line := group[i];
            data[w].version := version[group[i]];
          end;
        end;
      end;
      phase := GP_UNLOCK;
    end;
    unlock_last := unlock_now;

    -- snoop ages and acceptance
    if tracking & tracked_age < SNOOP_BOUND + 1 then
      tracked_age := tracked_age + 1;
    end;
    accepted[2] := accepted[1];
    accepted[1] := accepted[0];
    accepted[0] := snoop_in > 0;
    if snoop_in > 0 then
      line := (snoop_in - 1) / 3;
      queue[queued].line := line;
      queue[queued].tracked := track = 1;
      if track = 1 then
        tracking := true;
        tracked_age := 0;
      end;
      switch (snoop_in - 1) % 3
        case 0: queue[queued].snoop := SN_SHARED;
        case 1: queue[queued].snoop := SN_UNIQUE;
        else queue[queued].snoop := SN_PREFETCH;
      end;
      queued := queued + 1;
      snooping[line] := true;
      if SNOOPS > 0 then
        snoops_left := snoops_left - 1;
      end;
    end;

    -- home answers, at most one a cycle
    switch home_in
    case 1, 2:
      if mshr.state = MS_SENT & !snooping[mshr.line] then
        if mshr.kind = RQ_PREFETCH & home_in = 2 then
          undefine mshr;
          mshr.state := MS_IDLE;
        else
          mshr.state := MS_GRANTED;
          if mshr.kind = RQ_READ_SHARED & home_in = 1 then
            mshr.grant := ST_S;
            presence[mshr.line] := PR_SHARED;
          else
            mshr.grant := ST_E;
            presence[mshr.line] := PR_OWNER;
          end;
          acking[mshr.line] := true;
        end;
      end;
    case 3:
      if reserved.state = MS_SENT & !snooping[reserved.line] then
        reserved.state := MS_GRANTED;
        reserved.dataless := reserved.kind = RQ_UPGRADE & presence[reserved.line] = PR_SHARED;
        presence[reserved.line] := PR_OWNER;
        acking[reserved.line] := true;
      end;
    case 4:
      for b: buffer_t do
        if buffers[b].state = WB_FULL & buffers[b].data & !snooping[buffers[b].line]
           & !acking[buffers[b].line] then
          if buffers[b].version != version[buffers[b].line] then
            error "write-back buffer holds stale data";
          end;
          if !buffers[b].taken then
            presence[buffers[b].line] := PR_NONE;
          end;
          undefine buffers[b];
          buffers[b].state := WB_IDLE;
        end;
      end;
    else
    end;

    -- change done
    if change = CH_BUSY & walk = WK_WALKED & !revisit & (drained() | !DONE_WAITS_FOR_DRAIN)
       & m1.kind != OP_WALK & m2.kind != OP_WALK then
      change := CH_DONE;
    end;

    -- a change write makes the group in flight an old-epoch one
    if WALK & core_in = 4 + LINES & change = CH_NONE then
      change := CH_BUSY;
      walk := WK_PENDING;
      old_group := phase != GP_IDLE;
    end;

    -- group sequencer and load misses
    switch phase
    case GP_IDLE:
      if GROUPS & core_in > 0 & core_in <= GROUP_CHOICES & budget > 0 & change = CH_NONE then
        budget := budget - 1;
        phase := GP_PREPARE;
        length := 2;
        switch core_in
          case 1: group[0] := 0; group[1] := 1;
          case 2: group[0] := 0; group[1] := 2;
          else group[0] := 1; group[1] := 2;
        end;
        issue := 0;
        held := 0;
      elsif NEW_GROUP & core_in > 4 + LINES & budget > 0 & change != CH_NONE then
        -- one line, because the new modulus gives every line of the set one rank
        budget := budget - 1;
        phase := GP_PREPARE;
        length := 1;
        group[0] := core_in - 5 - LINES;
        issue := 0;
        held := 0;
      elsif core_in > 3 & core_in < 4 + LINES & budget > 0 & mshr.state = MS_IDLE then
        line := core_in - 4;
        if !present(line) & !busy_line(line) then
          budget := budget - 1;
          mshr.state := MS_SENT;
          mshr.kind := RQ_READ_SHARED;
          mshr.line := line;
        end;
      end;
    case GP_PREPARE:
      if core_in > 0 & core_in <= length & mshr.state = MS_IDLE
         & !owned(group[core_in - 1]) & !busy_line(group[core_in - 1]) then
        mshr.state := MS_SENT;
        mshr.kind := RQ_PREFETCH;
        mshr.line := group[core_in - 1];
      elsif park_empty() & core_in = 0 & (old_group | change != CH_BUSY)
            & !busy_line(group[0]) & (length = 1 | !busy_line(group[1])) then
        phase := GP_LOCK;
      end;
    case GP_DRAIN:
      if outstanding = 0 then
        phase := GP_ORDER;
      end;
    case GP_ORDER:
      if buffers[1].state = WB_IDLE & !busy_line(reserved.line) then
        buffers[1].state := WB_RESERVED;
        reserved.state := MS_SENT;
        phase := GP_WAIT;
      end;
    else
    end;
  end;
end;
end;
end;

-- ownership

invariant "block holds only what the home granted"
  forall l: line_t do
    (owned(l) -> presence[l] = PR_OWNER)
    & (present(l) -> presence[l] != PR_NONE)
  end;

invariant "locked line is owned"
  forall w: way_t do
    ways[w].locked -> (ways[w].state = ST_E | ways[w].state = ST_M)
  end;

invariant "a parked snoop waits only for a lock"
  forall s: slot_t do
    (parked[s].valid & !parked[s].ready)
    -> ((exists w: way_t do holds(w, parked[s].line) & ways[w].locked end)
        | (m1.kind = OP_SNOOP & m1.replay & m1.slot = s)
        | (m2.kind = OP_SNOOP & m2.replay & m2.slot = s))
  end;

invariant "no snoop waits past the bound"
  CHECK_SNOOP_BOUND & tracking -> tracked_age <= SNOOP_BOUND;

-- reconfiguration

invariant "valid line in the disabled way after done"
  change = CH_DONE -> ways[WALK_WAY].state = ST_I;

invariant "new-epoch lock before done"
  change = CH_BUSY & !old_group -> phase = GP_IDLE | phase = GP_PREPARE;

liveness "every group finishes, every snoop is answered and the change is done"
  phase = GP_IDLE & queued = 0 & park_empty() & change != CH_BUSY
  & m1.kind = OP_NONE & m2.kind = OP_NONE;
