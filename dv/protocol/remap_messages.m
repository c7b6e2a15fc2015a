const
  FRAMES: 2;
  QUEUES: 2;
  FLOWS: 2;
  HOLDS: 2;
  EPOCHS: 4;
  LOG_ROWS: 2;
  SELQ_DEPTH: 1;
  FLUSHED: 1;

  -- true refuses a commit that would take a pending hold more than half the epoch range back
  HOLD_AGE_LIMIT: true;

  -- true counts a frame for a fence when it starts or is returned, false when it is selected
  FENCE_AT_START: true;

  -- false starts a frame when it is selected
  SELECTED_FIFOS: true;

  -- true parks only frames of a flow hold that hit the flow table
  FLOW_HOLD_NEEDS_HIT: false;

  REMOVALS: true;

  -- true refuses a flow entry with HOLD_PENDING while a PCP entry of its port has a hold
  FLOW_WAITS_FOR_PCP_HOLD: true;

  -- true refuses a PCP entry with HOLD_PENDING while a flow entry of its port has a hold
  PCP_WAITS_FOR_FLOW_HOLD: true;

  -- false keeps both queues enabled, so that nothing is flushed
  QUEUE_DISABLE: false;

  -- true keeps an entry for flow 0, so that only flow 1 is added and removed
  FLOW0_ENTRY_KEPT: true;

  -- true keeps the PCP 0 entry on queue 0
  PCP0_KEPT: true;

type
  frame_t: scalarset(FRAMES);
  queue_t: 0..QUEUES-1;
  flow_t: 0..FLOWS-1;
  hold_idx_t: 0..HOLDS-1;
  age_t: 0..EPOCHS-1;
  count_t: 0..FRAMES;
  slot_t: 0..FRAMES-1;
  -- QUEUES is no entry or a drop
  dest_t: 0..QUEUES;
  stage_flow_t: 0..QUEUES + 1;
  stage_pcp_t: 0..QUEUES;
  mask_t: array[queue_t] of boolean;

  list_t: record
    n: count_t;
    at: array[slot_t] of frame_t;
  end;

  -- epoch and lookup are undefined after the outcome
  frame_rec_t: record
    live: boolean;
    flow: flow_t;
    old: boolean;
    looked: boolean;
    hit: boolean;
    dest: dest_t;
    marked: boolean;
    exempt: boolean;
    earlier: array[frame_t] of boolean;
    overtaken: boolean;
  end;

  -- frames of flow f carry PCP f
  table_t: record
    flow: array[flow_t] of dest_t;
    pcp: array[flow_t] of queue_t;
  end;

  hold_state_t: enum {H_FREE, H_ACTIVE, H_FENCED, H_RELEASING};

  -- hold epoch as its age in commits
  hold_t: record
    state: hold_state_t;
    pcp: boolean;
    key: flow_t;
    age: age_t;
    queue: queue_t;
    fence: mask_t;
    left: array[queue_t] of count_t;
  end;

var
  frames: array[frame_t] of frame_rec_t;
  ingress: list_t;
  queue: array[queue_t] of list_t;
  side: array[hold_idx_t] of list_t;
  selq: array[boolean] of list_t;

  -- banks of the current and the other epoch
  bank_now: table_t;
  bank_other: table_t;
  table_before: table_t;
  staged_flow: array[flow_t] of boolean;
  staged_pcp: array[flow_t] of boolean;

  busy: boolean;
  drained: boolean;
  applied: boolean;
  enable: array[queue_t] of boolean;

  hold: array[hold_idx_t] of hold_t;

  release_msg: array[hold_idx_t] of boolean;

function strict(q: queue_t): boolean;
begin
  return q = 0;
end;

-- serial order, on epochs counted back from the current one
function holds_young(): boolean;
begin
  return !HOLD_AGE_LIMIT | forall h: hold_idx_t do
    hold[h].state = H_FREE | isundefined(hold[h].age) | hold[h].age + 1 <= EPOCHS / 2
  end;
end;

function epoch_before(back_a: age_t; back_b: age_t): boolean;
var diff: age_t;
begin
  diff := (back_a + EPOCHS - back_b) % EPOCHS;
  return diff != 0 & diff < EPOCHS / 2;
end;

procedure push(var l: list_t; f: frame_t);
begin
  assert l.n < FRAMES "list overflow";
  l.at[l.n] := f;
  l.n := l.n + 1;
end;

procedure pop_head(var l: list_t);
begin
  assert l.n > 0 "pop of an empty list";
  for i: slot_t do
    if i + 1 < l.n then
      l.at[i] := l.at[i + 1];
    end;
  end;
  l.n := l.n - 1;
  undefine l.at[l.n];
