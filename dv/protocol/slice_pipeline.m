-- Slice pipeline model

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
  REQUEST_BUDGET: 3;
  MAINT_BUDGET: 1;

  -- Earlier rules. Only the failure targets switch these on, in a copy.
  SELF_FILL_WAY_NOT_PENDING: false;
  LINE_REPLAY_WAITS_FOR_FILL: false;
  MAINT_IGNORES_MSHR: false;
  NO_RECHECK_IN_D: false;
  WB_FREED_IN_B_CYCLE: false;
  SET_OP_SKIPS_PENDING: false;
  DONE_WITHOUT_B: false;
  MAINT_WB_NOT_RECHECKED: false;

  -- Set ops, clean-invalidate and the done check, switched on by the maintenance target in a copy
  MAINT_FULL: false;

type
  requester_t: 0..REQUESTERS-1;
  slot_t: 0..SLOTS-1;
  op_t: 0..REQUESTERS*SLOTS;
  source_index_t: 0..REQUESTERS;
  line_t: scalarset(LINES);
  way_t: 0..WAYS-1;
  mshr_t: 0..MSHRS-1;
  wb_t: 0..WB_ENTRIES-1;
  group_t: 0..GROUPS-1;
  queue_index_t: 0..QUEUE_DEPTH-1;
  queue_count_t: 0..QUEUE_DEPTH;
  target_index_t: 0..MAX_TARGETS-1;
  target_count_t: 0..MAX_TARGETS;
  count_t: 0..8;
  budget_t: 0..REQUEST_BUDGET;
  maint_budget_t: 0..MAINT_BUDGET;
  line_data_t: array [group_t] of boolean;

  kind_t: enum { READ, WRITE_PARTIAL, WRITE_FULL, CLEAN, INVALIDATE, CLEAN_INVALIDATE };
  op_state_t: enum { IDLE, INPUT, QUEUED, PIPE, COMMITTED, TARGET };
  wait_t: enum { WAIT_LINE, WAIT_EVENT };
  engine_t: enum { ENGINE_IDLE, ENGINE_RUN, ENGINE_DRAIN, ENGINE_DONE };
  source_t: enum { SRC_MEM, SRC_WBUF, SRC_SELF, SRC_FULL };
  mshr_state_t: enum { MSHR_FREE, MSHR_FETCH, MSHR_READY, MSHR_FILLING };
  wb_state_t: enum { WB_FREE, WB_HELD, WB_ISSUED, WB_B_CYCLE, WB_GRACE, WB_DONE };
  stage_t: enum { ST_A, ST_T, ST_C, ST_D, ST_M };
  outcome_t: enum { OUT_REPLAY_LINE, OUT_REPLAY_EVENT, OUT_TARGET, OUT_MERGE,
                    OUT_HIT, OUT_SELF_FILL, OUT_MISS, OUT_MAINT, OUT_FILL };

  op_rec_t: record
    state: op_state_t;
    kind: kind_t;
    walk: boolean;
    line: line_t;
    age: slot_t;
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
    beats: 0..GROUPS;
    fill_issued: boolean;
    written: boolean;
    target_count: target_count_t;
    targets: array [target_index_t] of op_t;
    entry: wb_t;
  end;

  wb_rec_t: record
    state: wb_state_t;
    line: line_t;
    data: line_data_t;
    data_valid: boolean;
    age: wb_t;
    copies: count_t;
  end;

  queue_rec_t: record
    op: op_t;
    reason: wait_t;
    woken: boolean;
    in_flight: boolean;
  end;

  pipe_rec_t: record
    busy: boolean;
    is_fill: boolean;
    op: op_t;
    mshr: mshr_t;
    from_queue: boolean;
    line: line_t;
    mshr_hit: boolean;
    line_wait: boolean;
    wb_hit: boolean;
    entry: wb_t;
    walk: boolean;
    outcome: outcome_t;
    way: way_t;
    evict: boolean;
    dropped: array [way_t] of boolean;
    dropped_line: array [way_t] of line_t;
    resend: boolean;
  end;

  -- what the op in D did, for the recheck of the op behind it
  recheck_rec_t: record
    valid: boolean;
    line: line_t;
    allocated: boolean;
    freed: boolean;
    replayed: boolean;
    mshr: mshr_t;
    evicted: boolean;
    evicted_line: line_t;
    entry: wb_t;
  end;

var
  ops: array [op_t] of op_rec_t;
  ways: array [way_t] of way_rec_t;
  mshrs: array [mshr_t] of mshr_rec_t;
  entries: array [wb_t] of wb_rec_t;
  queue: array [queue_index_t] of queue_rec_t;
  queue_count: queue_count_t;
  memory: array [line_t] of line_data_t;
  pipe: array [stage_t] of pipe_rec_t;
  last_d: recheck_rec_t;
  requests_left: budget_t;
  maint_left: maint_budget_t;
  engine: engine_t;
  engine_kind: kind_t;
  engine_walk: boolean;
  engine_line: line_t;
  wait_b: array [wb_t] of boolean;
  owed: array [line_t] of boolean;

