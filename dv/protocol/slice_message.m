-- Slice message model

const
  REQUESTERS: 2;
  SLOTS: 2;
  LINES: 2;
  WAYS: 2;
  MSHRS: 2;
  WB_ENTRIES: 2;
  QUEUE_DEPTH: 2;
  GROUPS: 2;
  MAX_TARGETS: 1;
  MAX_IN_FLIGHT: 3;
  REQUEST_BUDGET: 4;
  MAINT_BUDGET: 1;

  -- Earlier rules. Only the failure targets switch these on, in a copy.
  SELF_FILL_WAY_NOT_PENDING: false;
  LINE_REPLAY_WAITS_FOR_FILL: false;
  MAINT_IGNORES_MSHR: false;
  WB_FREED_AT_B: false;
  READ_VALUE_AT_OWN_COMMIT: false;

type
  requester_t: 0..REQUESTERS-1;
  slot_t: 0..SLOTS-1;
  op_t: 0..REQUESTERS*SLOTS;
  line_t: scalarset(LINES);
  way_t: 0..WAYS-1;
  mshr_t: 0..MSHRS-1;
  wb_t: 0..WB_ENTRIES-1;
  group_t: 0..GROUPS-1;
  queue_index_t: 0..QUEUE_DEPTH-1;
  queue_count_t: 0..QUEUE_DEPTH;
  target_index_t: 0..MAX_TARGETS-1;
  target_count_t: 0..MAX_TARGETS;
  copy_count_t: 0..MSHRS;
  budget_t: 0..REQUEST_BUDGET;
  maint_budget_t: 0..MAINT_BUDGET;
  age_t: 0..WB_ENTRIES-1;
  line_data_t: array [group_t] of boolean;

  kind_t: enum { READ, WRITE_PARTIAL, WRITE_FULL, CLEAN, INVALIDATE };
  op_state_t: enum { IDLE, INPUT, QUEUED, TARGET };
  wait_t: enum { WAIT_LINE, WAIT_EVENT };
  source_t: enum { SRC_MEM, SRC_WBUF, SRC_SELF, SRC_FULL };
  mshr_state_t: enum { MSHR_FREE, MSHR_FETCH, MSHR_READY };
  wb_state_t: enum { WB_FREE, WB_HELD, WB_ISSUED, WB_DONE };
  outcome_t: enum { OUT_REPLAY_LINE, OUT_REPLAY_EVENT, OUT_TARGET, OUT_MERGE,
                    OUT_HIT, OUT_SELF_FILL, OUT_MISS, OUT_MAINT };

  op_rec_t: record
    state: op_state_t;
    kind: kind_t;
    line: line_t;
    age: slot_t;
    stale: boolean;
  end;

  way_rec_t: record
    valid: boolean;
    dirty: boolean;
    pending: boolean;
    line: line_t;
    data: line_data_t;
  end;

  mshr_rec_t: record
    state: mshr_state_t;
    line: line_t;
    way: way_t;
    source: source_t;
    data: line_data_t;
    merged: array [group_t] of boolean;
    written: boolean;
    target_count: target_count_t;
    targets: array [target_index_t] of op_t;
    entry: wb_t;
  end;

  wb_rec_t: record
    state: wb_state_t;
    line: line_t;
    data: line_data_t;
    age: age_t;
    copies: copy_count_t;
  end;

  queue_rec_t: record
    op: op_t;
    reason: wait_t;
    woken: boolean;
  end;

var
  ops: array [op_t] of op_rec_t;
  ways: array [way_t] of way_rec_t;
  mshrs: array [mshr_t] of mshr_rec_t;
  entries: array [wb_t] of wb_rec_t;
  queue: array [queue_index_t] of queue_rec_t;
  queue_count: queue_count_t;
  memory: array [line_t] of line_data_t;
  requests_left: budget_t;
  maint_left: maint_budget_t;

-- Helpers

function maint_op(): op_t;
begin
  return REQUESTERS * SLOTS;
end;

function requester_of(i: op_t): requester_t;
begin
  return i / SLOTS;