end;

procedure clear_list(var l: list_t);
begin
  l.n := 0;
  undefine l.at;
end;

procedure free_frame(f: frame_t);
begin
  for g: frame_t do
    if frames[g].live then
      frames[g].earlier[f] := false;
    end;
  end;
  undefine frames[f];
  frames[f].live := false;
end;

function mask_of(d: dest_t): mask_t;
var m: mask_t;
begin
  for q: queue_t do
    m[q] := (d = q);
  end;
  return m;
end;

-- PCP fallback of a flow without an entry
function fallback(t: table_t): mask_t;
var m: mask_t;
begin
  for q: queue_t do
    m[q] := false;
    for c: flow_t do
      if t.pcp[c] = q then
        m[q] := true;
      end;
    end;
  end;
  return m;
end;

function reach(t: table_t; pcp: boolean; key: flow_t): mask_t;
begin
  if pcp then
    return mask_of(t.pcp[key]);
  elsif t.flow[key] != QUEUES then
    return mask_of(t.flow[key]);
  else
    return fallback(t);
  end;
end;

function ones(m: mask_t): 0..QUEUES;
var n: 0..QUEUES;
begin
  n := 0;
  for q: queue_t do
    if m[q] then
      n := n + 1;
    end;
  end;
  return n;
end;

-- one new queue and another old one
function needs_hold(pcp: boolean; key: flow_t): boolean;
var o: mask_t; n: mask_t;
begin
  o := reach(bank_now, pcp, key);
  n := reach(bank_other, pcp, key);
  return ones(n) = 1 & exists q: queue_t do o[q] & !n[q] end;
end;

function first_queue(m: mask_t): queue_t;
var r: queue_t;
begin
  r := 0;
  for q: queue_t do
    if m[QUEUES - 1 - q] then
      r := QUEUES - 1 - q;
    end;
  end;
  return r;
end;

function holds_needed(): 0..2 * FLOWS;
var n: 0..2 * FLOWS;
begin
  n := 0;
  for k: flow_t do
    if staged_pcp[k] & needs_hold(true, k) then
      n := n + 1;
    end;
    if staged_flow[k] & needs_hold(false, k) then
      n := n + 1;
    end;
  end;
  return n;
end;

function holds_free(): 0..HOLDS;
var n: 0..HOLDS;
begin
  n := 0;
  for h: hold_idx_t do
    if hold[h].state = H_FREE then
      n := n + 1;
    end;
  end;
  return n;
end;

function key_held(pcp: boolean; key: flow_t): boolean;
begin
  return exists h: hold_idx_t do
    hold[h].state != H_FREE & hold[h].pcp = pcp & hold[h].key = key
  end;
end;

function pcp_held(): boolean;
begin
  return exists h: hold_idx_t do hold[h].state != H_FREE & hold[h].pcp end;
end;

function flow_held(): boolean;
begin
  return exists h: hold_idx_t do hold[h].state != H_FREE & !hold[h].pcp end;
end;

function hold_pending(): boolean;
begin
  return exists k: flow_t do
    (staged_pcp[k] & (key_held(true, k) | (PCP_WAITS_FOR_FLOW_HOLD & flow_held())))
    | (staged_flow[k] & (key_held(false, k) | (FLOW_WAITS_FOR_PCP_HOLD & pcp_held())))
  end;
end;

function hold_matches(h: hold_idx_t; f: frame_t): boolean;
var key_hit: boolean;
begin
  if hold[h].state = H_FREE then
    return false;
  end;
  if epoch_before(frames[f].old ? 1 : 0, hold[h].age) then
    return false;
  end;
  if hold[h].pcp then
    return !frames[f].hit & hold[h].key = frames[f].flow;
  end;
  key_hit := hold[h].key = frames[f].flow;
  if FLOW_HOLD_NEEDS_HIT then
    return key_hit & frames[f].hit;
  end;
  return key_hit;
end;

function old_frames_in_flight(): boolean;
begin
  return exists i: slot_t do
    i < ingress.n & frames[ingress.at[i]].old
  end;
end;

function flush_quiet(): boolean;
begin
  return forall q: queue_t do
    enable[q] | queue[q].n = 0
  end;
end;

function selected(q: queue_t): count_t;
var n: count_t;
begin
  n := 0;
  for i: slot_t do
    if i < selq[strict(q)].n then
      if frames[selq[strict(q)].at[i]].dest = q then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

procedure passed_one(q: queue_t);
begin
  for h: hold_idx_t do
    if hold[h].state = H_FENCED then
      if hold[h].left[q] > 0 then
        hold[h].left[q] := hold[h].left[q] - 1;
      end;
    end;
  end;
