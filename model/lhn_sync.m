-- latacunga-hn barrier and queue-lock unit, cycle by cycle

const
  AGENT_COUNT: 3;
  ENTRY_COUNT: 2;
  N_LOW: 2;
  N_HIGH: 3;
  USE_QUARANTINE: 1;
  USE_CANCEL: 1;

  -- Fixes. 0 brings back the rule that the fix replaced.
  -- FIX_LOOKUP: 0 keeps a lookup's compare as it was made, so that a park
  -- executed between the lookup and its request is not seen.
  -- FIX_HOLDER: 0 answers only the own waiters of a quarantined agent and
  -- leaves the waiters of a lock that it holds parked.
  -- FIX_QUARANTINE_COVER: 0 leaves a park made on the mask from before a
  -- quarantine in the table, instead of answering it as the quarantine
  -- answers the waiters it finds.
  FIX_LOOKUP: 1;
  FIX_HOLDER: 1;
  FIX_QUARANTINE_COVER: 1;

  -- Clocks after a quarantine in which the execute stage may still read the
  -- mask from before it. Each execute picks how many clocks old its mask is.
  QUARANTINE_LAG: 2;

type
  Agent: scalarset(AGENT_COUNT);
  Entry: scalarset(ENTRY_COUNT);
  LineIndex: 0..AGENT_COUNT-1;
  LineLength: 0..AGENT_COUNT;
  Count: 0..N_HIGH-1;
  Participants: N_LOW..N_HIGH;
  EntryCount: 0..ENTRY_COUNT;
  Lag: 0..QUARANTINE_LAG;

  Word: enum {WordLock, WordBarrier};
  AgentState: enum {AgentIdle, AgentAcquiring, AgentHolding, AgentReleasing,
                    AgentRecovering, AgentArriving};
  Stage: enum {StageNone, StageQueued, StageLooking, StageLooked, StageParked};
  EntryState: enum {EntryFree, EntryParked, EntryReady};
  Status: enum {StatusDone, StatusNotQueued, StatusError, StatusPoisoned};
  CancelState: enum {CancelIdle, CancelLooking, CancelPending};

  EntrySet: array [Entry] of boolean;

  -- match: the lookup slot's compare of the request's word with each entry
  Request: record
    stage: Stage;
    match: EntrySet;
    entry: Entry;
  end;

  -- after: the entry parked after each other taken entry
  TableEntry: record
    state: EntryState;
    word: Word;
    agent: Agent;
    holder: Agent;
    generation: boolean;
    status: Status;
    after: EntrySet;
  end;

  Line: record
    length: LineLength;
    agent: array [LineIndex] of Agent;
  end;

var
  agent: array [Agent] of AgentState;
  request: array [Agent] of Request;
  line: array [Word] of Line;
  table: array [Entry] of TableEntry;
  offer_valid: boolean;
  offer: Entry;
  freed: array [Entry] of boolean;

  lock_held: boolean;
  lock_holder: Agent;
  barrier_count: Count;
  barrier_generation: boolean;
  participants: Participants;

  quarantined: array [Agent] of boolean;
  quarantine_age: array [Agent] of Lag;
  cancel_state: CancelState;
  cancel_all: boolean;
  cancel_word: Word;
  cancel_match: EntrySet;
  draining: boolean;

-- Helpers

function word_of(a: Agent): Word;
begin
  if agent[a] = AgentArriving then
    return WordBarrier;
  end;
  return WordLock;
end;

function holds(a: Agent): boolean;
begin
  return agent[a] = AgentHolding | agent[a] = AgentReleasing;
end;

function handed_over(a: Agent): boolean;
begin
  return exists e: Entry do
    table[e].state = EntryReady & table[e].agent = a &
    table[e].word = WordLock & table[e].status = StatusDone
  end;
end;

function looking(a: Agent): boolean;
begin
  return request[a].stage = StageLooking | request[a].stage = StageLooked;
end;

