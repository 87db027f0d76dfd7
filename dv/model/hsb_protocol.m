const
  CORES: 3;
  WAYS: 2;
  LINES: 3;
  FILTER_SETS: 2;
  FILTER_WAYS: 1;
  BUDGET: 1;
  LOAD_LINES: 1;
  GROUPS: true;
  EVICTIONS: false;
  DIRTY_LINES: 0;

  -- configuration switches
  CAP_COUNTS_FILTER_WAYS: false;
  ORDERED_NEEDS_FREE_RESERVED_BUFFER: true;
  FILL_WAITS_FOR_BUFFER: false;
  LOCK_WAITS_FOR_LINE: true;
  CROSSED_ADDRESSES: false;
  BUFFER_ANSWERS_EVERY_SNOOP: false;

type
  core_t: scalarset(CORES);
  way_t: 0..WAYS-1;
  line_t: 0..LINES-1;
  slot_t: 0..1;
  count_t: 0..2;
  buffer_t: 0..1;

  mesi_t: enum { ST_I, ST_S, ST_E, ST_M };
  presence_t: enum { PR_NONE, PR_SHARED, PR_OWNER };
  request_t: enum { RQ_READ_SHARED, RQ_READ_UNIQUE, RQ_UPGRADE, RQ_PREFETCH };
  snoop_t: enum { SN_NONE, SN_SHARED, SN_UNIQUE, SN_PREFETCH };
  mshr_state_t: enum { MS_IDLE, MS_SENT, MS_GRANT_DATA, MS_GRANT_DATALESS };
  buffer_state_t: enum { WB_IDLE, WB_SENT, WB_GO };
  phase_t: enum { GP_IDLE, GP_PREPARE, GP_LOCK, GP_ORDER, GP_WAIT, GP_WRITE };
  home_state_t: enum { HS_IDLE, HS_SNOOP, HS_ACK, HS_WB_DATA };
  txn_t: enum { TX_READ_SHARED, TX_READ_UNIQUE, TX_UPGRADE, TX_PREFETCH,
                TX_WRITE_BACK, TX_BACK_INVALIDATE };

  way_rec: record
    tag: line_t;
    state: mesi_t;
    locked: boolean;
    pinned: boolean;
    current: boolean;
  end;

  mshr_rec: record
    state: mshr_state_t;
    kind: request_t;
    line: line_t;
    grant: mesi_t;
    current: boolean;
    way: way_t;
  end;

  buffer_rec: record
    state: buffer_state_t;
    line: line_t;
    taken: boolean;
    current: boolean;
  end;

  group_rec: record
    phase: phase_t;
    lines: array [slot_t] of line_t;
    next: count_t;
    written: count_t;
    prefetched: array [slot_t] of boolean;
  end;

  core_rec: record
    ways: array [way_t] of way_rec;
    mshr: mshr_rec;
    reserved: mshr_rec;
    buffers: array [buffer_t] of buffer_rec;
    group: group_rec;
    snoop: array [line_t] of snoop_t;
    parked: array [line_t] of boolean;
    budget: 0..BUDGET;
  end;

  home_rec: record
    presence: array [core_t] of presence_t;
    entry: boolean;
    memory_current: boolean;
    state: home_state_t;
    txn: txn_t;
    requester: core_t;
    pending: array [core_t] of boolean;
    nacked: boolean;
    buffer: buffer_t;
  end;

var
  cores: array [core_t] of core_rec;
  home: array [line_t] of home_rec;
  written_open: array [line_t] of boolean;
  writer: array [line_t] of core_t;

-- line addresses and their rank and filter set

function address(line: line_t): 0..15;
begin
  -- with four filter sets, lines 1 and 2 rank against their address order
  if CROSSED_ADDRESSES then
    switch line
      case 0: return 0;
      case 1: return 5;
      case 2: return 2;
      else return 7;
    end;
  end;

  switch line
    case 0: return 0;
    case 1: return 2;
    case 2: return 1;
    case 3: return 4;
    else return 3;
  end;
end;

function modulus(): 0..16;
begin
  if CAP_COUNTS_FILTER_WAYS then
    return FILTER_SETS * FILTER_WAYS;
  else
    return FILTER_SETS;
  end;
end;

function rank(line: line_t): 0..15;
begin
  return address(line) % modulus();
end;

function filter_set(line: line_t): 0..15;
begin
  return address(line) % FILTER_SETS;
end;

-- cache lookups

function valid(c: core_t; w: way_t): boolean;
begin
  return cores[c].ways[w].state != ST_I;
end;

function holds(c: core_t; w: way_t; line: line_t): boolean;
begin
  return valid(c, w) & cores[c].ways[w].tag = line;
end;

function present(c: core_t; line: line_t): boolean;
begin
  return exists w: way_t do holds(c, w, line) end;
end;