end;

-- staged rows
-- a flow value of QUEUES removes the entry and QUEUES + 1 leaves it, a PCP value of QUEUES
-- leaves it.
function rows(v0: stage_flow_t; v1: stage_flow_t; c0: stage_pcp_t; c1: stage_pcp_t): 0..4;
var n: 0..4;
begin
  n := 0;
  if v0 != QUEUES + 1 then n := n + 1; end;
  if v1 != QUEUES + 1 then n := n + 1; end;
  if c0 != QUEUES then n := n + 1; end;
  if c1 != QUEUES then n := n + 1; end;
  return n;
end;

function changes(v0: stage_flow_t; v1: stage_flow_t; c0: stage_pcp_t; c1: stage_pcp_t): boolean;
begin
  if !REMOVALS & (v0 = QUEUES | v1 = QUEUES) then
    return false;
  end;
  return (v0 = QUEUES + 1 | v0 != bank_now.flow[0])
    & (v1 = QUEUES + 1 | v1 != bank_now.flow[1])
    & (c0 = QUEUES | c0 != bank_now.pcp[0])
    & (c1 = QUEUES | c1 != bank_now.pcp[1]);
end;

procedure send(f: frame_t);
begin
  assert !frames[f].overtaken "frame sent after a later frame of its flow";
  for g: frame_t do
    if frames[f].earlier[g] then
      frames[g].overtaken := true;
    end;
  end;
  free_frame(f);
end;

procedure finish_commit();
begin
  if drained & applied then
    busy := false;
    undefine drained;
    undefine applied;
  end;
end;

-- first beat

ruleset f: frame_t; fl: flow_t do
  rule "first beat"
    !frames[f].live
  ==>
  begin
    for g: frame_t do
      frames[f].earlier[g] := frames[g].live & frames[g].flow = fl & !frames[g].exempt;
    end;
    frames[f].live := true;
    frames[f].flow := fl;
    frames[f].old := false;
    frames[f].looked := false;
    frames[f].marked := false;
    frames[f].exempt := false;
    frames[f].overtaken := false;
    push(ingress, f);
  end;
end;

-- lookup in the bank of the frame's epoch

rule "lookup"
  exists i: slot_t do i < ingress.n & !frames[ingress.at[i]].looked end
==>
var i: slot_t; f: frame_t; t: table_t;
begin
  i := 0;
  while frames[ingress.at[i]].looked do
    i := i + 1;
  end;
  f := ingress.at[i];
  if frames[f].old then
    t := bank_other;
    assert t = table_before "lookup of the old epoch reads a bank that staging or replay wrote";
  else
    t := bank_now;
  end;
  frames[f].looked := true;
  frames[f].hit := t.flow[frames[f].flow] != QUEUES;
  if frames[f].hit then
    frames[f].dest := t.flow[frames[f].flow];
  else
    frames[f].dest := t.pcp[frames[f].flow];
  end;
  if !enable[frames[f].dest] then
    frames[f].dest := QUEUES;
  end;
end;

-- outcome at the last cell

rule "outcome"
  ingress.n > 0 & frames[ingress.at[0]].looked
==>
var f: frame_t; parked: boolean; flow_matched: boolean; takes: boolean;
begin
  f := ingress.at[0];
  pop_head(ingress);
  if frames[f].dest = QUEUES then
    free_frame(f);
  else
    -- a frame that matches a flow hold is not parked on a PCP hold, and one that missed the
    -- table is parked on the flow hold only when it goes to the hold's new queue
    flow_matched := exists h: hold_idx_t do hold_matches(h, f) & !hold[h].pcp end;
    parked := false;
    for h: hold_idx_t do
      takes := false;
      if hold_matches(h, f) then
        if hold[h].pcp then
          takes := !flow_matched;
        else
          takes := frames[f].hit | hold[h].queue = frames[f].dest;
        end;
      end;
      if !parked & takes then
        assert hold[h].queue = frames[f].dest "frame parked on a hold of another queue";
        push(side[h], f);
        parked := true;
      end;
    end;
    if !parked then
      push(queue[frames[f].dest], f);
    end;
    undefine frames[f].old;
    undefine frames[f].looked;
    undefine frames[f].hit;
  end;
end;

-- staging and commit
-- staging writes only the other bank, which nothing reads before the commit, so the rows
-- staged before a commit and the queue enable written before it are taken in one step.

