-- latacunga-hn directory pipeline, cycle by cycle

const
  SET_COUNT: 2;
  WAY_COUNT: 1;
  TAG_COUNT: 2;
  TRACKER_COUNT: 3;

  -- Protocol fixes. 0 brings back the rule that the fix replaced.
  -- VICTIM_CARRY: 0 no victim tag in the bypassed row, 1 only the victim
  -- moved by the lookup that made the row, 2 the tag stays in the row down
  -- a chain of bypasses.
  VICTIM_CARRY: 2;
  FIX_FULL_REPLAY: 1;
  FIX_REPLAY_WAKE: 1;

type
  Set: scalarset(SET_COUNT);
  Tag: scalarset(TAG_COUNT);
  Tracker: scalarset(TRACKER_COUNT);
  Way: 0..WAY_COUNT-1;
  Stage: 0..4;
  Age: 0..4;
  QueueIndex: 0..TRACKER_COUNT-1;
  QueueLength: 0..TRACKER_COUNT;

  Kind: enum {KindAlloc, KindFree};
  Result: enum {ResHit, ResAlloc, ResHitFree, ResMissFree, ResInVictim,
                ResReplayBusy, ResReplayFull};
  TrackerState: enum {TrkFree, TrkChained, TrkReady, TrkInPipe, TrkWaitVictim,
                      TrkReplayBusy, TrkReplayFull, TrkActive};
  VictimState: enum {VicFree, VicAllocated, VicValid};

  WayEntry: record
    valid: boolean;
    tag: Tag;
  end;

  -- fresh: the row holds every update made so far to its set
  Row: record
    way: array [Way] of WayEntry;
    lru: Way;
    fresh: boolean;
  end;

  Lookup: record
    valid: boolean;
    tracker: Tracker;
    set: Set;
    tag: Tag;
    kind: Kind;
    bypass: Age;
    row: Row;
    busy: array [Way] of boolean;
    carry: boolean;
    carry_tag: Tag;
    victim_seen: boolean;
    result: Result;
    way: Way;
    writes: boolean;
    touched: boolean;
    moved: boolean;
    moved_tag: Tag;
    saw_set_free: boolean;
    saw_victim_free: boolean;
  end;

  TrackerEntry: record
    state: TrackerState;
    set: Set;
    tag: Tag;
    kind: Kind;
    holds_way: boolean;
    way: Way;
  end;

  LineQueue: record
    length: QueueLength;
    entry: array [QueueIndex] of Tracker;
  end;

var
  ram: array [Set] of Row;
  stage: array [Stage] of Lookup;
  tracker: array [Tracker] of TrackerEntry;
  queue: array [Set] of array [Tag] of LineQueue;
  victim_state: VictimState;
  victim_set: Set;
  victim_tag: Tag;
  victim_reserved: boolean;
  victim_holder: Tracker;
  full_queue: LineQueue;
  draining: boolean;

-- Helpers

function other(w: Way): Way;
begin
  return (w + 1) % WAY_COUNT;
end;

function victim_holds(s: Set; g: Tag): boolean;
begin
  if victim_state = VicFree then
    return false;
  end;
  return victim_set = s & victim_tag = g;
end;

function victim_visible(s: Set; g: Tag): boolean;
begin
  return victim_state = VicValid & victim_set = s & victim_tag = g;
end;

function at_front(t: Tracker): boolean;
begin
  return queue[tracker[t].set][tracker[t].tag].length > 0 &
         queue[tracker[t].set][tracker[t].tag].entry[0] = t;
end;

-- D0 compares its set with the four lookups ahead.
function set_match(s: Set): boolean;
begin
  return exists i: Stage do i > 0 & stage[i].valid & stage[i].set = s end;
end;

function offered(s: Set): boolean;
begin
  -- The write slot of the lookup in D4 blocks a RAM read, but a lookup
  -- that takes a bypassed row reads nothing.
  if set_match(s) then
    return true;
  end;
  return !(stage[4].valid & stage[4].writes);
end;

function quiet(): boolean;
begin
  return (forall t: Tracker do tracker[t].state = TrkFree end) &
         (forall i: Stage do !stage[i].valid end) &
         victim_state = VicFree;
end;

procedure queue_push(var q: LineQueue; t: Tracker);
begin
  q.entry[q.length] := t;
  q.length := q.length + 1;
end;

procedure queue_pop(var q: LineQueue);
begin
  for i: QueueIndex do
    if i + 1 < q.length then
      q.entry[i] := q.entry[i + 1];
    end;
  end;
  q.length := q.length - 1;
  undefine q.entry[q.length];
end;