function owned(c: core_t; line: line_t): boolean;
begin
  return exists w: way_t do
    holds(c, w, line) & (cores[c].ways[w].state = ST_E | cores[c].ways[w].state = ST_M)
  end;
end;

function in_buffer(c: core_t; line: line_t): boolean;
begin
  return exists b: buffer_t do
    cores[c].buffers[b].state != WB_IDLE & cores[c].buffers[b].line = line
  end;
end;

function mshr_busy_on(c: core_t; line: line_t): boolean;
begin
  return (cores[c].mshr.state != MS_IDLE & cores[c].mshr.line = line)
       | (cores[c].reserved.state != MS_IDLE & cores[c].reserved.line = line);
end;

function line_busy_at(c: core_t; line: line_t): boolean;
begin
  return mshr_busy_on(c, line) | in_buffer(c, line);
end;

function ordering(c: core_t; line: line_t): boolean;
begin
  return (cores[c].group.phase = GP_ORDER | cores[c].group.phase = GP_WAIT)
       & cores[c].group.lines[cores[c].group.next] = line;
end;

function parked_count(c: core_t): 0..LINES;
var n: 0..LINES;
begin
  n := 0;
  for l: line_t do
    if cores[c].parked[l] then n := n + 1; end;
  end;
  return n;
end;

function locks_held(c: core_t): 0..WAYS;
var n: 0..WAYS;
begin
  n := 0;
  for w: way_t do
    if cores[c].ways[w].locked then n := n + 1; end;
  end;
  return n;
end;

-- home node helpers

function entries_in_set(set: 0..15): 0..LINES;
var n: 0..LINES;
begin
  n := 0;
  for l: line_t do
    if home[l].entry & filter_set(l) = set then n := n + 1; end;
  end;
  return n;
end;

function has_entry_room(line: line_t): boolean;
begin
  return home[line].entry | entries_in_set(filter_set(line)) < FILTER_WAYS;
end;

function waiting_request(c: core_t; line: line_t): boolean;
begin
  if home[line].state != HS_IDLE then
    return false;
  end;
  return (cores[c].mshr.state = MS_SENT & cores[c].mshr.line = line)
       | (cores[c].reserved.state = MS_SENT & cores[c].reserved.line = line);
end;

function nobody_pending(line: line_t): boolean;
begin
  return forall d: core_t do !home[line].pending[d] end;
end;

procedure end_txn(line: line_t);
begin
  home[line].state := HS_IDLE;
  undefine home[line].txn;
  undefine home[line].requester;
  undefine home[line].buffer;
  home[line].nacked := false;
end;

procedure drop_entry_if_unused(line: line_t);
begin
  if forall d: core_t do home[line].presence[d] = PR_NONE end then
    home[line].entry := false;
  end;
end;

function snoop_for(txn: txn_t): snoop_t;
begin
  switch txn
    case TX_READ_SHARED: return SN_SHARED;
    case TX_PREFETCH: return SN_PREFETCH;
  else
    return SN_UNIQUE;
  end;
end;

procedure send_snoop(d: core_t; line: line_t; kind: snoop_t);
begin
  if cores[d].snoop[line] != SN_NONE then
    error "second snoop to one line";
  end;
  cores[d].snoop[line] := kind;
  home[line].pending[d] := true;
end;

procedure grant(line: line_t);
var c: core_t;
    shared: boolean;
begin
  c := home[line].requester;
  shared := exists d: core_t do d != c & home[line].presence[d] != PR_NONE end;

  -- a requester that owns the line is not snooped, so memory may be stale
  assert home[line].memory_current | home[line].presence[c] = PR_OWNER "home grants stale data";
  switch home[line].txn
    case TX_READ_SHARED:
      cores[c].mshr.state := MS_GRANT_DATA;
      cores[c].mshr.current := home[line].memory_current;
      if shared then
        cores[c].mshr.grant := ST_S;
        home[line].presence[c] := PR_SHARED;
      else
        cores[c].mshr.grant := ST_E;
        home[line].presence[c] := PR_OWNER;
      end;
    case TX_PREFETCH:
      assert !shared "exclusive grant with other holders";
      cores[c].mshr.state := MS_GRANT_DATA;
      cores[c].mshr.grant := ST_E;
      cores[c].mshr.current := home[line].memory_current;
      home[line].presence[c] := PR_OWNER;
    case TX_READ_UNIQUE:
      assert !shared "exclusive grant with other holders";
      cores[c].reserved.state := MS_GRANT_DATA;
      cores[c].reserved.grant := ST_E;
      cores[c].reserved.current := home[line].memory_current;
      home[line].presence[c] := PR_OWNER;
    case TX_UPGRADE:
      assert !shared "exclusive grant with other holders";
      if home[line].presence[c] != PR_NONE then
        cores[c].reserved.state := MS_GRANT_DATALESS;
      else
        cores[c].reserved.state := MS_GRANT_DATA;
        cores[c].reserved.current := home[line].memory_current;
      end;
      cores[c].reserved.grant := ST_E;
      home[line].presence[c] := PR_OWNER;
  else
    error "grant for a transaction without one";
  end;
  home[line].state := HS_ACK;