end;

function requests_in_flight(): op_t;
var count: op_t;
begin
  count := 0;
  for i: op_t do
    if i != maint_op() & ops[i].state != IDLE then count := count + 1; endif;
  endfor;
  return count;
end;

-- only requester 0 keeps two requests in flight
function slots_of(r: requester_t): op_t;
begin
  return r = 0 ? SLOTS : 1;
end;

function in_mask(r: requester_t; w: way_t): boolean;
begin
  -- requester 0 may use way 0 only, so two lines already compete for one way
  return r = 1 | w = 0;
end;

function writes_group(k: kind_t; g: group_t): boolean;
begin
  switch k
    case WRITE_PARTIAL: return g = 0;
    case WRITE_FULL: return true;
  else
    return false;
  endswitch;
end;

function is_write(k: kind_t): boolean;
begin
  return k = WRITE_PARTIAL | k = WRITE_FULL;
end;

function is_maint(k: kind_t): boolean;
begin
  return k = CLEAN | k = INVALIDATE;
end;

function mshr_for(l: line_t): mshr_t;
begin
  for m: mshr_t do
    if mshrs[m].state != MSHR_FREE & mshrs[m].line = l then
      return m;
    endif;
  endfor;
  return 0;
end;

function has_mshr(l: line_t): boolean;
begin
  return exists m: mshr_t do mshrs[m].state != MSHR_FREE & mshrs[m].line = l endexists;
end;

function has_way(l: line_t): boolean;
begin
  return exists w: way_t do ways[w].valid & ways[w].line = l endexists;
end;

function way_for(l: line_t): way_t;
begin
  for w: way_t do
    if ways[w].valid & ways[w].line = l then
      return w;
    endif;
  endfor;
  return 0;
end;

function free_mshrs(): copy_count_t;
var count: copy_count_t;
begin
  count := 0;
  for m: mshr_t do
    if mshrs[m].state = MSHR_FREE then count := count + 1; endif;
  endfor;
  return count;
end;

function free_entries(): copy_count_t;
var count: copy_count_t;
begin
  count := 0;
  for e: wb_t do
    if entries[e].state = WB_FREE then count := count + 1; endif;
  endfor;
  return count;
end;

function busy_entries(): copy_count_t;
begin
  return WB_ENTRIES - free_entries();
end;

-- newest entry for the line that still awaits its B
function entry_matches(l: line_t): boolean;
begin
  return exists e: wb_t do
    (entries[e].state = WB_HELD | entries[e].state = WB_ISSUED) & entries[e].line = l
  endexists;
end;

function newest_entry(l: line_t): wb_t;
var best: wb_t;
    found: boolean;
begin
  best := 0;
  found := false;
  for e: wb_t do
    if (entries[e].state = WB_HELD | entries[e].state = WB_ISSUED) & entries[e].line = l then
      if !found | entries[e].age > entries[best].age then
        best := e;
        found := true;
      endif;
    endif;
  endfor;
  return best;
end;

function memory_side_latest(l: line_t): boolean;
begin
  if entry_matches(l) then
    return forall g: group_t do entries[newest_entry(l)].data[g] endforall;
  endif;
  return forall g: group_t do memory[l][g] endforall;
end;

function way_latest(w: way_t): boolean;
begin
  return forall g: group_t do ways[w].data[g] endforall;
end;

-- Data is tracked as one flag per byte group that is set while the copy holds
-- the latest committed value, so a write clears the flag in every other copy.
procedure supersede(l: line_t; g: group_t);
begin
  memory[l][g] := false;
  for e: wb_t do
    if entries[e].state != WB_FREE & entries[e].line = l then
      entries[e].data[g] := false;
    endif;
  endfor;
  for w: way_t do
    if !isundefined(ways[w].line) & ways[w].line = l then
      ways[w].data[g] := false;
    endif;
  endfor;
  for m: mshr_t do
    if mshrs[m].state != MSHR_FREE & mshrs[m].line = l & !isundefined(mshrs[m].data[g]) then
      mshrs[m].data[g] := false;
    endif;
  endfor;
  if READ_VALUE_AT_OWN_COMMIT then
    for i: op_t do
      if ops[i].state = TARGET & ops[i].line = l then
        ops[i].stale := true;
      endif;
    endfor;
  endif;