procedure clear_lookup(var x: Lookup);
begin
  undefine x;
  x.valid := false;
end;

-- Wake-ups

procedure wake_set(s: Set);
begin
  for t: Tracker do
    if tracker[t].state = TrkReplayBusy then
      if tracker[t].set = s then
        tracker[t].state := TrkReady;
      end;
    end;
  end;
  if FIX_REPLAY_WAKE = 1 then
    for i: Stage do
      if stage[i].valid & !isundefined(stage[i].saw_set_free) then
        if stage[i].set = s then
          stage[i].saw_set_free := true;
        end;
      end;
    end;
  end;
end;

-- A free victim entry goes to the oldest full-buffer replay. Lookups in
-- flight note the free, so a replay decided before it is not stranded.
procedure hand_victim_entry();
var t: Tracker;
begin
  if FIX_REPLAY_WAKE = 1 then
    for i: Stage do
      if stage[i].valid & !isundefined(stage[i].saw_victim_free) then
        stage[i].saw_victim_free := true;
      end;
    end;
  end;
  if full_queue.length > 0 then
    t := full_queue.entry[0];
    queue_pop(full_queue);
    victim_reserved := true;
    victim_holder := t;
    tracker[t].state := TrkReady;
  else
    victim_reserved := false;
    undefine victim_holder;
  end;
end;

-- D0: set compare, then RAM read or the row of D4

procedure stage_d0(s: Set);
var youngest: Age;
begin
  alias x: stage[0] do
    x.valid := true;
    x.set := s;
    x.carry := false;
    x.victim_seen := false;
    x.saw_set_free := false;
    x.saw_victim_free := false;
    for v: Way do
      x.busy[v] := false;
    end;

    youngest := 0;
    for i: Stage do
      if youngest = 0 & i > 0 & stage[i].valid then
        if stage[i].set = s then
          youngest := i;
        end;
      end;
    end;
    x.bypass := youngest;

    if youngest = 0 then
      assert !(stage[4].valid & stage[4].writes) "RAM read in the write slot";
      x.row := ram[s];
    elsif youngest = 4 then
      cover "row bypassed from D4" true;
      x.row := stage[4].row;
      if VICTIM_CARRY = 2 & stage[4].carry & !stage[4].moved then
        x.carry := true;
        x.carry_tag := stage[4].carry_tag;
      end;
    else
      undefine x.row;
    end;

    -- D4 finished its D3 last cycle
    if stage[4].valid then
      if stage[4].set = s then
        if stage[4].touched then
          x.busy[stage[4].way] := true;
        end;
        if stage[4].moved then
          if VICTIM_CARRY = 2 | (VICTIM_CARRY = 1 & youngest = 4) then
            x.carry := true;
            x.carry_tag := stage[4].moved_tag;
          end;
        end;
      end;
    end;
  end;
end;

-- D1: victim buffer check and busy ways from the tracker table

procedure stage_d1();
begin
  alias x: stage[1] do
    if victim_visible(x.set, x.tag) then
      x.victim_seen := true;
    end;
    for t: Tracker do
      if tracker[t].state = TrkActive & tracker[t].holds_way then
        if tracker[t].set = x.set then
          x.busy[tracker[t].way] := true;
        end;
      end;
    end;
  end;
end;

-- D3: tag compare, victim choice, new row