end;

procedure comp_ack(c: core_t; line: line_t);
begin
  if home[line].state != HS_ACK | home[line].requester != c then
    error "completion acknowledgement without a grant";
  end;
  end_txn(line);
end;

-- data copies become stale when a group writes a line

procedure write_line(c: core_t; line: line_t);
begin
  home[line].memory_current := false;
  for d: core_t do
    for w: way_t do
      if d != c & holds(d, w, line) then
        cores[d].ways[w].current := false;
      end;
    end;
    for b: buffer_t do
      if cores[d].buffers[b].state != WB_IDLE & cores[d].buffers[b].line = line then
        cores[d].buffers[b].current := false;
      end;
    end;
    if cores[d].mshr.state = MS_GRANT_DATA & cores[d].mshr.line = line then
      cores[d].mshr.current := false;
    end;
    if cores[d].reserved.state = MS_GRANT_DATA & cores[d].reserved.line = line then
      cores[d].reserved.current := false;
    end;
  end;
end;

procedure clear_way(c: core_t; w: way_t);
begin
  cores[c].ways[w].state := ST_I;
  undefine cores[c].ways[w].tag;
  undefine cores[c].ways[w].current;
end;

procedure free_mshr(var m: mshr_rec);
begin
  undefine m;
  m.state := MS_IDLE;
end;

procedure free_buffer(var b: buffer_rec);
begin
  undefine b;
  b.state := WB_IDLE;
end;

-- victim handling: a dirty victim goes to the given buffer

procedure evict(c: core_t; w: way_t; b: buffer_t);
begin
  assert !cores[c].ways[w].locked "locked line evicted";
  assert !cores[c].ways[w].pinned "pinned line evicted";
  if cores[c].ways[w].state = ST_M then
    assert cores[c].buffers[b].state = WB_IDLE "victim buffer busy";
    cores[c].buffers[b].state := WB_SENT;
    cores[c].buffers[b].line := cores[c].ways[w].tag;
    cores[c].buffers[b].taken := false;
    cores[c].buffers[b].current := cores[c].ways[w].current;
  end;
  clear_way(c, w);
end;

function victim_ok(c: core_t; w: way_t; b: buffer_t): boolean;
begin
  return !cores[c].ways[w].locked & !cores[c].ways[w].pinned
       & (cores[c].ways[w].state != ST_M | cores[c].buffers[b].state = WB_IDLE);
end;

function victim_preferred(c: core_t; w: way_t; b: buffer_t): boolean;
begin
  return victim_ok(c, w, b)
       & (valid(c, w) -> forall v: way_t do !(victim_ok(c, v, b) & !valid(c, v)) end);
end;

-- replacement alone, as the old fill rule used it
function replaceable(c: core_t; w: way_t): boolean;
begin
  return !cores[c].ways[w].locked & !cores[c].ways[w].pinned
       & (valid(c, w) -> forall v: way_t do valid(c, v) | cores[c].ways[v].locked
                                            | cores[c].ways[v].pinned end);
end;

-- an ordinary fill of a line that the block already holds keeps that copy
procedure merge_fill(c: core_t; w: way_t; grant: mesi_t; current: boolean);
begin
  if cores[c].ways[w].state = ST_M | cores[c].ways[w].locked then
    return;
  end;
  assert current "fill data stale";
  cores[c].ways[w].current := true;
  if cores[c].ways[w].state = ST_S then
    cores[c].ways[w].state := grant;
  end;
end;

procedure advance_lock(c: core_t);
begin
  if cores[c].group.next = 1 then
    cores[c].group.next := 2;
    cores[c].group.phase := GP_WRITE;
    cores[c].group.written := 0;
  else
    cores[c].group.next := 1;
    cores[c].group.phase := GP_LOCK;
  end;
end;

procedure check_lock_order(c: core_t; line: line_t);
begin
  if cores[c].group.next = 0 then
    assert locks_held(c) = 0 "first lock taken while another is held";
  else
    assert owned(c, cores[c].group.lines[0])
         & exists w: way_t do holds(c, w, cores[c].group.lines[0]) & cores[c].ways[w].locked end
         "lock taken before the lower rank is held";
    assert rank(cores[c].group.lines[0]) < rank(line) "locks not in ascending rank";
  end;
end;