-- Helpers

function maint_op(): op_t;
begin
  return REQUESTERS * SLOTS;
end;

function requester_of(i: op_t): requester_t;
begin
  return i / SLOTS;
end;

-- only requester 0 keeps two requests in flight
function slots_of(r: requester_t): op_t;
begin
  return r = 0 ? SLOTS : 1;
end;

function in_mask(r: requester_t; w: way_t): boolean;
begin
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

function is_maint(k: kind_t): boolean;
begin
  return k = CLEAN | k = INVALIDATE | k = CLEAN_INVALIDATE;
end;

function writes_back(k: kind_t): boolean;
begin
  return k = CLEAN | k = CLEAN_INVALIDATE;
end;

-- a set op of a whole-cache walk: every valid way is in scope
function to_act(k: kind_t; w: way_t): boolean;
begin
  return ways[w].valid & (k != CLEAN | ways[w].dirty)
         & !(SET_OP_SKIPS_PENDING & ways[w].pending);
end;

function in_scope(l: line_t): boolean;
begin
  return engine_walk | engine_line = l;
end;

function live_mshr(l: line_t): boolean;
begin
  return exists m: mshr_t do
    (mshrs[m].state = MSHR_FETCH | mshrs[m].state = MSHR_READY) & mshrs[m].line = l
  endexists;
end;

function mshr_for(l: line_t): mshr_t;
begin
  for m: mshr_t do
    if (mshrs[m].state = MSHR_FETCH | mshrs[m].state = MSHR_READY) & mshrs[m].line = l then
      return m;
    endif;
  endfor;
  return 0;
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

function free_mshrs(): count_t;
var count: count_t;
begin
  count := 0;
  for m: mshr_t do
    if mshrs[m].state = MSHR_FREE then count := count + 1; endif;
  endfor;
  return count;
end;

function free_entries(): count_t;
var count: count_t;
begin
  count := 0;
  for e: wb_t do
    if entries[e].state = WB_FREE then count := count + 1; endif;
  endfor;
  return count;
end;

function matchable(e: wb_t; l: line_t): boolean;
begin
  return (entries[e].state = WB_HELD | entries[e].state = WB_ISSUED | entries[e].state = WB_B_CYCLE)
         & entries[e].line = l;
end;

function entry_matches(l: line_t): boolean;
begin
  return exists e: wb_t do matchable(e, l) endexists;
end;

function newest_entry(l: line_t): wb_t;
var best: wb_t;
    found: boolean;
begin
  best := 0;
  found := false;
  for e: wb_t do
    if matchable(e, l) then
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
    return entries[newest_entry(l)].data_valid & forall g: group_t do entries[newest_entry(l)].data[g] endforall;
  endif;
  return forall g: group_t do memory[l][g] endforall;
end;

function way_latest(w: way_t): boolean;
begin
  return forall g: group_t do ways[w].data[g] endforall;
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

function stage_line_is(s: stage_t; l: line_t): boolean;
begin
  return pipe[s].busy & !pipe[s].walk & pipe[s].line = l;
end;

function line_between_a_and_d(l: line_t): boolean;
begin
  return stage_line_is(ST_A, l) | stage_line_is(ST_T, l) | stage_line_is(ST_C, l) | stage_line_is(ST_D, l);
end;

function queued_line(p: queue_index_t; l: line_t): boolean;
begin
  return p < queue_count & !ops[queue[p].op].walk & ops[queue[p].op].line = l;
end;

function queued_ahead(q: queue_index_t; l: line_t): boolean;
begin
  return exists p: queue_index_t do p < q & queued_line(p, l) endexists;
end;

function queue_ready(q: queue_index_t): boolean;
var l: line_t;
begin
  if q >= queue_count then
    return false;
  endif;
  if queue[q].in_flight then
    return false;
  endif;
  if ops[queue[q].op].walk then
    return queue[q].woken;
  endif;
  l := ops[queue[q].op].line;
  if queued_ahead(q, l) then
    return false;
  endif;
  if queue[q].reason = WAIT_LINE & !LINE_REPLAY_WAITS_FOR_FILL then
    return !line_between_a_and_d(l);
  endif;
  return queue[q].woken;
end;

function first_ready_queue(): queue_count_t;
begin
  for q: queue_index_t do
    if queue_ready(q) then
      return q;
    endif;
  endfor;
  return QUEUE_DEPTH;
end;

function fill_waiting(): boolean;
begin
  return exists m: mshr_t do mshrs[m].state = MSHR_READY & !mshrs[m].fill_issued endexists;
end;

-- non-fill ops between A and D, each holding a reservation
function reserved(new_only: boolean): count_t;
var count: count_t;
begin
  count := 0;
  for s: stage_t do
    if s != ST_M & pipe[s].busy & !pipe[s].is_fill & (!new_only | !pipe[s].from_queue) then
      count := count + 1;
    endif;
  endfor;
  return count;
end;