end;

-- Invalidate drops dirty data on purpose, so the copy that memory will hold
-- becomes the latest value.
procedure reload_latest(l: line_t);
var e: wb_t;
    from_entry: boolean;
begin
  from_entry := entry_matches(l);
  e := newest_entry(l);
  for g: group_t do
    supersede(l, g);
    if from_entry then
      entries[e].data[g] := true;
    else
      memory[l][g] := true;
    endif;
  endfor;
end;

function candidate(r: requester_t; v: way_t): boolean;
begin
  if !in_mask(r, v) | ways[v].pending then
    return false;
  endif;
  if exists w: way_t do in_mask(r, w) & !ways[w].pending & !ways[w].valid endexists then
    return !ways[v].valid;
  endif;
  return true;
end;

function any_candidate(r: requester_t): boolean;
begin
  return exists w: way_t do candidate(r, w) endexists;
end;

function older_in_queue(q: queue_index_t; l: line_t): boolean;
begin
  return exists p: queue_index_t do
    p < q & p < queue_count & ops[queue[p].op].line = l
  endexists;
end;

function queue_ready(q: queue_index_t): boolean;
begin
  if q >= queue_count | older_in_queue(q, ops[queue[q].op].line) then
    return false;
  endif;
  if queue[q].reason = WAIT_LINE & !LINE_REPLAY_WAITS_FOR_FILL then
    return true;
  endif;
  return queue[q].woken;
end;

function admitted(from_queue: boolean): boolean;
begin
  return free_mshrs() >= 1 & free_entries() >= 1 & (from_queue | queue_count < QUEUE_DEPTH);
end;

-- front of a requester's input FIFO
function input_front(r: requester_t; s: slot_t): boolean;
var i: op_t;
begin
  i := r * SLOTS + s;
  if ops[i].state != INPUT then
    return false;
  endif;
  return !exists t: slot_t do
    ops[r * SLOTS + t].state = INPUT & ops[r * SLOTS + t].age < ops[i].age
  endexists;
end;

function outcome(i: op_t; from_queue: boolean; q: queue_index_t): outcome_t;
var l: line_t;
    k: kind_t;
begin
  l := ops[i].line;
  k := ops[i].kind;

  -- check line order
  if !from_queue & exists p: queue_index_t do p < queue_count & ops[queue[p].op].line = l endexists then
    return OUT_REPLAY_LINE;
  endif;
  if from_queue & older_in_queue(q, l) then
    return OUT_REPLAY_LINE;
  endif;

  -- match a live MSHR
  if has_mshr(l) & !(is_maint(k) & MAINT_IGNORES_MSHR) then
    if is_maint(k) then
      return OUT_REPLAY_EVENT;
    elsif k = READ then
      if mshrs[mshr_for(l)].target_count < MAX_TARGETS then
        return OUT_TARGET;
      endif;
      return OUT_REPLAY_EVENT;
    endif;
    return OUT_MERGE;
  endif;

  -- look up the tag
  if is_maint(k) then
    return OUT_MAINT;
  endif;
  if has_way(l) then
    if k = WRITE_PARTIAL then
      return OUT_SELF_FILL;
    endif;
    return OUT_HIT;
  endif;
  if any_candidate(requester_of(i)) then
    return OUT_MISS;
  endif;
  return OUT_REPLAY_EVENT;
end;

procedure free_op(i: op_t);
begin
  if i != maint_op() then
    for t: slot_t do
      if ops[requester_of(i) * SLOTS + t].state != IDLE & ops[requester_of(i) * SLOTS + t].age > ops[i].age then
        ops[requester_of(i) * SLOTS + t].age := ops[requester_of(i) * SLOTS + t].age - 1;
      endif;
    endfor;
  endif;
  ops[i].state := IDLE;
  undefine ops[i].kind;
  undefine ops[i].line;
  undefine ops[i].age;
  undefine ops[i].stale;
