const
  FRAMES: 2;
  QUEUES: 2;
  FLOWS: 2;
  HOLDS: 2;
  EPOCHS: 4;
  FLUSHED: 1;

  -- true refuses a commit that would take a pending hold more than half the epoch range back
  HOLD_AGE_LIMIT: true;

  -- true refuses a flow entry while the port's PCP entry has a hold, and a PCP entry while a
  -- flow entry of the port has one
  CROSS_HOLD_PENDING: true;

type
  frame_t: scalarset(FRAMES);
  queue_t: 0..QUEUES-1;
  flow_t: 0..FLOWS-1;
  hold_idx_t: 0..HOLDS-1;
  age_t: 0..EPOCHS-1;
  count_t: 0..FRAMES;
  slot_t: 0..FRAMES-1;
  -- QUEUES is a drop
  dest_t: 0..QUEUES;
  mask_t: array[queue_t] of boolean;
  hold_mask_t: array[hold_idx_t] of boolean;

  list_t: record
    n: count_t;
    at: array[slot_t] of frame_t;
  end;

  -- single-cell frames
  stage_t: record
    valid: boolean;
    frame: frame_t;
  end;

  frame_rec_t: record
    live: boolean;
    flow: flow_t;
    old: boolean;
    hit: boolean;
    dest: dest_t;
    match: hold_mask_t;
    earlier: array[frame_t] of boolean;
    overtaken: boolean;
  end;

  -- flow 0 always has an entry, flow 1 has no identifier and takes PCP 1
  table_t: record
    flow0: queue_t;
    pcp1: queue_t;
  end;

  hold_state_t: enum {H_FREE, H_STAGED, H_ACTIVE, H_FENCED, H_RELEASING, H_CLEARING};

  hold_t: record
    state: hold_state_t;
    pcp: boolean;
    age: age_t;
    queue: queue_t;
    fence: mask_t;
    left: array[queue_t] of count_t;
  end;

var
  frames: array[frame_t] of frame_rec_t;

  -- rx and merge, lookup, result, admission, cell event, outcome
  ingress: list_t;
  s1: stage_t;
  s2: stage_t;
  adm: stage_t;
  ev: stage_t;
  out: stage_t;
  queue: array[queue_t] of list_t;
  side: array[hold_idx_t] of list_t;

  bank_now: table_t;
  bank_other: table_t;
  table_before: table_t;
  enable: array[queue_t] of boolean;

  -- reconfiguration
  flight_now: count_t;
  flight_old: count_t;
  checking: boolean;
  check_ok: boolean;
  staged_flow: boolean;
  staged_pcp: boolean;
  staged_enable: boolean;
  busy: boolean;
  drained: boolean;
  drain_q: boolean;
  replaying: boolean;
  complete: boolean;
  applied: boolean;
  hold: array[hold_idx_t] of hold_t;

  -- queue manager side of the holds
  pending: array[hold_idx_t] of boolean;
  released: array[hold_idx_t] of boolean;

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

procedure clear_stage(var s: stage_t);
begin
  s.valid := false;
  undefine s.frame;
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

function valid_hold(h: hold_idx_t): boolean;
begin
  return hold[h].state != H_FREE & hold[h].state != H_STAGED;
end;

-- flow 0 entry or PCP 1 entry
function old_queue(pcp: boolean): queue_t;
begin
  return pcp ? bank_now.pcp1 : bank_now.flow0;
end;

function new_queue(pcp: boolean): queue_t;
begin
  return pcp ? bank_other.pcp1 : bank_other.flow0;
end;

function needs_hold(pcp: boolean): boolean;
begin
  return (pcp ? staged_pcp : staged_flow) & old_queue(pcp) != new_queue(pcp);
end;

function key_held(pcp: boolean): boolean;
begin
  return exists h: hold_idx_t do valid_hold(h) & hold[h].pcp = pcp end;
end;

function commit_ok(): boolean;
var needed: 0..2; free: 0..HOLDS;
begin
  if (staged_flow & key_held(false)) | (staged_pcp & key_held(true)) then
    return false;
  end;
  if CROSS_HOLD_PENDING & ((staged_flow & key_held(true)) | (staged_pcp & key_held(false))) then
    return false;
  end;
  needed := 0;
  free := 0;
  if needs_hold(false) then needed := needed + 1; end;
  if needs_hold(true) then needed := needed + 1; end;
  for h: hold_idx_t do
    if hold[h].state = H_FREE then free := free + 1; end;
  end;
  return needed <= free;