function admitted(from_queue: boolean): boolean;
begin
  return free_mshrs() > reserved(false) & free_entries() > reserved(false)
         & (from_queue | queue_count + reserved(true) < QUEUE_DEPTH);
end;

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

function front_op(source: source_index_t): op_t;
begin
  if source = REQUESTERS then
    return maint_op();
  endif;
  for s: slot_t do
    if input_front(source, s) then
      return source * SLOTS + s;
    endif;
  endfor;
  return 0;
end;

function new_op_waiting(source: source_index_t): boolean;
begin
  if source = REQUESTERS then
    return ops[maint_op()].state = INPUT;
  endif;
  return exists s: slot_t do input_front(source, s) endexists;
end;

-- Decision in D from C's matches and the recheck against the op one ahead
function mshr_live_in_d(): boolean;
var l: line_t;
begin
  l := pipe[ST_D].line;
  if NO_RECHECK_IN_D | !last_d.valid | isundefined(last_d.line) | last_d.line != l then
    return pipe[ST_D].mshr_hit;
  endif;
  if last_d.allocated then
    return true;
  endif;
  if last_d.freed then
    return false;
  endif;
  return pipe[ST_D].mshr_hit;
end;

function mshr_in_d(): mshr_t;
begin
  if !NO_RECHECK_IN_D & last_d.valid & !isundefined(last_d.line) & last_d.line = pipe[ST_D].line
     & last_d.allocated then
    return last_d.mshr;
  endif;
  return pipe[ST_D].mshr;
end;

function line_wait_in_d(): boolean;
begin
  if !NO_RECHECK_IN_D & last_d.valid & !isundefined(last_d.line) & last_d.line = pipe[ST_D].line
     & last_d.replayed then
    return true;
  endif;
  return pipe[ST_D].line_wait;
end;

function wb_hit_in_d(): boolean;
begin
  if !NO_RECHECK_IN_D & last_d.valid & last_d.evicted & last_d.evicted_line = pipe[ST_D].line then
    return true;
  endif;
  return pipe[ST_D].wb_hit;
end;

function wb_in_d(): wb_t;
begin
  if !NO_RECHECK_IN_D & last_d.valid & last_d.evicted & last_d.evicted_line = pipe[ST_D].line then
    return last_d.entry;
  endif;
  return pipe[ST_D].entry;
end;

function d_outcome(): outcome_t;
var i: op_t;
    k: kind_t;
    l: line_t;
begin
  if pipe[ST_D].is_fill then
    return OUT_FILL;
  endif;
  i := pipe[ST_D].op;
  k := ops[i].kind;

  -- a set op waits on any pending way, whose line is not known until its fill
  if pipe[ST_D].walk then
    if !SET_OP_SKIPS_PENDING & exists w: way_t do ways[w].pending endexists then
      return OUT_REPLAY_EVENT;
    endif;
    return OUT_MAINT;
  endif;
  l := pipe[ST_D].line;

  if line_wait_in_d() then
    return OUT_REPLAY_LINE;
  endif;

  if mshr_live_in_d() & !(is_maint(k) & MAINT_IGNORES_MSHR) then
    if is_maint(k) then
      return OUT_REPLAY_EVENT;
    elsif k = READ then
      assert mshrs[mshr_in_d()].state = MSHR_FETCH | mshrs[mshr_in_d()].state = MSHR_READY
        "op in D matched a retired MSHR";
      if mshrs[mshr_in_d()].target_count < MAX_TARGETS then
        return OUT_TARGET;
      endif;
      return OUT_REPLAY_EVENT;
    endif;
    return OUT_MERGE;
  endif;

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

function victim_ok(victim: way_t): boolean;
begin
  if pipe[ST_D].busy then
    if d_outcome() = OUT_MISS then
      return candidate(requester_of(pipe[ST_D].op), victim);
    endif;
  endif;
  return victim = 0;
end;

-- Data is tracked as one flag per byte group that is set while the copy holds
-- the latest committed value, so a write clears the flag in every other copy.
-- Writes take effect in M, where every op passes in commit order.
procedure supersede(l: line_t; g: group_t);
begin
  memory[l][g] := false;
  owed[l] := false;
  for e: wb_t do
    if entries[e].state != WB_FREE & entries[e].line = l & entries[e].data_valid then
      entries[e].data[g] := false;
    endif;
  endfor;
  for w: way_t do
    if !isundefined(ways[w].line) & ways[w].line = l & !isundefined(ways[w].data[g]) then
      ways[w].data[g] := false;
    endif;
  endfor;
  for m: mshr_t do
    if mshrs[m].state != MSHR_FREE & mshrs[m].line = l & !isundefined(mshrs[m].data[g]) then
      mshrs[m].data[g] := false;
    endif;
  endfor;
end;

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
      -- memory already holds an entry that is in its B cycle
      if entries[e].state = WB_B_CYCLE then
        memory[l][g] := true;
      endif;
    else
      memory[l][g] := true;
    endif;
  endfor;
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
  undefine ops[i].walk;
  undefine ops[i].line;
  undefine ops[i].age;
end;