startstate
var line: 0..CORES*WAYS;
begin
  for c: core_t do
    for w: way_t do
      undefine cores[c].ways[w];
      cores[c].ways[w].state := ST_I;
      cores[c].ways[w].locked := false;
      cores[c].ways[w].pinned := false;
    end;
    free_mshr(cores[c].mshr);
    free_mshr(cores[c].reserved);
    for b: buffer_t do
      free_buffer(cores[c].buffers[b]);
    end;
    undefine cores[c].group;
    cores[c].group.phase := GP_IDLE;
    cores[c].budget := BUDGET;
    for l: line_t do
      cores[c].snoop[l] := SN_NONE;
      cores[c].parked[l] := false;
    end;
  end;

  -- dirty start: the first lines are held in M, two to a block, as earlier groups leave them
  for l: line_t do
    undefine home[l];
    for d: core_t do
      home[l].presence[d] := PR_NONE;
      home[l].pending[d] := false;
    end;
    home[l].entry := false;
    home[l].memory_current := true;
  end;
  line := 0;
  for c: core_t do
    for w: way_t do
      if line < DIRTY_LINES then
        cores[c].ways[w].tag := line;
        cores[c].ways[w].state := ST_M;
        cores[c].ways[w].current := true;
        home[line].presence[c] := PR_OWNER;
        home[line].entry := true;
        home[line].memory_current := false;
        line := line + 1;
      end;
    end;
  end;
  for l: line_t do
    home[l].state := HS_IDLE;
    home[l].nacked := false;
    written_open[l] := false;
    undefine writer[l];
  end;
end;