end;

procedure check_read(i: op_t; data: line_data_t);
begin
  assert forall g: group_t do data[g] endforall "read returned a value other than the latest committed write";
  if READ_VALUE_AT_OWN_COMMIT & ops[i].state = TARGET then
    assert !ops[i].stale "read target returned a write that committed after the read";
  endif;
end;

procedure check_order(i: op_t);
var r: requester_t;
begin
  if i != maint_op() then
    r := requester_of(i);
    for t: slot_t do
      if ops[r * SLOTS + t].state != IDLE & r * SLOTS + t != i then
        assert !(ops[r * SLOTS + t].line = ops[i].line & ops[r * SLOTS + t].age < ops[i].age
                 & (ops[r * SLOTS + t].state = INPUT | ops[r * SLOTS + t].state = QUEUED))
          "requests of one requester to one line committed out of order";
      endif;
    endfor;
  endif;
end;

procedure remove_queue(q: queue_index_t);
begin
  for p: queue_index_t do
    if p >= q & p + 1 < queue_count then
      queue[p] := queue[p + 1];
    endif;
  endfor;
  queue_count := queue_count - 1;
  undefine queue[queue_count];
end;

procedure append_queue(i: op_t; reason: wait_t);
begin
  assert queue_count < QUEUE_DEPTH "replay queue overflow";
  queue[queue_count].op := i;
  queue[queue_count].reason := reason;
  queue[queue_count].woken := false;
  queue_count := queue_count + 1;
  ops[i].state := QUEUED;
end;

procedure free_entry(e: wb_t);
begin
  for f: wb_t do
    if entries[f].state != WB_FREE & entries[f].age > entries[e].age then
      entries[f].age := entries[f].age - 1;
    endif;
  endfor;
  entries[e].state := WB_FREE;
  undefine entries[e].line;
  undefine entries[e].data;
  undefine entries[e].age;
  undefine entries[e].copies;
end;

procedure alloc_entry(l: line_t; data: line_data_t);
var found: boolean;
begin
  found := false;
  for e: wb_t do
    if !found & entries[e].state = WB_FREE then
      entries[e].age := busy_entries();
      entries[e].state := WB_HELD;
      entries[e].line := l;
      entries[e].data := data;
      entries[e].copies := 0;
      found := true;
    endif;
  endfor;
  assert found "write-back entry allocated without a free entry";
end;

function alloc_mshr_index(): mshr_t;
begin
  for m: mshr_t do
    if mshrs[m].state = MSHR_FREE then
      return m;
    endif;
  endfor;
  error "MSHR allocated without a free MSHR";
  return 0;
end;

procedure free_mshr(m: mshr_t);
begin
  mshrs[m].state := MSHR_FREE;
  undefine mshrs[m].line;
  undefine mshrs[m].way;
  undefine mshrs[m].source;
  undefine mshrs[m].data;
  undefine mshrs[m].merged;
  undefine mshrs[m].written;
  undefine mshrs[m].target_count;
  undefine mshrs[m].targets;
  undefine mshrs[m].entry;
end;

procedure add_target(m: mshr_t; i: op_t);
begin
  mshrs[m].targets[mshrs[m].target_count] := i;
  mshrs[m].target_count := mshrs[m].target_count + 1;
  ops[i].state := TARGET;
  if READ_VALUE_AT_OWN_COMMIT then
    ops[i].stale := false;
  endif;
end;

procedure merge_write(m: mshr_t; i: op_t);
begin
  for g: group_t do
    if writes_group(ops[i].kind, g) then
      supersede(ops[i].line, g);
      mshrs[m].data[g] := true;
      mshrs[m].merged[g] := true;
    endif;
  endfor;
  mshrs[m].written := true;
end;

procedure commit_write(i: op_t);
begin
  free_op(i);
end;