procedure check_read(data: line_data_t);
begin
  assert forall g: group_t do data[g] endforall "read returned a value other than the latest committed write";
end;

procedure check_order(i: op_t);
var r: requester_t;
begin
  if i != maint_op() then
    r := requester_of(i);
    for t: slot_t do
      if ops[r * SLOTS + t].state != IDLE & r * SLOTS + t != i then
        assert !(ops[r * SLOTS + t].line = ops[i].line & ops[r * SLOTS + t].age < ops[i].age
                 & (ops[r * SLOTS + t].state = INPUT | ops[r * SLOTS + t].state = QUEUED
                    | ops[r * SLOTS + t].state = PIPE))
          "requests of one requester to one line committed out of order";
      endif;
    endfor;
  endif;
end;

function queue_slot_of(i: op_t): queue_index_t;
begin
  for q: queue_index_t do
    if q < queue_count & queue[q].op = i then
      return q;
    endif;
  endfor;
  error "queued op missing from the replay queue";
  return 0;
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
  queue[queue_count].in_flight := false;
  queue_count := queue_count + 1;
end;

procedure free_entry(e: wb_t);
begin
  for f: wb_t do
    if entries[f].state != WB_FREE & entries[f].age > entries[e].age then
      entries[f].age := entries[f].age - 1;
    endif;
  endfor;
  entries[e].state := WB_FREE;
  wait_b[e] := false;
  undefine entries[e].line;
  undefine entries[e].data;
  undefine entries[e].data_valid;
  undefine entries[e].age;
  undefine entries[e].copies;
end;

function alloc_entry(l: line_t): wb_t;
var busy: count_t;
begin
  busy := WB_ENTRIES - free_entries();
  for e: wb_t do
    if entries[e].state = WB_FREE then
      entries[e].age := busy;
      entries[e].state := WB_HELD;
      entries[e].line := l;
      entries[e].data_valid := false;
      entries[e].copies := 0;
      return e;
    endif;
  endfor;
  error "write-back entry allocated without a free entry";
  return 0;
end;

function alloc_mshr(l: line_t; w: way_t; source: source_t): mshr_t;
begin
  for m: mshr_t do
    if mshrs[m].state = MSHR_FREE then
      mshrs[m].state := MSHR_FETCH;
      mshrs[m].line := l;
      mshrs[m].way := w;
      mshrs[m].source := source;
      undefine mshrs[m].data;
      for g: group_t do mshrs[m].merged[g] := false; endfor;
      mshrs[m].beats := 0;
      mshrs[m].fill_issued := false;
      mshrs[m].written := false;
      mshrs[m].target_count := 0;
      undefine mshrs[m].targets;
      undefine mshrs[m].entry;
      return m;
    endif;
  endfor;
  error "MSHR allocated without a free MSHR";
  return 0;
end;

procedure clear_mshr(m: mshr_t);
begin
  mshrs[m].state := MSHR_FREE;
  undefine mshrs[m].line;
  undefine mshrs[m].way;
  undefine mshrs[m].source;
  undefine mshrs[m].data;
  undefine mshrs[m].merged;
  undefine mshrs[m].beats;
  undefine mshrs[m].fill_issued;
  undefine mshrs[m].written;
  undefine mshrs[m].target_count;
  undefine mshrs[m].targets;
  undefine mshrs[m].entry;
end;

procedure clear_stage(s: stage_t);
begin
  undefine pipe[s];
  pipe[s].busy := false;
end;

-- an op drops a way in D, and M makes memory or the newest entry the latest copy
procedure drop_way(w: way_t);
begin
  pipe[ST_D].dropped[w] := true;
  pipe[ST_D].dropped_line[w] := ways[w].line;
  ways[w].valid := false;
  ways[w].dirty := false;
  if !ways[w].pending then
    undefine ways[w].line;
  endif;
end;

procedure write_back_way(w: way_t);
var e: wb_t;
begin
  e := alloc_entry(ways[w].line);
  pipe[ST_D].evict := true;
  pipe[ST_D].entry := e;
  pipe[ST_D].way := w;
  ways[w].dirty := false;
  if !MAINT_WB_NOT_RECHECKED then
    last_d.evicted := true;
    last_d.evicted_line := ways[w].line;
    last_d.entry := e;
  endif;
end;

-- Stage M: data RAM, fill buffer merges and responses

procedure stage_m();
var i: op_t;
    m: mshr_t;
    w: way_t;
    l: line_t;
    k: kind_t;