ruleset c: core_t do

  -- load miss

  ruleset l: line_t do
    rule "load miss sends ReadShared"
      cores[c].budget > 0 & l < LOAD_LINES
      & cores[c].mshr.state = MS_IDLE & !line_busy_at(c, l) & !ordering(c, l)
    ==>
    begin
      cores[c].budget := cores[c].budget - 1;
      cores[c].mshr.state := MS_SENT;
      cores[c].mshr.kind := RQ_READ_SHARED;
      cores[c].mshr.line := l;
    end;
  end;

  -- group start

  ruleset a: line_t do
    ruleset b: line_t do
      rule "group starts"
        GROUPS & cores[c].group.phase = GP_IDLE & cores[c].budget > 0 & rank(a) < rank(b)
      ==>
      begin
        cores[c].budget := cores[c].budget - 1;
        cores[c].group.phase := GP_PREPARE;
        cores[c].group.lines[0] := a;
        cores[c].group.lines[1] := b;
        cores[c].group.next := 0;
        cores[c].group.prefetched[0] := false;
        cores[c].group.prefetched[1] := false;
        assert rank(cores[c].group.lines[0]) != rank(cores[c].group.lines[1])
          "two lines of a group share a rank";
      end;
    end;
  end;

  -- ownership prefetch

  ruleset s: slot_t do
    rule "prefetch"
      cores[c].group.phase = GP_PREPARE & !cores[c].group.prefetched[s]
      & cores[c].mshr.state = MS_IDLE
      & !owned(c, cores[c].group.lines[s])
      & !line_busy_at(c, cores[c].group.lines[s])
      & !ordering(c, cores[c].group.lines[s])
    ==>
    begin
      cores[c].mshr.state := MS_SENT;
      cores[c].mshr.kind := RQ_PREFETCH;
      cores[c].mshr.line := cores[c].group.lines[s];
      cores[c].group.prefetched[s] := true;
    end;
  end;

  rule "lock phase starts"
    cores[c].group.phase = GP_PREPARE & parked_count(c) = 0
  ==>
  begin
    cores[c].group.phase := GP_LOCK;
    undefine cores[c].group.prefetched;
  end;

  -- lock op

  rule "lock op"
    cores[c].group.phase = GP_LOCK
    & (LOCK_WAITS_FOR_LINE -> !line_busy_at(c, cores[c].group.lines[cores[c].group.next]))
  ==>
  var line: line_t;
      hit: boolean;
  begin
    line := cores[c].group.lines[cores[c].group.next];
    hit := false;
    for w: way_t do
      if holds(c, w, line) then
        hit := true;
        if cores[c].ways[w].state = ST_E | cores[c].ways[w].state = ST_M then
          check_lock_order(c, line);
          cores[c].ways[w].locked := true;
          advance_lock(c);
        else
          cores[c].ways[w].pinned := true;
          cores[c].reserved.kind := RQ_UPGRADE;
          cores[c].reserved.way := w;
          cores[c].group.phase := GP_ORDER;
        end;
      end;
    end;
    if !hit then
      cores[c].reserved.kind := RQ_READ_UNIQUE;
      cores[c].group.phase := GP_ORDER;
    end;
  end;

  rule "ordered request sent"
    cores[c].group.phase = GP_ORDER
    & !line_busy_at(c, cores[c].group.lines[cores[c].group.next])
    & (ORDERED_NEEDS_FREE_RESERVED_BUFFER -> cores[c].buffers[1].state = WB_IDLE)
  ==>
  begin
    assert cores[c].reserved.state = MS_IDLE "reserved MSHR busy";
    cores[c].reserved.state := MS_SENT;
    cores[c].reserved.line := cores[c].group.lines[cores[c].group.next];
    cores[c].group.phase := GP_WAIT;
  end;

  -- fills of the ordinary MSHR

  ruleset w: way_t do
    rule "fill finds its line"
      cores[c].mshr.state = MS_GRANT_DATA & holds(c, w, cores[c].mshr.line)
    ==>
    var line: line_t;
    begin
      line := cores[c].mshr.line;
      merge_fill(c, w, cores[c].mshr.grant, cores[c].mshr.current);
      comp_ack(c, line);
      free_mshr(cores[c].mshr);
    end;

    -- the old rule: replacement picks the victim, then the fill waits for a buffer
    rule "fill picks its victim"
      FILL_WAITS_FOR_BUFFER
      & cores[c].mshr.state = MS_GRANT_DATA & !present(c, cores[c].mshr.line)
      & replaceable(c, w)
      & (!isundefined(cores[c].mshr.way)
         -> cores[c].ways[cores[c].mshr.way].locked | cores[c].ways[cores[c].mshr.way].pinned)
    ==>
    begin
      cores[c].mshr.way := w;
    end;

    rule "fill allocates"
      cores[c].mshr.state = MS_GRANT_DATA & !present(c, cores[c].mshr.line)
      & (FILL_WAITS_FOR_BUFFER
         -> !isundefined(cores[c].mshr.way) & cores[c].mshr.way = w
            & !cores[c].ways[w].locked & !cores[c].ways[w].pinned
            & (cores[c].ways[w].state = ST_M -> cores[c].buffers[0].state = WB_IDLE))
      & (!FILL_WAITS_FOR_BUFFER -> victim_preferred(c, w, 0))
    ==>
    var line: line_t;
    begin
      line := cores[c].mshr.line;
      assert cores[c].mshr.current "fill data stale";
      assert !(written_open[line] & writer[line] != c) "fill data of a partly written group";
      if valid(c, w) then
        evict(c, w, 0);
      end;
      cores[c].ways[w].tag := line;
      cores[c].ways[w].state := cores[c].mshr.grant;
      cores[c].ways[w].current := true;
      comp_ack(c, line);
      free_mshr(cores[c].mshr);
    end;
  end;

  rule "fill without allocating"
    cores[c].mshr.state = MS_GRANT_DATA & !present(c, cores[c].mshr.line)
    & (FILL_WAITS_FOR_BUFFER
       -> forall w: way_t do cores[c].ways[w].locked | cores[c].ways[w].pinned end)
    & (!FILL_WAITS_FOR_BUFFER -> forall w: way_t do !victim_ok(c, w, 0) end)
  ==>
  var line: line_t;
  begin
    line := cores[c].mshr.line;
    assert cores[c].mshr.current "fill data stale";
    assert !(written_open[line] & writer[line] != c) "fill data of a partly written group";
    comp_ack(c, line);
    free_mshr(cores[c].mshr);
  end;

  -- fills of the reserved MSHR install the line locked

  rule "ordered upgrade grant installs locked"
    (cores[c].reserved.state = MS_GRANT_DATA | cores[c].reserved.state = MS_GRANT_DATALESS)
    & cores[c].reserved.kind = RQ_UPGRADE
  ==>
  var line: line_t;
      w: way_t;
      pinned: way_t;
  begin
    line := cores[c].reserved.line;
    pinned := cores[c].reserved.way;
    w := pinned;
    assert cores[c].group.phase = GP_WAIT & cores[c].group.lines[cores[c].group.next] = line
      "ordered grant without a lock phase";
    assert cores[c].ways[pinned].pinned "upgrade way not pinned";

    -- a copy that a fill put back after the failed lock is kept where it is
    if present(c, line) then
      for v: way_t do
        if holds(c, v, line) then
          w := v;
        end;
      end;
      assert cores[c].ways[w].state != ST_M "upgrade of a dirty line";
      assert cores[c].ways[w].current "upgrade keeps stale copy";
    elsif cores[c].reserved.state = MS_GRANT_DATALESS then
      error "dataless grant without the shared copy";
    else
      if valid(c, pinned) then
        error "upgrade data grant while the pinned way is in use";
      end;
      assert cores[c].reserved.current "fill data stale";
      cores[c].ways[w].tag := line;
      cores[c].ways[w].current := true;
    end;
    assert !(written_open[line] & writer[line] != c) "fill data of a partly written group";
    check_lock_order(c, line);
    cores[c].ways[pinned].pinned := false;
    cores[c].ways[w].state := ST_E;
    cores[c].ways[w].locked := true;
    comp_ack(c, line);
    free_mshr(cores[c].reserved);
    advance_lock(c);
  end;

  rule "ordered grant without a way"
    cores[c].reserved.state != MS_IDLE & cores[c].reserved.state != MS_SENT
    & cores[c].reserved.kind = RQ_READ_UNIQUE & !present(c, cores[c].reserved.line)
    & forall w: way_t do cores[c].ways[w].locked | cores[c].ways[w].pinned end
  ==>
  begin
    error "ordered fill has no way";
  end;

  ruleset w: way_t do
    rule "ordered fill finds its line"
      (cores[c].reserved.state = MS_GRANT_DATA | cores[c].reserved.state = MS_GRANT_DATALESS)
      & cores[c].reserved.kind = RQ_READ_UNIQUE & holds(c, w, cores[c].reserved.line)
    ==>
    var line: line_t;
    begin
      line := cores[c].reserved.line;
      assert cores[c].group.phase = GP_WAIT & cores[c].group.lines[cores[c].group.next] = line
        "ordered grant without a lock phase";
      if cores[c].reserved.state != MS_GRANT_DATA then
        error "dataless grant of a ReadUnique";
      end;
      assert !cores[c].ways[w].locked & !cores[c].ways[w].pinned "ordered fill meets a locked copy";
      merge_fill(c, w, ST_E, cores[c].reserved.current);
      assert !(written_open[line] & writer[line] != c) "fill data of a partly written group";
      check_lock_order(c, line);
      cores[c].ways[w].locked := true;
      comp_ack(c, line);
      free_mshr(cores[c].reserved);
      advance_lock(c);
    end;

    rule "ordered fill installs locked"
      (cores[c].reserved.state = MS_GRANT_DATA | cores[c].reserved.state = MS_GRANT_DATALESS)
      & cores[c].reserved.kind = RQ_READ_UNIQUE & !present(c, cores[c].reserved.line)
      & victim_preferred(c, w, 1)
    ==>
    var line: line_t;
    begin
      line := cores[c].reserved.line;
      assert cores[c].group.phase = GP_WAIT & cores[c].group.lines[cores[c].group.next] = line
        "ordered grant without a lock phase";
      if cores[c].reserved.state != MS_GRANT_DATA then
        error "dataless grant of a ReadUnique";
      end;
      assert cores[c].reserved.current "fill data stale";
      if valid(c, w) then
        evict(c, w, 1);
      end;
      assert !(written_open[line] & writer[line] != c) "fill data of a partly written group";
      check_lock_order(c, line);
      cores[c].ways[w].tag := line;
      cores[c].ways[w].current := true;
      cores[c].ways[w].state := ST_E;
      cores[c].ways[w].locked := true;
      comp_ack(c, line);
      free_mshr(cores[c].reserved);
      advance_lock(c);
    end;
  end;

  -- bulk write, then every lock clears at once

  rule "bulk write of one line"
    cores[c].group.phase = GP_WRITE & cores[c].group.written < 2
  ==>
  var line: line_t;
  begin
    line := cores[c].group.lines[cores[c].group.written];
    for w: way_t do
      if holds(c, w, line) then
        assert cores[c].ways[w].locked "bulk write to an unlocked line";
        cores[c].ways[w].state := ST_M;
        cores[c].ways[w].current := true;
      end;
    end;
    assert owned(c, line) "bulk write to a line not held";
    write_line(c, line);
    written_open[line] := true;
    writer[line] := c;
    cores[c].group.written := cores[c].group.written + 1;
  end;

  rule "unlock"
    cores[c].group.phase = GP_WRITE & cores[c].group.written = 2
  ==>
  begin
    for s: slot_t do
      written_open[cores[c].group.lines[s]] := false;
      undefine writer[cores[c].group.lines[s]];
    end;
    for w: way_t do
      cores[c].ways[w].locked := false;
    end;
    undefine cores[c].group;
    cores[c].group.phase := GP_IDLE;
  end;

  -- write-back data after the go-ahead

  ruleset b: buffer_t do
    rule "write-back data"
      cores[c].buffers[b].state = WB_GO
    ==>
    var line: line_t;
    begin
      line := cores[c].buffers[b].line;
      if home[line].state != HS_WB_DATA | home[line].requester != c | home[line].buffer != b then
        error "write-back data without a go-ahead";
      end;
      if !cores[c].buffers[b].taken then
        assert cores[c].buffers[b].current "write-back of stale data";
        assert home[line].presence[c] = PR_OWNER "write-back from a core that does not own the line";
        home[line].memory_current := true;
        home[line].presence[c] := PR_NONE;
      end;
      drop_entry_if_unused(line);
      free_buffer(cores[c].buffers[b]);
      end_txn(line);
    end;
  end;

  -- snoops: answered at once, parked on a locked line, replayed after the unlock

  ruleset l: line_t do
    rule "snoop"
      cores[c].snoop[l] != SN_NONE
      & !(exists w: way_t do holds(c, w, l) & cores[c].ways[w].locked end
          & cores[c].snoop[l] != SN_PREFETCH)
    ==>
    var kind: snoop_t;
        done: boolean;
    begin
      kind := cores[c].snoop[l];
      if !home[l].pending[c] then
        error "snoop without a home transaction";
      end;
      if (cores[c].mshr.state = MS_GRANT_DATA & cores[c].mshr.line = l)
         | ((cores[c].reserved.state = MS_GRANT_DATA | cores[c].reserved.state = MS_GRANT_DATALESS)
            & cores[c].reserved.line = l) then
        error "snoop to a line granted but not acknowledged";
      end;
      done := false;

      -- locked line: only the prefetch snoop gets here
      for w: way_t do
        if holds(c, w, l) & cores[c].ways[w].locked then
          home[l].nacked := true;
          done := true;
        end;
      end;

      -- line waiting in a write-back buffer
      -- once a snoop has taken the buffer's data, the block answers as for a line not present
      if !done then
        for b: buffer_t do
          if cores[c].buffers[b].state = WB_SENT & cores[c].buffers[b].line = l
             & (!cores[c].buffers[b].taken | BUFFER_ANSWERS_EVERY_SNOOP) then
            home[l].memory_current := cores[c].buffers[b].current;
            home[l].presence[c] := PR_NONE;
            cores[c].buffers[b].taken := true;
            done := true;
          end;
        end;
      end;

      -- line in the cache
      if !done then
        home[l].presence[c] := PR_NONE;
        for w: way_t do
          if holds(c, w, l) then
            assert !cores[c].ways[w].locked "locked line downgraded";
            assert cores[c].ways[w].current "snoop sees stale data";
            if cores[c].ways[w].state = ST_M then
              home[l].memory_current := true;
            end;
            if kind = SN_SHARED then
              cores[c].ways[w].state := ST_S;
              home[l].presence[c] := PR_SHARED;
            else
              clear_way(c, w);
            end;
          end;
        end;
      end;

      cores[c].snoop[l] := SN_NONE;
      cores[c].parked[l] := false;
      home[l].pending[c] := false;
    end;

    rule "snoop parked"
      cores[c].snoop[l] != SN_NONE & cores[c].snoop[l] != SN_PREFETCH & !cores[c].parked[l]
      & exists w: way_t do holds(c, w, l) & cores[c].ways[w].locked end
    ==>
    begin
      if parked_count(c) >= 2 then
        error "parking buffer overflow";
      end;
      cores[c].parked[l] := true;
    end;
  end;

  -- dirty eviction by traffic to other sets

  ruleset w: way_t do
    rule "eviction"
      EVICTIONS & cores[c].group.phase = GP_IDLE
      & valid(c, w) & cores[c].ways[w].state = ST_M & !cores[c].ways[w].locked
      & !cores[c].ways[w].pinned & cores[c].buffers[0].state = WB_IDLE
      & !mshr_busy_on(c, cores[c].ways[w].tag)
    ==>
    begin
      evict(c, w, 0);
    end;
  end;