procedure stage_d3();
var s: Set; g: Tag; found: boolean; w: Way; pick: boolean; t: Tracker;
begin
  alias x: stage[3] do
    s := x.set;
    assert x.row.fresh "lookup acts on a stale row";
    x.writes := false;
    x.touched := false;
    x.moved := false;

    g := x.tag;
    t := x.tracker;
    found := false;
    for v: Way do
      if x.row.way[v].valid then
        if x.row.way[v].tag = g then
          found := true;
          w := v;
        end;
      end;
    end;

    if x.victim_seen | (x.carry & x.carry_tag = g) then
      if !x.victim_seen then
        cover "own line found through the bypassed row" true;
      end;
      assert !found "line in the row and in the victim buffer";
      x.result := ResInVictim;
    elsif found then
      x.writes := true;
      x.way := w;
      if x.kind = KindAlloc then
        x.result := ResHit;
        x.touched := true;
        x.row.lru := other(w);
      else
        x.result := ResHitFree;
        x.row.way[w].valid := false;
        undefine x.row.way[w].tag;
      end;
    elsif x.kind = KindFree then
      x.result := ResMissFree;
    else
      -- invalid way first
      pick := false;
      for v: Way do
        if !pick & !x.row.way[v].valid then
          pick := true;
          w := v;
        end;
      end;

      if pick then
        x.result := ResAlloc;
      else
        if !x.busy[x.row.lru] then
          w := x.row.lru;
          pick := true;
        elsif !x.busy[other(x.row.lru)] then
          cover "pLRU way busy, other way taken" true;
          w := other(x.row.lru);
          pick := true;
        end;

        if !pick then
          cover "busy-ways replay" true;
          x.result := ResReplayBusy;
        elsif victim_state != VicFree |
              (victim_reserved & victim_holder != t) then
          cover "full-buffer replay" true;
          x.result := ResReplayFull;
        else
          assert !exists u: Tracker do
                    u != t & tracker[u].state = TrkActive &
                    tracker[u].holds_way & tracker[u].set = s &
                    tracker[u].way = w end
            "busy way chosen as victim";
          assert !(stage[4].valid & stage[4].set = s & stage[4].touched &
                   stage[4].way = w)
            "way of an older lookup in flight chosen as victim";
          cover "victim moved to the buffer" true;
          victim_state := VicAllocated;
          victim_set := s;
          victim_tag := x.row.way[w].tag;
          victim_reserved := false;
          undefine victim_holder;
          x.moved := true;
          x.moved_tag := x.row.way[w].tag;
          x.result := ResAlloc;
        end;
      end;

      if x.result = ResAlloc then
        assert !victim_holds(s, g) "line allocated while in the victim buffer";
        x.writes := true;
        x.touched := true;
        x.way := w;
        x.row.way[w].valid := true;
        x.row.way[w].tag := g;
        x.row.lru := other(w);
      end;
    end;

    assert x.result = ResInVictim | !victim_holds(s, g)
      "lookup missed its line in the victim buffer";

    -- a reservation that this lookup did not use goes on
    if victim_reserved & victim_holder = t & !x.moved then
      cover "unused reservation passed on" true;
      hand_victim_entry();
    end;

    -- every other copy of the row is now old
    if x.writes then
      ram[s].fresh := false;
      for i: Stage do
        if i != 3 & stage[i].valid then
          if stage[i].set = s & !isundefined(stage[i].row.fresh) then
            stage[i].row.fresh := false;
          end;
        end;
      end;
    end;

    -- new row, touched way and moved victim go to younger lookups of the set
    for i: Stage do
      if i < 3 & stage[i].valid then
        if stage[i].set = s then
          if stage[i].bypass = 3 - i then
            stage[i].row := x.row;
            if VICTIM_CARRY = 2 & x.carry & !x.moved then
              stage[i].carry := true;
              stage[i].carry_tag := x.carry_tag;
            end;
          end;
          if x.touched then
            stage[i].busy[x.way] := true;
          end;
          if x.moved then
            if VICTIM_CARRY = 2 | (VICTIM_CARRY = 1 & stage[i].bypass = 3 - i) then
              stage[i].carry := true;
              stage[i].carry_tag := x.moved_tag;
            end;
          end;
        end;
      end;
    end;

    -- fields that neither D4 nor a bypass from D4 reads
    undefine x.tag;
    undefine x.kind;
    undefine x.bypass;
    undefine x.busy;
    undefine x.victim_seen;
    if !x.touched then
      undefine x.way;
    end;
    if x.moved | VICTIM_CARRY != 2 then
      x.carry := false;
      undefine x.carry_tag;
    end;
    if x.result != ResReplayBusy & x.result != ResReplayFull then
      undefine x.saw_set_free;
      undefine x.saw_victim_free;
    end;
  end;
end;

-- D4: row write and result to the source

procedure stage_d4();
var t: Tracker;
begin
  alias x: stage[4] do
    if x.writes then
      ram[x.set] := x.row;
    end;
    if x.moved then
      victim_state := VicValid;
    end;
    t := x.tracker;
    assert tracker[t].state = TrkInPipe "result for a tracker not in the pipeline";
    switch x.result
    case ResHit, ResAlloc:
      tracker[t].state := TrkActive;
      tracker[t].holds_way := true;
      tracker[t].way := x.way;
      undefine tracker[t].kind;
    case ResHitFree, ResMissFree:
      tracker[t].state := TrkActive;
      tracker[t].holds_way := false;
      undefine tracker[t].kind;
    case ResInVictim:
      tracker[t].state := TrkWaitVictim;
    case ResReplayBusy:
      if x.saw_set_free then
        cover "busy replay caught a free in flight" true;
        tracker[t].state := TrkReady;
      else
        tracker[t].state := TrkReplayBusy;
      end;
    case ResReplayFull:
      if FIX_FULL_REPLAY = 0 then
        if x.saw_set_free then
          tracker[t].state := TrkReady;
        else
          tracker[t].state := TrkReplayBusy;
        end;
      elsif x.saw_victim_free then
        cover "full replay caught a free in flight" true;
        tracker[t].state := TrkReady;
      else
        tracker[t].state := TrkReplayFull;
        queue_push(full_queue, t);
      end;
    else
      error "tracker lookup without result";
    end;
  end;