function parked_on(a: Agent; w: Word): boolean;
begin
  return request[a].stage = StageParked & table[request[a].entry].word = w;
end;

-- the mask as the execute stage reads it, lag clocks old
function seen_quarantined(a: Agent; lag: Lag): boolean;
begin
  return quarantined[a] & quarantine_age[a] + lag <= QUARANTINE_LAG;
end;

-- Whether a quarantine of a can still be missed by some request: one of its
-- own, or one on the lock while a holds it. With queued, a request that has
-- not made its lookup counts too.
function window_open(a: Agent; queued: boolean): boolean;
begin
  return exists b: Agent do
    (looking(b) | (queued & request[b].stage = StageQueued)) &
    (b = a | (word_of(b) = WordLock & lock_held & lock_holder = a))
  end;
end;

function waiter(m: EntrySet; e: Entry): boolean;
begin
  return table[e].state = EntryParked & m[e];
end;

-- the oldest parked entry that the compare names
function head_of(m: EntrySet; e: Entry): boolean;
begin
  return waiter(m, e) &
         !exists f: Entry do f != e & waiter(m, f) & table[e].after[f] end;
end;

function barrier_parked(): EntryCount;
var n: EntryCount;
begin
  n := 0;
  for e: Entry do
    if table[e].state = EntryParked & table[e].word = WordBarrier then
      n := n + 1;
    end;
  end;
  return n;
end;

function quiet(): boolean;
begin
  return (forall a: Agent do agent[a] = AgentIdle end) &
         (forall e: Entry do table[e].state = EntryFree end) &
         cancel_state = CancelIdle;
end;

-- the clock has something to move
function busy(): boolean;
begin
  return (exists a: Agent do request[a].stage = StageLooking end) |
         (exists w: Word do line[w].length > 0 end) |
         (exists e: Entry do table[e].state = EntryReady end) |
         cancel_state = CancelLooking;
end;

procedure line_push(w: Word; a: Agent);
begin
  line[w].agent[line[w].length] := a;
  line[w].length := line[w].length + 1;
end;

procedure line_pop(w: Word);
begin
  for i: LineIndex do
    if i + 1 < line[w].length then
      line[w].agent[i] := line[w].agent[i + 1];
    end;
  end;
  line[w].length := line[w].length - 1;
  undefine line[w].agent[line[w].length];
end;

-- Lookup compare against the address of every taken entry. With the fix a
-- bit is read only while its entry is parked, so the bits of other entries
-- are left undefined.
procedure compare(w: Word; var m: EntrySet);
begin
  for e: Entry do
    if table[e].state = EntryFree then
      if FIX_LOOKUP = 1 then
        undefine m[e];
      else
        m[e] := false;
      end;
    elsif FIX_LOOKUP = 1 & table[e].state != EntryParked then
      undefine m[e];
    else
      m[e] := table[e].word = w;
    end;
  end;
end;

procedure forget(e: Entry);
begin
  if FIX_LOOKUP = 1 then
    for b: Agent do
      if looking(b) then
        undefine request[b].match[e];
      end;
    end;
    if cancel_state != CancelIdle & !cancel_all then
      undefine cancel_match[e];
    end;
  end;
end;

-- Agent side of an answer

procedure answer(a: Agent; s: Status);
begin
  switch agent[a]
  case AgentAcquiring:
    if s = StatusDone then
      agent[a] := AgentHolding;
    else
      agent[a] := AgentIdle;
    end;
  case AgentReleasing:
    assert s = StatusDone | quarantined[a] "holder's release refused";
    agent[a] := AgentIdle;
  case AgentRecovering, AgentArriving:
    agent[a] := AgentIdle;
  else
    error "answer without a request";
  end;
  if quarantined[a] then
    agent[a] := AgentIdle;
  end;
  undefine request[a];
  request[a].stage := StageNone;
end;

-- Table writes, all made in the execute stage

procedure make_ready(e: Entry; s: Status);
begin
  table[e].state := EntryReady;
  table[e].status := s;
  undefine table[e].holder;
  undefine table[e].generation;
  forget(e);