end;

-- home node: request waiting, serialization, filter

ruleset c: core_t do
  ruleset l: line_t do
    rule "home starts a request"
      waiting_request(c, l) & has_entry_room(l)
    ==>
    var kind: request_t;
    begin
      if cores[c].mshr.state = MS_SENT & cores[c].mshr.line = l then
        kind := cores[c].mshr.kind;
      else
        kind := cores[c].reserved.kind;
      end;
      home[l].entry := true;
      home[l].requester := c;
      home[l].nacked := false;
      home[l].state := HS_SNOOP;
      switch kind
        case RQ_READ_SHARED:
          home[l].txn := TX_READ_SHARED;
        case RQ_READ_UNIQUE:
          home[l].txn := TX_READ_UNIQUE;
        case RQ_UPGRADE:
          home[l].txn := TX_UPGRADE;
        case RQ_PREFETCH:
          home[l].txn := TX_PREFETCH;
      end;
      for d: core_t do
        if d != c & (home[l].presence[d] = PR_OWNER
                     | (home[l].presence[d] = PR_SHARED & kind != RQ_READ_SHARED)) then
          send_snoop(d, l, snoop_for(home[l].txn));
        end;
      end;
    end;

    -- the filter records the block as I, but its write-back of the line still
    -- waits for the go-ahead
    rule "home snoops a block that it records as I"
      home[l].state = HS_SNOOP & home[l].presence[c] = PR_NONE & !home[l].pending[c]
      & (home[l].txn = TX_BACK_INVALIDATE | home[l].requester != c)
      & exists b: buffer_t do
          cores[c].buffers[b].state = WB_SENT & cores[c].buffers[b].line = l
        end
    ==>
    begin
      send_snoop(c, l, snoop_for(home[l].txn));
    end;

    ruleset b: buffer_t do
      rule "home sends write-back go-ahead"
        home[l].state = HS_IDLE & cores[c].buffers[b].state = WB_SENT & cores[c].buffers[b].line = l
      ==>
      begin
        home[l].state := HS_WB_DATA;
        home[l].txn := TX_WRITE_BACK;
        home[l].requester := c;
        home[l].buffer := b;
        cores[c].buffers[b].state := WB_GO;
      end;
    end;
  end;