ruleset v0: stage_flow_t; v1: stage_flow_t; c0: stage_pcp_t; c1: stage_pcp_t; en: boolean do
  rule "stage and commit"
    !busy & rows(v0, v1, c0, c1) <= LOG_ROWS & changes(v0, v1, c0, c1) & holds_young()
    & (QUEUE_DISABLE | en) & (!FLOW0_ENTRY_KEPT | v0 != QUEUES) & (!PCP0_KEPT | c0 = QUEUES)
  ==>
  var placed: boolean; o: mask_t; n: mask_t; t: table_t;
  begin
    staged_flow[0] := v0 != QUEUES + 1;
    staged_flow[1] := v1 != QUEUES + 1;
    staged_pcp[0] := c0 != QUEUES;
    staged_pcp[1] := c1 != QUEUES;
    if staged_flow[0] then bank_other.flow[0] := v0; end;
    if staged_flow[1] then bank_other.flow[1] := v1; end;
    if staged_pcp[0] then bank_other.pcp[0] := c0; end;
    if staged_pcp[1] then bank_other.pcp[1] := c1; end;
    if hold_pending() | holds_needed() > holds_free() then
      -- refused, then aborted
      bank_other := bank_now;
      for k: flow_t do
        staged_flow[k] := false;
        staged_pcp[k] := false;
      end;
      return;
    end;
    for h: hold_idx_t do
      if hold[h].state != H_FREE then
        hold[h].age := (hold[h].age + 1) % EPOCHS;
      end;
    end;
    for pass: 0..1 do
      for k: flow_t do
        if (pass = 0 & staged_pcp[k]) | (pass = 1 & staged_flow[k]) then
          if needs_hold(pass = 0, k) then
            placed := false;
            o := reach(bank_now, pass = 0, k);
            n := reach(bank_other, pass = 0, k);
            for s: hold_idx_t do
              if !placed & hold[s].state = H_FREE then
                hold[s].state := H_ACTIVE;
                hold[s].pcp := pass = 0;
                hold[s].key := k;
                hold[s].age := 0;
                hold[s].queue := first_queue(n);
                for q: queue_t do
                  hold[s].fence[q] := o[q] & !n[q];
                end;
                placed := true;
              end;
            end;
            assert placed "no free hold after the check";
          end;
        end;
      end;
    end;
    for f: frame_t do
      if frames[f].live & !isundefined(frames[f].old) then
        assert !frames[f].old "frame two epochs old";
        frames[f].old := true;
      end;
    end;
    -- a removal whose PCP fallback reaches several queues gets no hold, so the order of its
    -- flow across the commit is not kept
    for k: flow_t do
      if staged_flow[k] & ones(reach(bank_other, false, k)) > 1 then
        for f: frame_t do
          if frames[f].live & frames[f].flow = k then
            frames[f].exempt := true;
            for g: frame_t do
              if frames[g].live then
                frames[g].earlier[f] := false;
              end;
            end;
          end;
        end;
      end;
    end;
    table_before := bank_now;
    t := bank_now;
    bank_now := bank_other;
    bank_other := t;
    enable[FLUSHED] := en;
    for k: flow_t do
      staged_flow[k] := false;
      staged_pcp[k] := false;
    end;
    busy := true;
    drained := false;
    applied := false;
  end;
end;

-- drain, fences and replay
-- nothing but staging waits for the replay, so it is taken with the drain.

rule "drain"
  busy & !drained & !old_frames_in_flight()
==>
begin
  drained := true;
  for h: hold_idx_t do
    if hold[h].state = H_ACTIVE then
      hold[h].state := H_FENCED;
      for q: queue_t do
        if hold[h].fence[q] then
          hold[h].left[q] := queue[q].n + (FENCE_AT_START ? selected(q) : 0);
        else
          hold[h].left[q] := 0;
        end;
      end;
    end;
  end;
  assert !exists i: slot_t do
    i < ingress.n & frames[ingress.at[i]].old & !frames[ingress.at[i]].looked
  end "replay meets a lookup of the old bank";
  bank_other := bank_now;
  undefine table_before;
  for k: flow_t do
    staged_flow[k] := false;
    staged_pcp[k] := false;
  end;
  finish_commit();
end;

rule "apply"
  busy & drained & !applied & flush_quiet()
==>
begin
  applied := true;
  finish_commit();
end;

-- release and append

ruleset h: hold_idx_t do
  rule "fence passed"
    hold[h].state = H_FENCED & forall q: queue_t do hold[h].left[q] = 0 end
  ==>
  begin
    hold[h].state := H_RELEASING;
    assert !release_msg[h] "release sent twice";
    release_msg[h] := true;
  end;

  rule "append side list"
    release_msg[h]
  ==>
  var q: queue_t;
  begin
    assert hold[h].state = H_RELEASING "release of a hold that is not releasing";
    q := hold[h].queue;
    while side[h].n > 0 do
      push(queue[q], side[h].at[0]);
      pop_head(side[h]);
    end;
    release_msg[h] := false;
    undefine hold[h];
    hold[h].state := H_FREE;
  end;