begin
  if !pipe[ST_M].busy then
    return;
  endif;
  if !pipe[ST_M].walk then
    l := pipe[ST_M].line;
  endif;
  if !isundefined(pipe[ST_M].op) then
    i := pipe[ST_M].op;
    k := ops[i].kind;
  endif;
  if !isundefined(pipe[ST_M].mshr) then m := pipe[ST_M].mshr; endif;
  if !isundefined(pipe[ST_M].way) then w := pipe[ST_M].way; endif;

  -- copy victim data into its write-back entry
  if pipe[ST_M].evict then
    entries[pipe[ST_M].entry].data := ways[w].data;
    entries[pipe[ST_M].entry].data_valid := true;
  endif;

  switch pipe[ST_M].outcome
  case OUT_HIT:
    if k = READ then
      check_read(ways[w].data);
    else
      for g: group_t do
        if writes_group(k, g) then
          supersede(l, g);
          ways[w].data[g] := true;
        endif;
      endfor;
    endif;
    free_op(i);

  case OUT_MERGE, OUT_MISS, OUT_SELF_FILL:
    if pipe[ST_M].outcome = OUT_MISS then
      undefine ways[w].data;
    endif;
    if pipe[ST_M].outcome = OUT_SELF_FILL then
      for g: group_t do
        if !mshrs[m].merged[g] & !writes_group(k, g) then
          mshrs[m].data[g] := ways[w].data[g];
        endif;
      endfor;
    endif;
    if k != READ then
      for g: group_t do
        if writes_group(k, g) then
          supersede(l, g);
          mshrs[m].data[g] := true;
          mshrs[m].merged[g] := true;
        endif;
      endfor;
      free_op(i);
    endif;
    if pipe[ST_M].outcome = OUT_SELF_FILL | k = WRITE_FULL & pipe[ST_M].outcome = OUT_MISS then
      mshrs[m].state := MSHR_READY;
    endif;

  case OUT_MAINT:
    for v: way_t do
      if pipe[ST_M].dropped[v] then
        reload_latest(pipe[ST_M].dropped_line[v]);
        if !ways[v].pending then
          undefine ways[v].data;
        endif;
      endif;
    endfor;

    -- note each line in scope whose latest value has not reached memory
    if MAINT_FULL & writes_back(k) then
      for x: line_t do
        if in_scope(x) & !(forall g: group_t do memory[x][g] endforall)
           & !(has_way(x) & ways[way_for(x)].dirty) then
          owed[x] := true;
        endif;
      endfor;
    endif;
    free_op(i);

    -- the engine sends the set again while ways to act on are left
    if pipe[ST_M].resend then
      ops[i].state := INPUT;
      ops[i].kind := engine_kind;
      ops[i].walk := true;
    endif;

  case OUT_FILL:
    for g: group_t do
      if mshrs[m].source != SRC_SELF | mshrs[m].merged[g] then
        ways[w].data[g] := mshrs[m].data[g];
      endif;
    endfor;
    for t: target_index_t do
      if t < mshrs[m].target_count then
        check_read(mshrs[m].data);
        free_op(mshrs[m].targets[t]);
      endif;
    endfor;
    clear_mshr(m);
  endswitch;
end;

-- Stage D: the commit point

procedure stage_d(victim: way_t);
var i: op_t;
    l: line_t;
    m: mshr_t;
    w: way_t;
    e: wb_t;
    result: outcome_t;
    matched: mshr_t;
    wb_hit: boolean;
    wb_entry: wb_t;
    k: kind_t;
    lead: way_t;
    lead_found: boolean;