end;

ruleset l: line_t do
  rule "home collects snoop responses"
    home[l].state = HS_SNOOP & nobody_pending(l)
  ==>
  var c: core_t;
  begin
    if home[l].txn = TX_BACK_INVALIDATE then
      assert forall d: core_t do home[l].presence[d] = PR_NONE end "back-invalidation left a holder";
      home[l].entry := false;
      end_txn(l);
    elsif home[l].nacked then
      assert home[l].txn = TX_PREFETCH "nack of an ordered request";
      c := home[l].requester;
      free_mshr(cores[c].mshr);
      drop_entry_if_unused(l);
      end_txn(l);
    else
      grant(l);
    end;
  end;

  -- one back-invalidation at a time per filter set, and the waiting request
  -- takes the entry it frees
  rule "home back-invalidates a filter entry"
    home[l].state = HS_IDLE & home[l].entry
    & !(exists v: line_t do
          filter_set(v) = filter_set(l) & home[v].state != HS_IDLE
          & home[v].txn = TX_BACK_INVALIDATE
        end)
    & exists c: core_t do exists r: line_t do
        r != l & filter_set(r) = filter_set(l) & waiting_request(c, r) & !has_entry_room(r)
      end end
  ==>
  begin
    home[l].state := HS_SNOOP;
    home[l].txn := TX_BACK_INVALIDATE;
    for d: core_t do
      if home[l].presence[d] != PR_NONE then
        send_snoop(d, l, SN_UNIQUE);
      end;
    end;
  end;