end;

procedure free_entry(e: Entry);
begin
  undefine table[e];
  table[e].state := EntryFree;
  for f: Entry do
    if table[f].state != EntryFree then
      undefine table[f].after[e];
    end;
  end;
end;

-- A park rewrites its entry's bit in every lookup slot and in a pending
-- cancel, so that each compare stays exact until it is used.
procedure park(a: Agent; w: Word; e: Entry);
begin
  assert table[e].state = EntryFree "park into a taken entry";
  if freed[e] then
    cover "park into the entry egress freed a cycle before" true;
  end;
  table[e].state := EntryParked;
  table[e].word := w;
  table[e].agent := a;
  undefine table[e].status;
  if w = WordLock then
    table[e].holder := lock_holder;
    undefine table[e].generation;
  else
    table[e].generation := barrier_generation;
    undefine table[e].holder;
  end;
  for f: Entry do
    if f = e then
      undefine table[e].after[f];
    elsif table[f].state != EntryFree then
      table[e].after[f] := true;
      table[f].after[e] := false;
    else
      undefine table[e].after[f];
    end;
  end;

  undefine request[a].match;
  request[a].stage := StageParked;
  request[a].entry := e;

  for b: Agent do
    if looking(b) then
      if word_of(b) = w then
        cover "park while a lookup of its word waits" true;
        if request[b].stage = StageLooking then
          cover "park in the cycle of a lookup of its word" true;
        end;
      end;
      if FIX_LOOKUP = 1 then
        request[b].match[e] := word_of(b) = w;
      end;
    end;
  end;
  if cancel_state != CancelIdle & !cancel_all then
    if cancel_word = w then
      cover "park while a cancel of its word waits" true;
    end;
    if FIX_LOOKUP = 1 then
      cancel_match[e] := cancel_word = w;
    end;
  end;
end;

-- With the fix a free entry holds nothing that is read, so taking the first
-- one loses no case.
procedure park_or_refuse(a: Agent; w: Word);
var found: boolean; free: Entry;
begin
  found := false;
  for e: Entry do
    if !found & table[e].state = EntryFree then
      found := true;
      free := e;
    end;
  end;
  if found then
    if w = WordLock then
      cover "acquire parks" true;
    else
      cover "barrier arrival parks" true;
    end;
    park(a, w, free);
  else
    if w = WordLock then
      cover "acquire not queued" true;
    else
      cover "barrier arrival not queued" true;
    end;
    answer(a, StatusNotQueued);
  end;
end;

procedure hand_over(m: EntrySet; e: Entry);
begin
  assert table[e].word = WordLock "handover to a waiter of another word";
  assert !quarantined[table[e].agent] "done answer for a quarantined waiter";
  assert !exists f: Entry do
           f != e & table[f].state = EntryParked & table[f].word = WordLock &
           table[e].after[f]
         end "lock handed over out of park order";
  if cancel_state != CancelIdle then
    if cancel_all | cancel_word = WordLock then
      cover "handover while a cancel of the lock waits" true;
    end;
  end;
  lock_held := true;
  lock_holder := table[e].agent;
  make_ready(e, StatusDone);
  for f: Entry do
    if waiter(m, f) then
      table[f].holder := lock_holder;
    end;
  end;
end;

-- Quarantine removal. A request that read the mask from before the quarantine
-- can park in the window, so every clock of it removes again what was parked.
procedure quarantine_removal(a: Agent; lagged: boolean);
begin
  for e: Entry do
    if table[e].state = EntryParked then
      if table[e].agent = a then
        if lagged then
          cover "park on the mask from before a quarantine removed" true;
        else
          cover "quarantine removes the agent's waiter" true;
        end;
        make_ready(e, StatusError);
      elsif FIX_HOLDER = 1 & table[e].word = WordLock & table[e].holder = a then
        if lagged then
          cover "park behind a holder on the mask from before its quarantine poisoned" true;
        else
          cover "holder's quarantine poisons a waiter" true;
        end;
        make_ready(e, StatusPoisoned);
      end;
    end;
  end;