begin
  if !pipe[ST_D].busy then
    undefine last_d;
    last_d.valid := false;
    return;
  endif;

  result := d_outcome();
  if result = OUT_TARGET | result = OUT_MERGE then
    matched := mshr_in_d();
  endif;
  wb_hit := !pipe[ST_D].is_fill & !pipe[ST_D].walk & wb_hit_in_d();
  if wb_hit then
    wb_entry := wb_in_d();
  endif;
  undefine last_d;
  if !pipe[ST_D].is_fill then i := pipe[ST_D].op; endif;
  pipe[ST_D].outcome := result;
  pipe[ST_D].evict := false;
  pipe[ST_D].resend := false;
  for v: way_t do pipe[ST_D].dropped[v] := false; endfor;
  last_d.valid := true;
  if !pipe[ST_D].walk then
    l := pipe[ST_D].line;
    last_d.line := l;
  endif;
  last_d.allocated := false;
  last_d.freed := false;
  last_d.replayed := false;
  last_d.evicted := false;

  switch result
  case OUT_FILL:
    m := pipe[ST_D].mshr;
    w := mshrs[m].way;
    if mshrs[m].source = SRC_SELF then
      assert (ways[w].pending | SELF_FILL_WAY_NOT_PENDING) & !isundefined(ways[w].line) & ways[w].line = l
        "self-fill way taken by another line";
    else
      assert ways[w].pending & !ways[w].valid "fill op into a way that is not reserved";
    endif;
    ways[w].valid := true;
    ways[w].line := l;
    ways[w].pending := false;
    ways[w].dirty := mshrs[m].written;
    mshrs[m].state := MSHR_FILLING;
    pipe[ST_D].way := w;
    last_d.freed := true;
    last_d.mshr := m;

    -- wake event waiters
    for q: queue_index_t do
      if q < queue_count & (queue[q].reason = WAIT_EVENT | LINE_REPLAY_WAITS_FOR_FILL) then
        queue[q].woken := true;
      endif;
    endfor;

  case OUT_REPLAY_LINE, OUT_REPLAY_EVENT:
    last_d.replayed := true;
    if pipe[ST_D].from_queue then
      queue[queue_slot_of(i)].reason := result = OUT_REPLAY_LINE ? WAIT_LINE : WAIT_EVENT;
      queue[queue_slot_of(i)].woken := false;
      queue[queue_slot_of(i)].in_flight := false;
    else
      append_queue(i, result = OUT_REPLAY_LINE ? WAIT_LINE : WAIT_EVENT);
    endif;
    ops[i].state := QUEUED;

  else
    check_order(i);
    if pipe[ST_D].from_queue then
      remove_queue(queue_slot_of(i));
    endif;
    ops[i].state := COMMITTED;

    switch result
    case OUT_TARGET:
      m := matched;
      assert mshrs[m].state = MSHR_FETCH | mshrs[m].state = MSHR_READY "target added to a retired MSHR";
      mshrs[m].targets[mshrs[m].target_count] := i;
      mshrs[m].target_count := mshrs[m].target_count + 1;
      ops[i].state := TARGET;
      pipe[ST_D].mshr := m;

    case OUT_MERGE:
      m := matched;
      assert mshrs[m].state = MSHR_FETCH | mshrs[m].state = MSHR_READY "write merged into a retired MSHR";
      mshrs[m].written := true;
      pipe[ST_D].mshr := m;

    case OUT_HIT:
      w := way_for(l);
      pipe[ST_D].way := w;
      if ops[i].kind != READ then
        ways[w].dirty := true;
      endif;

    case OUT_SELF_FILL:
      w := way_for(l);
      m := alloc_mshr(l, w, SRC_SELF);
      mshrs[m].written := true;
      if !SELF_FILL_WAY_NOT_PENDING then
        ways[w].pending := true;
      endif;
      pipe[ST_D].way := w;
      pipe[ST_D].mshr := m;
      last_d.allocated := true;
      last_d.mshr := m;

    case OUT_MISS:
      assert candidate(requester_of(i), victim) "victim outside the candidates";
      if ways[victim].valid & ways[victim].dirty then
        e := alloc_entry(ways[victim].line);
        pipe[ST_D].evict := true;
        pipe[ST_D].entry := e;
        last_d.evicted := true;
        last_d.evicted_line := ways[victim].line;
        last_d.entry := e;
      elsif !ways[victim].valid then
        undefine ways[victim].data;
      endif;
      ways[victim].valid := false;
      ways[victim].dirty := false;
      ways[victim].pending := true;
      undefine ways[victim].line;

      if ops[i].kind = WRITE_FULL then
        m := alloc_mshr(l, victim, SRC_FULL);
      elsif wb_hit then
        m := alloc_mshr(l, victim, SRC_WBUF);
        e := wb_entry;
        mshrs[m].entry := e;
        assert entries[e].state != WB_FREE "copy ordered from a free write-back entry";
        entries[e].copies := entries[e].copies + 1;
      else
        m := alloc_mshr(l, victim, SRC_MEM);
      endif;
      if ops[i].kind = READ then
        mshrs[m].targets[0] := i;
        mshrs[m].target_count := 1;
        ops[i].state := TARGET;
      else
        mshrs[m].written := true;
      endif;
      pipe[ST_D].way := victim;
      pipe[ST_D].mshr := m;
      last_d.allocated := true;
      last_d.mshr := m;

    case OUT_MAINT:
      k := ops[i].kind;
      if pipe[ST_D].walk then
        -- act on the lowest way, or on the whole group, which is every way to act on without partitions
        lead_found := false;
        for v: way_t do
          if !lead_found & to_act(k, v) then
            lead := v;
            lead_found := true;
          endif;
        endfor;
        if lead_found & k = CLEAN then
          write_back_way(lead);
        elsif lead_found then
          for v: way_t do
            if to_act(k, v) then
              if k = CLEAN_INVALIDATE & ways[v].dirty & !pipe[ST_D].evict then
                write_back_way(v);
                drop_way(v);
              elsif k = INVALIDATE | !ways[v].dirty then
                drop_way(v);
              endif;
            endif;
          endfor;
        endif;
        pipe[ST_D].resend := exists v: way_t do to_act(k, v) endexists;
      elsif has_way(l) then
        w := way_for(l);
        if ways[w].dirty & writes_back(k) then
          write_back_way(w);
        endif;
        if k != CLEAN then
          drop_way(w);
        endif;
      endif;

      -- done waits for the B of every entry busy in the cycle after the last commit
      if !pipe[ST_D].resend & !MAINT_FULL then
        engine := ENGINE_DONE;
        undefine engine_kind;
        undefine engine_walk;
        undefine engine_line;
      elsif !pipe[ST_D].resend then
        engine := ENGINE_DRAIN;
        for f: wb_t do
          wait_b[f] := !DONE_WITHOUT_B & (entries[f].state = WB_HELD | entries[f].state = WB_ISSUED);
        endfor;
      endif;
    endswitch;
  endswitch;
end;

-- Stage C: matches as of the start of the cycle

procedure stage_c();
var l: line_t;
    q: queue_index_t;