end;

procedure place_hold(pcp: boolean);
var placed: boolean;
begin
  placed := false;
  for h: hold_idx_t do
    if !placed & hold[h].state = H_FREE then
      hold[h].state := H_STAGED;
      hold[h].pcp := pcp;
      hold[h].age := 0;
      hold[h].queue := new_queue(pcp);
      for q: queue_t do
        hold[h].fence[q] := q = old_queue(pcp);
      end;
      placed := true;
    end;
  end;
  assert placed "no free hold after the check";
end;

function matches(h: hold_idx_t; f: frame_t): boolean;
begin
  if !valid_hold(h) | epoch_before(frames[f].old ? 1 : 0, hold[h].age) then
    return false;
  end;
  if hold[h].pcp then
    return !frames[f].hit & frames[f].flow = 1;
  end;
  return frames[f].hit & frames[f].flow = 0;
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

-- one core cycle
-- the inputs are a first beat of flow sof, the merge passing its oldest cell, a pop of queue
-- pop, a commit request cmd with its staged rows, and the end of the commit checks.

ruleset sof: 0..FLOWS; go: boolean; pop: 0..QUEUES; cmd: 0..8; decide: boolean do
  rule "cycle"
    (sof = FLOWS | exists f: frame_t do !frames[f].live end)
    & (!go | ingress.n > 0)
    & (pop = QUEUES | (queue[pop].n > 0 & enable[pop]))
    & (cmd = 8 | (!checking & !busy))
    & (!decide | checking)
  ==>
  var
    found: boolean;
    link_free: boolean;
    any_pending: boolean;
    append: boolean;
    append_h: hold_idx_t;
    flush: boolean;
    drain: boolean;
    accept: boolean;
    refuse: boolean;
    passed: array[hold_idx_t] of boolean;
    start_len: array[queue_t] of count_t;
    gone: array[queue_t] of count_t;
    park: boolean;
    done_old: count_t;
    done_now: count_t;
    f: frame_t;
    t: table_t;
    was_drain_q: boolean;
    was_state: array[hold_idx_t] of hold_state_t;
    was_pending: array[hold_idx_t] of boolean;
    side_used: array[hold_idx_t] of boolean;
  begin
    -- state at the start of the cycle
    if ev.valid then
      for h: hold_idx_t do
        frames[ev.frame].match[h] := matches(h, ev.frame);
      end;
    end;
    if s1.valid then
      f := s1.frame;
      if frames[f].old then
        t := bank_other;
        assert t = table_before "lookup of the old epoch reads a bank that staging or replay wrote";
      else
        t := bank_now;
      end;
      frames[f].hit := frames[f].flow = 0;
      frames[f].dest := frames[f].hit ? t.flow0 : t.pcp1;
      if !enable[frames[f].dest] then
        frames[f].dest := QUEUES;
      end;
    end;
    link_free := !out.valid | frames[out.frame].dest = QUEUES;
    any_pending := exists h: hold_idx_t do pending[h] end;
    append := link_free & any_pending;
    if append then
      for h: hold_idx_t do
        if pending[HOLDS - 1 - h] then
          append_h := HOLDS - 1 - h;
        end;
      end;
    end;
    flush := !enable[FLUSHED] & queue[FLUSHED].n > 0 & link_free & !any_pending;
    drain := busy & !drained & flight_old = 0;
    accept := decide & check_ok & holds_young();
    refuse := decide & !accept;
    for h: hold_idx_t do
      passed[h] := hold[h].state = H_FENCED & forall q: queue_t do hold[h].left[q] = 0 end;
      was_state[h] := hold[h].state;
      was_pending[h] := pending[h];
      side_used[h] := side[h].n > 0;
    end;
    was_drain_q := drain_q;
    for q: queue_t do
      start_len[q] := queue[q].n;
      gone[q] := 0;
    end;

    -- pop and flush
    if pop != QUEUES then
      f := queue[pop].at[0];
      pop_head(queue[pop]);
      gone[pop] := 1;
      send(f);
    end;
    if flush then
      while queue[FLUSHED].n > 0 do
        f := queue[FLUSHED].at[0];
        pop_head(queue[FLUSHED]);
        free_frame(f);
        gone[FLUSHED] := gone[FLUSHED] + 1;
      end;
    end;

    -- outcome
    done_old := 0;
    done_now := 0;
    if out.valid then
      f := out.frame;
      if frames[f].old then
        done_old := 1;
      else
        done_now := 1;
      end;
      if frames[f].dest = QUEUES then
        free_frame(f);
      else
        park := false;
        for h: hold_idx_t do
          if !park & frames[f].match[h] & !released[h] then
            assert hold[h].queue = frames[f].dest "frame parked on a hold of another queue";
            push(side[h], f);
            park := true;
          end;
        end;
        if !park then
          push(queue[frames[f].dest], f);
        end;
        undefine frames[f].old;
        undefine frames[f].hit;
        undefine frames[f].match;
      end;
      clear_stage(out);
    end;

    -- append
    if append then
      while side[append_h].n > 0 do
        push(queue[hold[append_h].queue], side[append_h].at[0]);
        pop_head(side[append_h]);
      end;
      pending[append_h] := false;
      released[append_h] := true;
    end;

    -- fences of each hold as frames still to leave
    for h: hold_idx_t do
      for q: queue_t do
        if was_drain_q & was_state[h] = H_ACTIVE then
          hold[h].left[q] := hold[h].fence[q] ? start_len[q] - gone[q] : 0;
        elsif was_state[h] = H_FENCED then
          if hold[h].left[q] > gone[q] then
            hold[h].left[q] := hold[h].left[q] - gone[q];
          else
            hold[h].left[q] := 0;
          end;
        end;
      end;
    end;

    -- hold table
    for h: hold_idx_t do
      switch was_state[h]
      case H_ACTIVE:
        if was_drain_q then
          hold[h].state := H_FENCED;
        end;
      case H_FENCED:
        if passed[h] then
          hold[h].state := H_RELEASING;
        end;
      case H_RELEASING:
        hold[h].state := H_CLEARING;
        pending[h] := true;
      case H_CLEARING:
        if !was_pending[h] & !side_used[h] then
          undefine hold[h];
          hold[h].state := H_FREE;
        end;
      else
      end;
      if was_state[h] = H_FREE | was_state[h] = H_STAGED then
        released[h] := false;
      end;
    end;

    -- completion and application
    drain_q := drain;
    if busy & replaying then
      assert !exists g: frame_t do
        frames[g].live & !isundefined(frames[g].old) & frames[g].old
      end "replay while a frame of the old epoch is in flight";
      bank_other := bank_now;
      undefine table_before;
      replaying := false;
      complete := true;
    end;
    if drain then
      drained := true;
      replaying := true;
    end;
    if busy & drained & !applied & (enable[FLUSHED] | start_len[FLUSHED] = 0) & !flush then
      applied := true;
    end;
    if busy & complete & applied then
      busy := false;
      undefine drained;
      undefine replaying;
      undefine complete;
      undefine applied;
    end;

    -- pipeline
    out := ev;
    ev := adm;
    adm := s2;
    s2 := s1;
    clear_stage(s1);
    if go then
      s1.valid := true;
      s1.frame := ingress.at[0];
      pop_head(ingress);
    end;

    -- first beat, before the acceptance takes effect
    if sof != FLOWS then
      found := false;
      for g: frame_t do
        if !found & !frames[g].live then
          f := g;
          found := true;
        end;
      end;
      for g: frame_t do
        frames[f].earlier[g] := frames[g].live & frames[g].flow = sof;
      end;
      frames[f].live := true;
      frames[f].flow := sof;
      frames[f].old := false;
      frames[f].overtaken := false;
      push(ingress, f);
    end;

    -- flight counts
    assert flight_old >= done_old & flight_now + (sof != FLOWS ? 1 : 0) >= done_now
      "flight count underflow";
    flight_old := flight_old - done_old;
    flight_now := flight_now + (sof != FLOWS ? 1 : 0) - done_now;

    -- acceptance or refusal
    if accept then
      assert !busy "acceptance while busy";
      for h: hold_idx_t do
        if valid_hold(h) then
          hold[h].age := (hold[h].age + 1) % EPOCHS;
        end;
      end;
      for h: hold_idx_t do
        if hold[h].state = H_STAGED then
          hold[h].state := H_ACTIVE;
        end;
      end;
      for g: frame_t do
        if frames[g].live & !isundefined(frames[g].old) then
          assert !frames[g].old "frame two epochs old";
          frames[g].old := true;
        end;
      end;
      assert flight_old = 0 "old epoch still in flight at acceptance";
      flight_old := flight_now;
      flight_now := 0;
      table_before := bank_now;
      t := bank_now;
      bank_now := bank_other;
      bank_other := t;
      enable[FLUSHED] := staged_enable;
      busy := true;
      drained := false;
      replaying := false;
      complete := false;
      applied := false;
    end;
    if refuse then
      bank_other := bank_now;
      for h: hold_idx_t do
        if hold[h].state = H_STAGED then
          undefine hold[h];
          hold[h].state := H_FREE;
        end;
      end;
    end;
    if decide then
      checking := false;
      undefine check_ok;
      undefine staged_flow;
      undefine staged_pcp;
      undefine staged_enable;
    end;

    -- commit request
    -- bit 0 moves flow 0, bit 1 moves PCP 1 and bit 2 toggles the flushed queue's enable.
    if cmd != 8 then
      checking := true;
      staged_flow := (cmd & 1) != 0;
      staged_pcp := (cmd & 2) != 0;
      staged_enable := enable[FLUSHED] != ((cmd & 4) != 0);
      if staged_flow then
        bank_other.flow0 := 1 - bank_now.flow0;
      end;
      if staged_pcp then
        bank_other.pcp1 := 1 - bank_now.pcp1;
      end;
      -- holds staged during the check
      check_ok := commit_ok();
      if check_ok & needs_hold(true) then
        place_hold(true);
      end;
      if check_ok & needs_hold(false) then
        place_hold(false);
      end;
    end;
  end;