end;

-- ownership, data, locks and filter, checked in one pass over the state

function consistent(): boolean;
var owners: array [line_t] of 0..CORES*WAYS;
    holders: array [line_t] of 0..CORES*WAYS;
    dirty: array [line_t] of boolean;
    copies: array [core_t] of array [line_t] of 0..WAYS;
    entries: array [line_t] of 0..LINES;
    line: line_t;
begin
  for l: line_t do
    owners[l] := 0;
    holders[l] := 0;
    dirty[l] := false;
    entries[l] := 0;
    for c: core_t do copies[c][l] := 0; end;
  end;

  for c: core_t do
    for w: way_t do
      if valid(c, w) then
        line := cores[c].ways[w].tag;
        holders[line] := holders[line] + 1;
        copies[c][line] := copies[c][line] + 1;
        if cores[c].ways[w].state = ST_E | cores[c].ways[w].state = ST_M then
          owners[line] := owners[line] + 1;
        end;
        if cores[c].ways[w].state = ST_M then
          dirty[line] := true;
        end;
        assert cores[c].ways[w].current "cached copy is stale";
        assert home[line].entry "filter misses a cached line";
        assert !(written_open[line] & writer[line] != c) "partly written group seen by another core";
      end;
      assert cores[c].ways[w].locked -> (cores[c].ways[w].state = ST_E | cores[c].ways[w].state = ST_M)
        "locked line not owned";
    end;
    for b: buffer_t do
      if cores[c].buffers[b].state != WB_IDLE & !cores[c].buffers[b].taken then
        dirty[cores[c].buffers[b].line] := true;
        holders[cores[c].buffers[b].line] := holders[cores[c].buffers[b].line] + 1;
        owners[cores[c].buffers[b].line] := owners[cores[c].buffers[b].line] + 1;
      end;
    end;
    if cores[c].mshr.state = MS_GRANT_DATA then
      assert !(written_open[cores[c].mshr.line] & writer[cores[c].mshr.line] != c)
        "partly written group granted to another core";
    end;
    if cores[c].reserved.state = MS_GRANT_DATA then
      assert !(written_open[cores[c].reserved.line] & writer[cores[c].reserved.line] != c)
        "partly written group granted to another core";
    end;
  end;

  for l: line_t do
    if home[l].entry then
      entries[filter_set(l)] := entries[filter_set(l)] + 1;
    end;
  end;

  for l: line_t do
    assert owners[l] <= 1 "two owners of one line";
    assert owners[l] = 1 -> holders[l] = 1 "shared copy beside an owner";
    for c: core_t do
      assert copies[c][l] <= 1 "one line in two ways";
    end;
    assert (home[l].state = HS_IDLE & !dirty[l]) -> home[l].memory_current
      "memory stale with no dirty copy";
    assert entries[l] <= FILTER_WAYS "filter set over its ways";
  end;
  return true;
end;

invariant "ownership, data, locks and filter" consistent();

function quiet(): boolean;
begin
  return forall c: core_t do
      cores[c].group.phase = GP_IDLE & cores[c].mshr.state = MS_IDLE
      & cores[c].reserved.state = MS_IDLE
      & cores[c].buffers[0].state = WB_IDLE & cores[c].buffers[1].state = WB_IDLE
      & forall l: line_t do cores[c].snoop[l] = SN_NONE end
    end
    & forall l: line_t do home[l].state = HS_IDLE end;
end;

-- a quiet end state is not a deadlock
rule "quiet"
  quiet()
==>
begin
end;