begin
  if !pipe[ST_C].busy then
    return;
  endif;
  if pipe[ST_C].is_fill then
    return;
  endif;
  if pipe[ST_C].walk then
    pipe[ST_C].mshr_hit := false;
    pipe[ST_C].wb_hit := false;
    pipe[ST_C].line_wait := false;
    return;
  endif;
  l := pipe[ST_C].line;
  pipe[ST_C].mshr_hit := live_mshr(l);
  if pipe[ST_C].mshr_hit then
    pipe[ST_C].mshr := mshr_for(l);
  endif;
  pipe[ST_C].wb_hit := entry_matches(l);
  if pipe[ST_C].wb_hit then
    pipe[ST_C].entry := newest_entry(l);
  endif;
  if pipe[ST_C].from_queue then
    q := queue_slot_of(pipe[ST_C].op);
    pipe[ST_C].line_wait := queued_ahead(q, l);
  else
    pipe[ST_C].line_wait := exists p: queue_index_t do queued_line(p, l) endexists;
  endif;
end;

-- Environment: requests, memory and write-back buffer

ruleset r: requester_t; k: kind_t; l: line_t do
  rule "issue request"
    requests_left > 0 & !is_maint(k)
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
    ops[i].walk := false;
    ops[i].line := l;
    ops[i].age := count;
    requests_left := requests_left - 1;
  end;
endruleset;

ruleset k: kind_t; l: line_t; walk: boolean do
  rule "issue maintenance op"
    maint_left > 0 & is_maint(k) & engine = ENGINE_IDLE & ops[maint_op()].state = IDLE
    & (MAINT_FULL | !walk & k != CLEAN_INVALIDATE)
  ==>
  begin
    ops[maint_op()].state := INPUT;
    ops[maint_op()].kind := k;
    ops[maint_op()].walk := walk;
    engine := ENGINE_RUN;
    engine_kind := k;
    engine_walk := walk;
    if !walk then
      ops[maint_op()].line := l;
      engine_line := l;
    endif;
    maint_left := maint_left - 1;
  end;
endruleset;

rule "maintenance done"
  engine = ENGINE_DRAIN & ops[maint_op()].state = IDLE & forall e: wb_t do !wait_b[e] endforall
==>
begin
  if writes_back(engine_kind) then
    for l: line_t do
      assert !owed[l] | forall g: group_t do memory[l][g] endforall
        "maintenance done before its write-backs reached memory";
    endfor;
  endif;
  engine := ENGINE_DONE;
  undefine engine_kind;
  undefine engine_walk;
  undefine engine_line;
  for l: line_t do owed[l] := false; endfor;
end;

ruleset m: mshr_t do
  rule "memory read beat"
    mshrs[m].state = MSHR_FETCH & mshrs[m].source = SRC_MEM
  ==>
  var g: group_t;
  begin
    -- beats arrive in address order, one byte group each
    g := mshrs[m].beats;
    if !mshrs[m].merged[g] then
      mshrs[m].data[g] := memory[mshrs[m].line][g];
    endif;
    mshrs[m].beats := mshrs[m].beats + 1;
    if mshrs[m].beats = GROUPS then
      mshrs[m].state := MSHR_READY;
      mshrs[m].fill_issued := false;
    endif;
  end;

  rule "write-back buffer copy"
    mshrs[m].state = MSHR_FETCH & mshrs[m].source = SRC_WBUF
    & entries[mshrs[m].entry].state != WB_FREE & entries[mshrs[m].entry].data_valid
  ==>
  var e: wb_t;
  begin
    e := mshrs[m].entry;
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

ruleset e: wb_t do
  rule "write-back issue"
    entries[e].state = WB_HELD & entries[e].data_valid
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
    entries[e].state := WB_B_CYCLE;
    wait_b[e] := false;
  end;
endruleset;

-- Clock: every stage advances once