end;

-- One clock: D0 is already in stage 0 when a source was picked.
procedure clock();
begin
  if stage[1].valid then
    stage_d1();
  end;
  if stage[3].valid then
    stage_d3();
  end;
  if stage[4].valid then
    stage_d4();
  end;
  stage[4] := stage[3];
  stage[3] := stage[2];
  stage[2] := stage[1];
  stage[1] := stage[0];
  clear_lookup(stage[0]);
end;

startstate "reset"
begin
  for s: Set do
    undefine ram[s];
    for v: Way do
      ram[s].way[v].valid := false;
    end;
    ram[s].lru := 0;
    ram[s].fresh := true;
    for g: Tag do
      undefine queue[s][g];
      queue[s][g].length := 0;
    end;
  end;
  for i: Stage do
    clear_lookup(stage[i]);
  end;
  for t: Tracker do
    undefine tracker[t];
    tracker[t].state := TrkFree;
  end;
  victim_state := VicFree;
  undefine victim_set;
  undefine victim_tag;
  victim_reserved := false;
  undefine victim_holder;
  undefine full_queue;
  full_queue.length := 0;
  draining := false;
end;

-- Clock

ruleset t: Tracker do
  rule "tracker lookup issued"
    tracker[t].state = TrkReady & offered(tracker[t].set)
  ==>
  begin
    tracker[t].state := TrkInPipe;
    stage[0].tracker := t;
    stage[0].tag := tracker[t].tag;
    stage[0].kind := tracker[t].kind;
    stage_d0(tracker[t].set);
    clock();
  end;
end;

-- The D0 arbiter leaves a slot empty only when no source is offered.
rule "no lookup issued"
  (exists i: Stage do stage[i].valid end) &
  !(exists t: Tracker do tracker[t].state = TrkReady & offered(tracker[t].set) end)
==>
begin
  clock();
end;

-- Trackers and the victim engine

ruleset t: Tracker; s: Set; g: Tag; k: Kind do
  rule "request arrives"
    !draining & tracker[t].state = TrkFree
  ==>
  begin
    tracker[t].set := s;
    tracker[t].tag := g;
    tracker[t].kind := k;
    tracker[t].holds_way := false;
    queue_push(queue[s][g], t);
    if queue[s][g].length = 1 & !victim_visible(s, g) then
      tracker[t].state := TrkReady;
    else
      tracker[t].state := TrkChained;
    end;
  end;
end;

ruleset t: Tracker do
  rule "chained tracker becomes head"
    tracker[t].state = TrkChained & at_front(t) &
    !victim_visible(tracker[t].set, tracker[t].tag)
  ==>
  begin
    tracker[t].state := TrkReady;
  end;

  rule "victim entry done, tracker looks up again"
    tracker[t].state = TrkWaitVictim &
    !victim_holds(tracker[t].set, tracker[t].tag)
  ==>
  begin
    tracker[t].state := TrkReady;
  end;

  rule "tracker retires"
    tracker[t].state = TrkActive
  ==>
  var s: Set;
  begin
    s := tracker[t].set;
    assert at_front(t) "retiring tracker is not the head of its line";
    queue_pop(queue[s][tracker[t].tag]);
    undefine tracker[t];
    tracker[t].state := TrkFree;
    wake_set(s);
  end;
end;

rule "victim entry finishes"
  victim_state = VicValid
==>
var s: Set;
begin
  s := victim_set;
  victim_state := VicFree;
  undefine victim_set;
  undefine victim_tag;
  wake_set(s);
  if FIX_FULL_REPLAY = 1 then
    hand_victim_entry();
  elsif FIX_REPLAY_WAKE = 1 then
    for i: Stage do
      if stage[i].valid & !isundefined(stage[i].saw_victim_free) then
        stage[i].saw_victim_free := true;
      end;
    end;
  end;
end;

rule "traffic stops"
  !draining
==>
begin
  draining := true;
end;

rule "traffic resumes"
  draining & quiet()
==>
begin
  draining := false;
end;

-- Properties

invariant "full-buffer replays wait in order"
  forall i: QueueIndex do
    i < full_queue.length -> tracker[full_queue.entry[i]].state = TrkReplayFull
  end;

invariant "reserved victim entry is free"
  victim_reserved -> victim_state = VicFree;

liveness "lookups drain"
  draining & quiet();