end;

-- Execute stage: the reduce of head and waiter flag reads the lookup slot
-- and the table as they stand after this cycle's cancel and quarantine.

procedure execute(w: Word; lag: Lag);
var a: Agent; m: EntrySet; waiting: boolean; head: Entry; woken: EntryCount;
begin
  a := line[w].agent[0];
  line_pop(w);
  assert request[a].stage = StageLooked "request executes without its lookup";
  m := request[a].match;

  waiting := false;
  for e: Entry do
    if head_of(m, e) then
      waiting := true;
      head := e;
    end;
  end;

  if seen_quarantined(a, lag) then
    cover "request of a quarantined agent executes" true;
    answer(a, StatusError);
    return;
  end;

  switch agent[a]
  case AgentAcquiring:
    if !lock_held then
      if waiting then
        hand_over(m, head);
        park_or_refuse(a, w);
      else
        cover "lock taken at once" true;
        lock_held := true;
        lock_holder := a;
        answer(a, StatusDone);
      end;
    elsif seen_quarantined(lock_holder, lag) then
      cover "acquire of a quarantined holder's lock" true;
      answer(a, StatusPoisoned);
    else
      cover "acquire of a held lock" true;
      park_or_refuse(a, w);
    end;

  case AgentReleasing, AgentRecovering:
    if lock_held & (lock_holder = a | seen_quarantined(lock_holder, lag)) then
      if lock_holder != a then
        cover "release of a quarantined holder's lock" true;
      end;
      if waiting then
        cover "release hands over" true;
        hand_over(m, head);
      else
        lock_held := false;
        undefine lock_holder;
      end;
      answer(a, StatusDone);
    elsif !lock_held & waiting then
      hand_over(m, head);
      answer(a, StatusError);
    else
      cover "release error" true;
      answer(a, StatusError);
    end;

  case AgentArriving:
    if barrier_count + 1 < participants then
      barrier_count := barrier_count + 1;
      park_or_refuse(a, w);
    else
      woken := 0;
      for e: Entry do
        if waiter(m, e) then
          assert table[e].word = WordBarrier "barrier wakes a waiter of another word";
          assert table[e].generation = barrier_generation
            "barrier wakes a waiter of an earlier generation";
          assert !quarantined[table[e].agent] "done answer for a quarantined waiter";
          make_ready(e, StatusDone);
          woken := woken + 1;
        end;
      end;
      assert barrier_parked() = 0 "barrier completion leaves a waiter parked";
      cover "barrier completes" true;
      if woken = 2 then
        cover "barrier completion wakes two waiters" true;
      end;
      barrier_count := 0;
      barrier_generation := !barrier_generation;
      answer(a, StatusDone);
    end;
  else
    error "request of an agent that sent none";
  end;
end;

-- Egress takes the answer at the wake queue's output, and its entry is
-- free from the next cycle.
procedure egress_take();
var e: Entry; a: Agent;
begin
  e := offer;
  a := table[e].agent;
  assert table[e].state = EntryReady "wake queue offers an entry with no answer";
  if table[e].status = StatusDone then
    assert !exists f: Entry do
             f != e & table[f].state = EntryReady & table[f].status = StatusDone &
             table[f].word = table[e].word & table[e].after[f]
           end "done answer sent ahead of an older one of its word";
  end;
  assert request[a].stage = StageParked "answer for an agent that is not parked";
  assert request[a].entry = e "answer from another agent's entry";
  answer(a, table[e].status);
  free_entry(e);
  freed[e] := true;
  offer_valid := false;
  undefine offer;
end;