end;

ruleset f0: queue_t; p1: queue_t do
  startstate
  begin
    for f: frame_t do
      undefine frames[f];
      frames[f].live := false;
    end;
    ingress.n := 0;
    undefine ingress.at;
    clear_stage(s1);
    clear_stage(s2);
    clear_stage(adm);
    clear_stage(ev);
    clear_stage(out);
    for q: queue_t do
      queue[q].n := 0;
      undefine queue[q].at;
      enable[q] := true;
    end;
    for h: hold_idx_t do
      side[h].n := 0;
      undefine side[h].at;
      undefine hold[h];
      hold[h].state := H_FREE;
      pending[h] := false;
      released[h] := false;
    end;
    bank_now.flow0 := f0;
    bank_now.pcp1 := p1;
    bank_other := bank_now;
    undefine table_before;
    flight_now := 0;
    flight_old := 0;
    checking := false;
    undefine check_ok;
    undefine staged_flow;
    undefine staged_pcp;
    undefine staged_enable;
    busy := false;
    undefine drained;
    drain_q := false;
    undefine replaying;
    undefine complete;
    undefine applied;
  end;
end;

-- ownership

function in_list(l: list_t; f: frame_t): count_t;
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

function in_stage(s: stage_t; f: frame_t): 0..1;
begin
  return (s.valid & s.frame = f) ? 1 : 0;
end;

function owners(f: frame_t): 0..12 * FRAMES;
var n: 0..12 * FRAMES;
begin
  n := in_list(ingress, f) + in_stage(s1, f) + in_stage(s2, f) + in_stage(adm, f)
       + in_stage(ev, f) + in_stage(out, f);
  for q: queue_t do
    n := n + in_list(queue[q], f);
  end;
  for h: hold_idx_t do
    n := n + in_list(side[h], f);
  end;
  return n;
end;

invariant "each frame on exactly one list or stage"
  forall f: frame_t do
    owners(f) = (frames[f].live ? 1 : 0)
  end;

invariant "side list only on a hold not yet appended"
  forall h: hold_idx_t do
    side[h].n = 0 | (valid_hold(h) & !released[h])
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
  & !busy & !checking;