end;

-- selection, flush and start
-- pauses and the scheduler may delay any selection or start, so either FIFO may start first.

ruleset q: queue_t do
  rule "select"
    queue[q].n > 0 & enable[q] & selq[strict(q)].n < SELQ_DEPTH
  ==>
  var f: frame_t;
  begin
    f := queue[q].at[0];
    pop_head(queue[q]);
    if SELECTED_FIFOS then
      push(selq[strict(q)], f);
      if !FENCE_AT_START then
        passed_one(q);
      end;
    else
      send(f);
      passed_one(q);
    end;
  end;
end;

rule "flush"
  !enable[FLUSHED] & queue[FLUSHED].n > 0
==>
var f: frame_t;
begin
  while queue[FLUSHED].n > 0 do
    f := queue[FLUSHED].at[0];
    pop_head(queue[FLUSHED]);
    free_frame(f);
    passed_one(FLUSHED);
  end;
  for i: slot_t do
    if i < selq[strict(FLUSHED)].n then
      if frames[selq[strict(FLUSHED)].at[i]].dest = FLUSHED then
        frames[selq[strict(FLUSHED)].at[i]].marked := true;
      end;
    end;
  end;
end;

ruleset s: boolean do
  rule "start"
    selq[s].n > 0 & !frames[selq[s].at[0]].marked
  ==>
  var f: frame_t;
  begin
    f := selq[s].at[0];
    pop_head(selq[s]);
    if FENCE_AT_START then
      passed_one(frames[f].dest);
    end;
    send(f);
  end;

  rule "return"
    selq[s].n > 0 & frames[selq[s].at[0]].marked
  ==>
  var f: frame_t;
  begin
    f := selq[s].at[0];
    pop_head(selq[s]);
    if FENCE_AT_START then
      passed_one(frames[f].dest);
    end;
    free_frame(f);
  end;
end;

-- any committed tables

ruleset f0: dest_t; f1: dest_t; p0: queue_t; p1: queue_t do
startstate
begin
  for f: frame_t do
    undefine frames[f];
    frames[f].live := false;
  end;
  clear_list(ingress);
  for q: queue_t do
    clear_list(queue[q]);
    enable[q] := true;
  end;
  for h: hold_idx_t do
    clear_list(side[h]);
    undefine hold[h];
    hold[h].state := H_FREE;
    release_msg[h] := false;
  end;
  for s: boolean do
    clear_list(selq[s]);
  end;
  bank_now.flow[0] := (FLOW0_ENTRY_KEPT & f0 = QUEUES) ? 0 : f0;
  bank_now.flow[1] := f1;
  bank_now.pcp[0] := PCP0_KEPT ? 0 : p0;
  bank_now.pcp[1] := p1;
  for k: flow_t do
    staged_flow[k] := false;
    staged_pcp[k] := false;
  end;
  bank_other := bank_now;
  undefine table_before;
  busy := false;
  undefine drained;
  undefine applied;
end;
end;

-- ownership

function occurrences(l: list_t; f: frame_t): count_t;
var n: count_t;
begin
  n := 0;
  for i: slot_t do
    if i < l.n then
      if l.at[i] = f then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function owners(f: frame_t): 0..4 * FRAMES;
var n: 0..4 * FRAMES;
begin
  n := occurrences(ingress, f);
  for q: queue_t do
    n := n + occurrences(queue[q], f);
  end;
  for h: hold_idx_t do
    n := n + occurrences(side[h], f);
  end;
  for s: boolean do
    n := n + occurrences(selq[s], f);
  end;
  return n;
end;

invariant "each frame on exactly one list"
  forall f: frame_t do
    owners(f) = (frames[f].live ? 1 : 0)
  end;

invariant "side list only on a hold not yet appended"
  forall h: hold_idx_t do
    side[h].n = 0 | hold[h].state != H_FREE
  end;

-- data

invariant "queue holds only frames its epoch's table sends there"
  forall q: queue_t do
    forall i: slot_t do
      i >= queue[q].n | frames[queue[q].at[i]].dest = q
    end
  end;

-- deadlock

liveness "every frame leaves and every hold is freed"
  (forall f: frame_t do !frames[f].live end)
  & (forall h: hold_idx_t do hold[h].state = H_FREE end)
  & !busy;