-- Decision stage. The op leaves its input FIFO or replay-queue entry and takes
-- exactly one outcome.
procedure decide(i: op_t; from_queue: boolean; q: queue_index_t; victim: way_t);
var result: outcome_t;
    l: line_t;
    m: mshr_t;
    w: way_t;
    e: wb_t;
begin
  result := outcome(i, from_queue, q);
  l := ops[i].line;

  -- queue replays
  if result = OUT_REPLAY_LINE | result = OUT_REPLAY_EVENT then
    if !from_queue then
      append_queue(i, result = OUT_REPLAY_LINE ? WAIT_LINE : WAIT_EVENT);
    else
      queue[q].reason := result = OUT_REPLAY_LINE ? WAIT_LINE : WAIT_EVENT;
      queue[q].woken := false;
    endif;
    return;
  endif;

  check_order(i);
  if from_queue then
    remove_queue(q);
  endif;

  switch result
  case OUT_TARGET:
    add_target(mshr_for(l), i);

  case OUT_MERGE:
    merge_write(mshr_for(l), i);
    commit_write(i);

  case OUT_HIT:
    w := way_for(l);
    if ops[i].kind = READ then
      check_read(i, ways[w].data);
      free_op(i);
    else
      for g: group_t do
        if writes_group(ops[i].kind, g) then
          supersede(l, g);
          ways[w].data[g] := true;
        endif;
      endfor;
      ways[w].dirty := true;
      commit_write(i);
    endif;

  case OUT_SELF_FILL:
    w := way_for(l);
    m := alloc_mshr_index();
    mshrs[m].state := MSHR_FETCH;
    mshrs[m].line := l;
    mshrs[m].way := w;
    mshrs[m].source := SRC_SELF;
    mshrs[m].data := ways[w].data;
    for g: group_t do mshrs[m].merged[g] := false; endfor;
    mshrs[m].written := false;
    mshrs[m].target_count := 0;
    merge_write(m, i);
    if !SELF_FILL_WAY_NOT_PENDING then
      ways[w].pending := true;
    endif;
    commit_write(i);

  case OUT_MISS:
    assert candidate(requester_of(i), victim) "victim outside the candidates";
    if ways[victim].valid & ways[victim].dirty then
      alloc_entry(ways[victim].line, ways[victim].data);
    endif;
    ways[victim].valid := false;
    ways[victim].dirty := false;
    ways[victim].pending := true;
    undefine ways[victim].line;
    undefine ways[victim].data;

    m := alloc_mshr_index();
    mshrs[m].line := l;
    mshrs[m].way := victim;
    for g: group_t do mshrs[m].merged[g] := false; endfor;
    mshrs[m].written := false;
    mshrs[m].target_count := 0;
    if ops[i].kind = WRITE_FULL then
      mshrs[m].source := SRC_FULL;
      mshrs[m].state := MSHR_FETCH;
    elsif entry_matches(l) then
      e := newest_entry(l);
      mshrs[m].source := SRC_WBUF;
      mshrs[m].entry := e;
      mshrs[m].state := MSHR_FETCH;
      entries[e].copies := entries[e].copies + 1;
    else
      mshrs[m].source := SRC_MEM;
      mshrs[m].state := MSHR_FETCH;
    endif;
    if ops[i].kind = READ then
      add_target(m, i);
    else
      merge_write(m, i);
      commit_write(i);
    endif;

  case OUT_MAINT:
    if has_way(l) then
      w := way_for(l);
      if ways[w].dirty & ops[i].kind = CLEAN then
        alloc_entry(l, ways[w].data);
        ways[w].dirty := false;
      endif;
      if ops[i].kind = INVALIDATE then
        reload_latest(l);
        ways[w].valid := false;
        ways[w].dirty := false;
        if !ways[w].pending then
          undefine ways[w].line;
          undefine ways[w].data;
        endif;
      endif;
    endif;
    free_op(i);
  endswitch;
end;

-- Requests and maintenance ops