procedure clock(execute_word: boolean; w: Word; lag: Lag; take: boolean);
begin
  if execute_word then
    if quarantined[line[w].agent[0]] & !seen_quarantined(line[w].agent[0], lag) then
      cover "request of a quarantined agent executes on the mask from before" true;
    end;
    execute(w, lag);
  end;
  for a: Agent do
    if quarantine_age[a] > 0 & FIX_QUARANTINE_COVER = 1 then
      quarantine_removal(a, true);
    end;
  end;
  for e: Entry do
    freed[e] := false;
  end;

  if take then
    egress_take();
  elsif offer_valid then
    cover "egress stalls an answer" true;
  end;

  -- oldest ready entry, offered from the next cycle
  if !offer_valid then
    for e: Entry do
      if table[e].state = EntryReady &
         !exists f: Entry do f != e & table[f].state = EntryReady & table[e].after[f] end then
        offer_valid := true;
        offer := e;
      end;
    end;
  end;

  for a: Agent do
    if request[a].stage = StageLooking then
      request[a].stage := StageLooked;
    end;
  end;
  if cancel_state = CancelLooking then
    cancel_state := CancelPending;
  end;
  -- A request that has not made its lookup by now executes after the
  -- window, so the window is closed once no request that made one can miss
  -- the quarantine. That keeps the states few.
  for a: Agent do
    if quarantine_age[a] > 0 then
      quarantine_age[a] := quarantine_age[a] - 1;
    end;
    if !window_open(a, false) then
      quarantine_age[a] := 0;
    end;
  end;
end;

procedure send(a: Agent; s: AgentState);
begin
  agent[a] := s;
  request[a].stage := StageQueued;
  line_push(word_of(a), a);
end;

ruleset n: Participants do
  startstate "reset"
  begin
    for a: Agent do
      agent[a] := AgentIdle;
      undefine request[a];
      request[a].stage := StageNone;
      quarantined[a] := false;
      quarantine_age[a] := 0;
    end;
    for w: Word do
      undefine line[w];
      line[w].length := 0;
    end;
    for e: Entry do
      undefine table[e];
      table[e].state := EntryFree;
      freed[e] := false;
    end;
    offer_valid := false;
    undefine offer;
    lock_held := false;
    undefine lock_holder;
    barrier_count := 0;
    barrier_generation := false;
    participants := n;
    cancel_state := CancelIdle;
    undefine cancel_all;
    undefine cancel_word;
    undefine cancel_match;
    draining := false;
  end;
end;

-- Agents

ruleset a: Agent do
  rule "LockAcquire sent"
    !draining & !quarantined[a] & agent[a] = AgentIdle
  ==>
  begin
    send(a, AgentAcquiring);
  end;

  rule "holder sends LockRelease"
    !quarantined[a] & agent[a] = AgentHolding
  ==>
  begin
    send(a, AgentReleasing);
  end;

  -- After a poisoned answer software may free the lock of a quarantined holder.
  rule "LockRelease sent for a quarantined holder"
    !draining & !quarantined[a] & agent[a] = AgentIdle &
    lock_held & quarantined[lock_holder]
  ==>
  begin
    send(a, AgentRecovering);
  end;

  -- Once traffic stops, agents still arrive to finish a generation.
  rule "BarrierArrive sent"
    !quarantined[a] & agent[a] = AgentIdle & (!draining | barrier_count > 0)
  ==>
  begin
    send(a, AgentArriving);
  end;

  rule "lookup made"
    request[a].stage = StageQueued
  ==>
  begin
    request[a].stage := StageLooking;
    compare(word_of(a), request[a].match);
  end;

  -- The window opens only while a request that can miss the quarantine is on
  -- its way. A request sent later does the same in another order of the
  -- events.
  rule "agent quarantined"
    USE_QUARANTINE = 1 & !draining & !quarantined[a]
  ==>
  begin
    quarantined[a] := true;
    if window_open(a, true) then
      quarantine_age[a] := QUARANTINE_LAG;
    end;
    if agent[a] = AgentHolding then
      agent[a] := AgentIdle;
    end;
    if handed_over(a) then
      cover "new holder quarantined with its answer queued" true;
    end;
    quarantine_removal(a, false);
  end;
end;

-- Cancel