ruleset source: source_index_t; victim: way_t do
  rule "clock"
    victim_ok(victim)
    & (new_op_waiting(source) | source = 0 & !exists s: source_index_t do new_op_waiting(s) endexists)
  ==>
  var take_fill: boolean;
      take_replay: boolean;
      take_new: boolean;
      fill_mshr: mshr_t;
      q: queue_count_t;
      i: op_t;
      replayed: op_t;
  begin
    -- arbitrate on the state at the start of the cycle
    take_fill := false;
    take_replay := false;
    take_new := false;
    q := first_ready_queue();
    if fill_waiting() then
      take_fill := true;
      for m: mshr_t do
        if mshrs[m].state = MSHR_READY & !mshrs[m].fill_issued then fill_mshr := m; endif;
      endfor;
    elsif q < QUEUE_DEPTH & admitted(true) then
      take_replay := true;
      replayed := queue[q].op;
    elsif new_op_waiting(source) & admitted(false) then
      take_new := true;
      i := front_op(source);
    endif;

    stage_c();
    stage_m();
    stage_d(victim);

    -- An entry stays one cycle past its B cycle, because a miss whose C ran in
    -- the B cycle orders its copy in D.
    for e: wb_t do
      if entries[e].state = WB_GRACE then
        if entries[e].copies = 0 then
          free_entry(e);
        else
          entries[e].state := WB_DONE;
        endif;
      endif;
    endfor;
    for e: wb_t do
      if entries[e].state = WB_B_CYCLE then
        if WB_FREED_IN_B_CYCLE & entries[e].copies = 0 then
          free_entry(e);
        elsif WB_FREED_IN_B_CYCLE then
          entries[e].state := WB_DONE;
        else
          entries[e].state := WB_GRACE;
        endif;
      endif;
    endfor;

    -- advance every stage
    pipe[ST_M] := pipe[ST_D];
    pipe[ST_D] := pipe[ST_C];
    pipe[ST_C] := pipe[ST_T];
    pipe[ST_T] := pipe[ST_A];
    clear_stage(ST_A);
    if !pipe[ST_M].busy then
      clear_stage(ST_M);
    endif;

    if take_fill then
      pipe[ST_A].busy := true;
      pipe[ST_A].is_fill := true;
      pipe[ST_A].walk := false;
      pipe[ST_A].mshr := fill_mshr;
      pipe[ST_A].line := mshrs[fill_mshr].line;
      pipe[ST_A].from_queue := false;
      mshrs[fill_mshr].fill_issued := true;
    elsif take_replay then
      pipe[ST_A].busy := true;
      pipe[ST_A].is_fill := false;
      pipe[ST_A].op := replayed;
      pipe[ST_A].walk := ops[replayed].walk;
      if !ops[replayed].walk then
        pipe[ST_A].line := ops[replayed].line;
      endif;
      pipe[ST_A].from_queue := true;
      queue[queue_slot_of(replayed)].in_flight := true;
      ops[replayed].state := PIPE;
    elsif take_new then
      pipe[ST_A].busy := true;
      pipe[ST_A].is_fill := false;
      pipe[ST_A].op := i;
      pipe[ST_A].walk := ops[i].walk;
      if !ops[i].walk then
        pipe[ST_A].line := ops[i].line;
      endif;
      pipe[ST_A].from_queue := false;
      ops[i].state := PIPE;
    endif;
  end;
endruleset;

startstate "reset"
begin
  for i: op_t do
    ops[i].state := IDLE;
    undefine ops[i].kind;
    undefine ops[i].walk;
    undefine ops[i].line;
    undefine ops[i].age;
  endfor;
  for w: way_t do
    ways[w].valid := false;
    ways[w].dirty := false;
    ways[w].pending := false;
    undefine ways[w].line;
    undefine ways[w].data;
  endfor;
  for m: mshr_t do
    clear_mshr(m);
  endfor;
  for e: wb_t do
    entries[e].state := WB_FREE;
    wait_b[e] := false;
    undefine entries[e].line;
    undefine entries[e].data;
    undefine entries[e].data_valid;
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
  for s: stage_t do
    clear_stage(s);
  endfor;
  undefine last_d;
  last_d.valid := false;
  requests_left := REQUEST_BUDGET;
  maint_left := MAINT_BUDGET;
  engine := ENGINE_IDLE;
  undefine engine_kind;
  undefine engine_walk;
  undefine engine_line;
  for l: line_t do owed[l] := false; endfor;
end;

-- Ownership

invariant "one MSHR per line"
  forall m: mshr_t do forall n: mshr_t do
    m = n
    | !(mshrs[m].state = MSHR_FETCH | mshrs[m].state = MSHR_READY)
    | !(mshrs[n].state = MSHR_FETCH | mshrs[n].state = MSHR_READY)
    | mshrs[m].line != mshrs[n].line
  endforall endforall;

invariant "one MSHR per way"
  forall m: mshr_t do forall n: mshr_t do
    m = n | mshrs[m].state = MSHR_FREE | mshrs[n].state = MSHR_FREE | mshrs[m].way != mshrs[n].way
  endforall endforall;

invariant "one copy per set"
  forall v: way_t do forall w: way_t do
    v = w | !ways[v].valid | !ways[w].valid | ways[v].line != ways[w].line
  endforall endforall;

-- Data, checked while no op is past A: a line with no live MSHR holds its
-- latest value in the cache, or in memory and the write-back buffer.
invariant "no dirty data lost"
  (exists s: stage_t do s != ST_A & pipe[s].busy endexists)
  | forall l: line_t do
      live_mshr(l)
      | (has_way(l) & way_latest(way_for(l)) & (ways[way_for(l)].dirty | memory_side_latest(l)))
      | (!has_way(l) & memory_side_latest(l))
    endforall;

-- Progress: once the budget is spent, every op is answered and the slice drains.
liveness "every request answered"
  requests_left = 0 & maint_left = 0 & engine = ENGINE_DONE
  & forall i: op_t do ops[i].state = IDLE endforall
  & forall m: mshr_t do mshrs[m].state = MSHR_FREE endforall
  & forall e: wb_t do entries[e].state = WB_FREE endforall
  & forall s: stage_t do !pipe[s].busy endforall;