ruleset r: requester_t; k: kind_t; l: line_t do
  rule "issue request"
    requests_left > 0 & !is_maint(k) & requests_in_flight() < MAX_IN_FLIGHT
    & exists s: slot_t do s < slots_of(r) & ops[r * SLOTS + s].state = IDLE endexists
  ==>
  var i: op_t;
      count: slot_t;
      found: boolean;
  begin
    found := false;
    count := 0;
    for s: slot_t do
      if ops[r * SLOTS + s].state != IDLE then count := count + 1; endif;
    endfor;
    for s: slot_t do
      if !found & ops[r * SLOTS + s].state = IDLE then
        i := r * SLOTS + s;
        found := true;
      endif;
    endfor;
    ops[i].state := INPUT;
    ops[i].kind := k;
    ops[i].line := l;
    ops[i].age := count;
    requests_left := requests_left - 1;
  end;
endruleset;

ruleset k: kind_t; l: line_t do
  rule "issue maintenance op"
    maint_left > 0 & is_maint(k) & ops[maint_op()].state = IDLE
  ==>
  begin
    ops[maint_op()].state := INPUT;
    ops[maint_op()].kind := k;
    ops[maint_op()].line := l;
    maint_left := maint_left - 1;
  end;
endruleset;

-- Pipeline entry. Ops already between A and D are decided after a fill or
-- replay becomes ready, so no priority is modelled among these rules.

ruleset m: mshr_t do
  rule "fill op"
    mshrs[m].state = MSHR_READY
  ==>
  var w: way_t;
  begin
    w := mshrs[m].way;
    if mshrs[m].source = SRC_SELF then
      assert (ways[w].pending | SELF_FILL_WAY_NOT_PENDING) & !isundefined(ways[w].line) & ways[w].line = mshrs[m].line
        "self-fill way taken by another line";
    else
      assert ways[w].pending & !ways[w].valid "fill op into a way that is not reserved";
    endif;
    for g: group_t do
      if mshrs[m].source != SRC_SELF | mshrs[m].merged[g] then
        ways[w].data[g] := mshrs[m].data[g];
      endif;
    endfor;
    if mshrs[m].source != SRC_SELF then
      ways[w].dirty := mshrs[m].written;
    else
      ways[w].dirty := true;
    endif;
    ways[w].valid := true;
    ways[w].pending := false;
    ways[w].line := mshrs[m].line;

    for t: target_index_t do
      if t < mshrs[m].target_count then
        check_read(mshrs[m].targets[t], mshrs[m].data);
        free_op(mshrs[m].targets[t]);
      endif;
    endfor;
    free_mshr(m);

    -- wake event waiters
    for q: queue_index_t do
      if q < queue_count & (queue[q].reason = WAIT_EVENT | LINE_REPLAY_WAITS_FOR_FILL) then
        queue[q].woken := true;
      endif;
    endfor;
  end;
endruleset;

ruleset q: queue_index_t; victim: way_t do
  rule "replay op"
    queue_ready(q) & admitted(true)
    & (outcome(queue[q].op, true, q) = OUT_MISS ? candidate(requester_of(queue[q].op), victim) : victim = 0)
  ==>
  begin
    decide(queue[q].op, true, q, victim);
  end;
endruleset;

ruleset i: op_t; victim: way_t do
  rule "new op"
    admitted(false)
    & (i = maint_op() ? ops[i].state = INPUT : input_front(requester_of(i), i % SLOTS))
    & (outcome(i, false, 0) = OUT_MISS ? candidate(requester_of(i), victim) : victim = 0)
  ==>
  begin
    decide(i, false, 0, victim);
  end;
endruleset;

-- Memory and write-back buffer

ruleset m: mshr_t do
  rule "memory read data"
    mshrs[m].state = MSHR_FETCH & mshrs[m].source = SRC_MEM
  ==>
  begin
    for g: group_t do
      if !mshrs[m].merged[g] then
        mshrs[m].data[g] := memory[mshrs[m].line][g];
      endif;
    endfor;
    mshrs[m].state := MSHR_READY;
  end;

  rule "write-back buffer copy"
    mshrs[m].state = MSHR_FETCH & mshrs[m].source = SRC_WBUF
  ==>
  var e: wb_t;
  begin
    e := mshrs[m].entry;
    assert entries[e].state != WB_FREE "write-back entry freed before its copy was read";
    assert entries[e].line = mshrs[m].line "write-back entry reused before its copy was read";
    for g: group_t do
      if !mshrs[m].merged[g] then
        mshrs[m].data[g] := entries[e].data[g];
      endif;
    endfor;
    mshrs[m].state := MSHR_READY;
    entries[e].copies := entries[e].copies - 1;
    if entries[e].state = WB_DONE & entries[e].copies = 0 then
      free_entry(e);
    endif;
  end;