ruleset w: Word do
  rule "cancel of one word written"
    USE_CANCEL = 1 & !draining & cancel_state = CancelIdle
  ==>
  begin
    cancel_state := CancelLooking;
    cancel_all := false;
    cancel_word := w;
    compare(w, cancel_match);
  end;
end;

rule "cancel of every word written"
  USE_CANCEL = 1 & !draining & cancel_state = CancelIdle
==>
begin
  cancel_state := CancelLooking;
  cancel_all := true;
end;

-- With N at 3 and a participant quarantined, the others wait for good, so
-- software cancels the barrier. It does so only once every agent that is
-- not quarantined waits there.
rule "stuck barrier cancelled"
  USE_CANCEL = 1 & draining & cancel_state = CancelIdle &
  exists e: Entry do table[e].state = EntryParked & table[e].word = WordBarrier end &
  forall a: Agent do quarantined[a] | parked_on(a, WordBarrier) end
==>
begin
  cover "stuck barrier cancelled" true;
  cancel_state := CancelLooking;
  cancel_all := false;
  cancel_word := WordBarrier;
  compare(WordBarrier, cancel_match);
end;

rule "cancel takes effect"
  cancel_state = CancelPending
==>
begin
  for e: Entry do
    if table[e].state = EntryParked then
      if cancel_all | cancel_match[e] then
        if cancel_all then
          cover "cancel of every word removes a waiter" true;
        else
          assert table[e].word = cancel_word "cancel removes a waiter of another word";
          cover "cancel removes a waiter" true;
        end;
        make_ready(e, StatusError);
      end;
    end;
  end;
  cancel_state := CancelIdle;
  undefine cancel_all;
  undefine cancel_word;
  undefine cancel_match;
end;

-- Clock: at most one request executes, and egress may take the answer
-- offered by the wake queue.

-- An execute may read a mask lag clocks old, which only matters inside a
-- quarantine's window.
ruleset w: Word; lag: Lag; take: boolean do
  rule "clock with an execute"
    line[w].length > 0 & request[line[w].agent[0]].stage = StageLooked &
    (take -> offer_valid) &
    (lag = 0 | exists a: Agent do quarantine_age[a] + lag > QUARANTINE_LAG end)
  ==>
  begin
    clock(true, w, lag, take);
  end;
end;

ruleset take: boolean do
  rule "clock"
    busy() & (take -> offer_valid)
  ==>
  begin
    clock(false, WordLock, 0, take);
  end;
end;

-- New requests stop so that the liveness check sees no help from later
-- traffic. Holders still release and barriers still fill.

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

invariant "one holder of the lock"
  forall a: Agent do forall b: Agent do
    (!quarantined[a] & !quarantined[b] & holds(a) & holds(b)) -> a = b
  end end;

invariant "lock word names the agent that holds it"
  forall a: Agent do
    !quarantined[a] ->
      ((holds(a) | handed_over(a)) = (lock_held & lock_holder = a))
  end;

invariant "lock waiter parked behind a holder that will release"
  forall e: Entry do
    (table[e].state = EntryParked & table[e].word = WordLock) ->
      (lock_held & !quarantined[lock_holder] & table[e].holder = lock_holder)
  end;

invariant "barrier waiter parked in the current generation"
  forall e: Entry do
    (table[e].state = EntryParked & table[e].word = WordBarrier) ->
      table[e].generation = barrier_generation
  end;

invariant "barrier count covers its waiters"
  barrier_parked() <= barrier_count;

invariant "every taken entry belongs to its agent's request"
  forall e: Entry do
    table[e].state != EntryFree ->
      (request[table[e].agent].stage = StageParked &
       request[table[e].agent].entry = e)
  end;

invariant "every parked request has its entry"
  forall a: Agent do
    request[a].stage = StageParked ->
      (table[request[a].entry].state != EntryFree &
       table[request[a].entry].agent = a)
  end;

invariant "wake queue offers a ready entry"
  offer_valid -> table[offer].state = EntryReady;

liveness "every waiter is answered"
  draining & quiet();