endruleset;

ruleset m: mshr_t do
  rule "self-fill or full-line data complete"
    mshrs[m].state = MSHR_FETCH & (mshrs[m].source = SRC_SELF | mshrs[m].source = SRC_FULL)
  ==>
  begin
    mshrs[m].state := MSHR_READY;
  end;
endruleset;

ruleset e: wb_t do
  rule "write-back issue"
    entries[e].state = WB_HELD
    & !exists f: wb_t do
        entries[f].state = WB_ISSUED & entries[f].line = entries[e].line
        | entries[f].state = WB_HELD & entries[f].line = entries[e].line & entries[f].age < entries[e].age
      endexists
  ==>
  begin
    entries[e].state := WB_ISSUED;
  end;

  rule "memory write and B"
    entries[e].state = WB_ISSUED
  ==>
  begin
    memory[entries[e].line] := entries[e].data;
    if entries[e].copies = 0 | WB_FREED_AT_B then
      free_entry(e);
    else
      entries[e].state := WB_DONE;
    endif;
  end;
endruleset;

startstate "reset"
begin
  for i: op_t do
    ops[i].state := IDLE;
    undefine ops[i].kind;
    undefine ops[i].line;
    undefine ops[i].age;
    undefine ops[i].stale;
  endfor;
  for w: way_t do
    ways[w].valid := false;
    ways[w].dirty := false;
    ways[w].pending := false;
    undefine ways[w].line;
    undefine ways[w].data;
  endfor;
  for m: mshr_t do
    free_mshr(m);
  endfor;
  for e: wb_t do
    entries[e].state := WB_FREE;
    undefine entries[e].line;
    undefine entries[e].data;
    undefine entries[e].age;
    undefine entries[e].copies;
  endfor;
  undefine queue;
  queue_count := 0;
  for l: line_t do
    for g: group_t do
      memory[l][g] := true;
    endfor;
  endfor;
  requests_left := REQUEST_BUDGET;
  maint_left := MAINT_BUDGET;
end;

-- Ownership

invariant "one MSHR per line"
  forall m: mshr_t do forall n: mshr_t do
    m = n | mshrs[m].state = MSHR_FREE | mshrs[n].state = MSHR_FREE | mshrs[m].line != mshrs[n].line
  endforall endforall;

invariant "one MSHR per way"
  forall m: mshr_t do forall n: mshr_t do
    m = n | mshrs[m].state = MSHR_FREE | mshrs[n].state = MSHR_FREE | mshrs[m].way != mshrs[n].way
  endforall endforall;

invariant "one copy per set"
  forall v: way_t do forall w: way_t do
    v = w | !ways[v].valid | !ways[w].valid | ways[v].line != ways[w].line
  endforall endforall;

-- Data: a line with no live MSHR holds its latest value in the cache, or in
-- memory and the write-back buffer when it is not cached or clean.
invariant "no dirty data lost"
  forall l: line_t do
    has_mshr(l)
    | (has_way(l) & way_latest(way_for(l)) & (ways[way_for(l)].dirty | memory_side_latest(l)))
    | (!has_way(l) & memory_side_latest(l))
  endforall;

-- Progress: once the budget is spent, every op is answered and the slice drains.
liveness "every request answered"
  requests_left = 0 & maint_left = 0
  & forall i: op_t do ops[i].state = IDLE endforall
  & forall m: mshr_t do mshrs[m].state = MSHR_FREE endforall
  & forall e: wb_t do entries[e].state = WB_FREE endforall;
