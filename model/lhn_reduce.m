-- latacunga-hn line reductions at home, at message level

const
  AGENT_COUNT: 2;
  LINE_COUNT: 2;
  SLOT_COUNT: 1;
  TRACKER_COUNT: 2;
  USE_WRITE: 1;
  USE_ATOMIC: 1;
  USE_POISON: 1;
  USE_QUARANTINE: 1;
  DRAIN_CHECK: 1;

  -- Review fixes. Setting one to 0 brings back the rule that the fix replaced.
  -- FIX_VICTIM_LEFT: the DBID of a head reduction waits for its victim to leave.
  -- FIX_VICTIM_ABSENT: a line chosen as a victim counts as not in the cache.
  -- FIX_POISON_PIN: a poisoned line stays in its slot until its last pin ends.
  FIX_VICTIM_LEFT: 1;
  FIX_VICTIM_ABSENT: 1;
  FIX_POISON_PIN: 1;

type
  Agent: scalarset(AGENT_COUNT);
  Line: scalarset(LINE_COUNT);
  Slot: scalarset(SLOT_COUNT);
  Tracker: scalarset(TRACKER_COUNT);
  ChainIndex: 0..TRACKER_COUNT-1;
  ChainLength: 0..TRACKER_COUNT;
  Ticket: 0..TRACKER_COUNT;
  Beats: 0..2;

  Opcode: enum {ReadShared, WriteNoSnp, Atomic, ReduceLine};
  AgentPhase: enum {AgentIdle, AgentSent, AgentWait, AgentData, AgentAck};
  Status: enum {StatusOk, StatusPoisoned};

  -- Wait: in its line's chain, nothing done yet
  -- Snoop: head, invalidations out
  -- Install: head atomic or reduction, line merged, waiting for a slot
  -- Installed: head reduction, line installed, DBID not yet sent
  -- Data: reduction with its DBID, operand beats coming
  -- Queued: in the op queue
  -- Ack: read data sent, CompAck awaited
  -- Victim: only a victim line left in the buffer
  -- Abandoned: reduction of a quarantined requester, in its chain or queue
  TrackerPhase: enum {TrackerFree, TrackerWait, TrackerSnoop, TrackerInstall,
                      TrackerInstalled, TrackerData, TrackerQueued, TrackerAck,
                      TrackerVictim, TrackerAbandoned};

  AgentEntry: record
    phase: AgentPhase;
    op: Opcode;
    line: Line;
    home: Tracker;
    copy: array [Line] of boolean;
    fresh: array [Line] of boolean;
  end;

  -- fresh: holds the last write of its line in home order
  SlotEntry: record
    valid: boolean;
    line: Line;
    fresh: boolean;
    poison: boolean;
    victim: boolean;
    flushing: boolean;
  end;

  -- The line buffer holds the merged line, then a victim on its way to
  -- memory, then the operand.
  TrackerEntry: record
    phase: TrackerPhase;
    owner: Agent;
    line: Line;
    op: Opcode;
    ticket: Ticket;
    pending: array [Agent] of boolean;
    slot: Slot;
    merged_fresh: boolean;
    victim_slot: Slot;
    buffer_victim: boolean;
    victim_line: Line;
    victim_fresh: boolean;
    victim_poison: boolean;
    beats: Beats;
  end;

  Chain: record
    length: ChainLength;
    entry: array [ChainIndex] of Tracker;
  end;

  Queue: record
    length: ChainLength;
    entry: array [ChainIndex] of Tracker;
  end;

var
  agent: array [Agent] of AgentEntry;
  invalidate: array [Agent] of array [Line] of boolean;
  inv_ack: array [Agent] of array [Line] of boolean;
  tracker: array [Tracker] of TrackerEntry;
  chain: array [Line] of Chain;
  queue: Queue;
  slot: array [Slot] of SlotEntry;
  present: array [Line] of array [Agent] of boolean;
  dir_victim: array [Line] of boolean;
  victim_pending: array [Line] of array [Agent] of boolean;
  mem_fresh: array [Line] of boolean;
  mem_poison: array [Line] of boolean;
  next_ticket: array [Line] of Ticket;
  draining: boolean;

-- Helpers

function busy(t: Tracker): boolean;
begin
  return tracker[t].phase != TrackerFree;
end;

function is_reduce_or_atomic(op: Opcode): boolean;
begin
  return op = Atomic | op = ReduceLine;
end;

-- A reduction pins its line from its DBID decision (a head reduction from
-- its install) until it executes or ends.
function pinned(t: Tracker): boolean;
begin
  return busy(t) & tracker[t].op = ReduceLine &
         (tracker[t].phase = TrackerInstalled | tracker[t].phase = TrackerData |
          tracker[t].phase = TrackerQueued | tracker[t].phase = TrackerAbandoned);
end;

function slot_pinned(s: Slot): boolean;
begin
  return exists t: Tracker do pinned(t) & tracker[t].slot = s end;
end;

function slot_queued(s: Slot): boolean;
begin
  return exists i: ChainIndex do
    i < queue.length & tracker[queue.entry[i]].slot = s end;
end;

function any_pending(t: Tracker): boolean;
begin
  return exists a: Agent do tracker[t].pending[a] end;
end;

function in_slot(l: Line): boolean;
begin
  return exists s: Slot do slot[s].valid & slot[s].line = l end;
end;

function in_buffer(l: Line): boolean;
begin
  return exists t: Tracker do
    busy(t) & tracker[t].buffer_victim & tracker[t].victim_line = l end;
end;

-- A slot that can take new work: valid and not leaving
function slot_open(s: Slot): boolean;
begin
  return slot[s].valid & !slot[s].flushing & !slot[s].poison & !slot[s].victim;
end;

-- Before the fix the DBID decision saw a victim's tag as still valid.
function slot_dbid(s: Slot): boolean;
begin
  return slot_open(s) |
         (FIX_VICTIM_ABSENT = 0 & slot[s].valid & slot[s].victim & !slot[s].poison);
end;

-- A poisoned line held for its pins still takes the ops that reach it.
function slot_held(s: Slot): boolean;
begin
  return slot[s].valid & slot[s].poison & !slot[s].victim & !slot[s].flushing;
end;

function line_held(l: Line): boolean;
begin
  return exists s: Slot do slot_held(s) & slot[s].line = l end;
end;

function line_open(l: Line): boolean;
begin
  return exists s: Slot do slot_open(s) & slot[s].line = l end;
end;

function is_head(t: Tracker): boolean;
begin
  if !busy(t) | chain[tracker[t].line].length = 0 then
    return false;
  end;
  return chain[tracker[t].line].entry[0] = t;
end;

-- Everything ahead of t on its line is an atomic or a reduction, and the
-- reductions ahead have their DBIDs, which are given in chain order.
function only_atomics_ahead(t: Tracker): boolean;
var l: Line; ahead: boolean; u: Tracker;
begin
  l := tracker[t].line;
  ahead := true;
  for i: ChainIndex do
    if i < chain[l].length then
      u := chain[l].entry[i];
      if u = t then
        ahead := false;
      elsif ahead then
        if !is_reduce_or_atomic(tracker[u].op) then
          return false;
        end;
        if tracker[u].op = ReduceLine & tracker[u].phase = TrackerWait then
          return false;
        end;
      end;
    end;
  end;
  return true;
end;

function quiet(): boolean;
begin
  return (forall a: Agent do agent[a].phase = AgentIdle end) &
         (forall t: Tracker do !busy(t) end);
end;

-- Line order and data

-- Every request takes effect (reads, writes, executes or ends) in ticket
-- order, and the tickets of a line shift down at each effect.
procedure take_effect(t: Tracker);
var l: Line;
begin
  l := tracker[t].line;
  assert tracker[t].ticket = 0 "line order broken";
  undefine tracker[t].ticket;
  for u: Tracker do
    if busy(u) & !isundefined(tracker[u].ticket) then
      if tracker[u].line = l then
        tracker[u].ticket := tracker[u].ticket - 1;
      end;
    end;
  end;
  next_ticket[l] := next_ticket[l] - 1;
end;

procedure stale_all(l: Line);
begin
  for a: Agent do
    if agent[a].copy[l] then
      agent[a].fresh[l] := false;
    end;
  end;
  for s: Slot do
    if slot[s].valid & slot[s].line = l then
      slot[s].fresh := false;
    end;
  end;
  for t: Tracker do
    if busy(t) & tracker[t].buffer_victim & tracker[t].victim_line = l then
      tracker[t].victim_fresh := false;
    end;
  end;
  mem_fresh[l] := false;
end;

-- Tracker bookkeeping

procedure free_tracker(t: Tracker);
begin
  undefine tracker[t];
  tracker[t].phase := TrackerFree;
  tracker[t].buffer_victim := false;
end;

procedure leave_chain(t: Tracker);
var l: Line; found: boolean;
begin
  l := tracker[t].line;
  found := false;
  for i: ChainIndex do
    if i < chain[l].length then
      if chain[l].entry[i] = t then
        found := true;
      end;
      if found & i + 1 < chain[l].length then
        chain[l].entry[i] := chain[l].entry[i + 1];
      end;
    end;
  end;
  assert found "tracker not in its chain";
  chain[l].length := chain[l].length - 1;
  undefine chain[l].entry[chain[l].length];
end;

procedure leave_queue();
begin
  for i: ChainIndex do
    if i + 1 < queue.length then
      queue.entry[i] := queue.entry[i + 1];
    end;
  end;
  queue.length := queue.length - 1;
  undefine queue.entry[queue.length];
end;

procedure join_queue(t: Tracker);
begin
  leave_chain(t);
  queue.entry[queue.length] := t;
  queue.length := queue.length + 1;
  tracker[t].phase := TrackerQueued;
end;

-- Responses reach the agent at once.

procedure send_comp(t: Tracker; status: Status);
var a: Agent;
begin
  a := tracker[t].owner;
  assert !any_pending(t) "completion before the last invalidation ack";
  assert agent[a].phase = AgentWait | agent[a].phase = AgentData
    "second completion for one request";
  assert agent[a].line = tracker[t].line & agent[a].home = t
    "completion for another request";
  if agent[a].op = ReduceLine & status = StatusOk then
    assert agent[a].phase = AgentData "reduction completed without its data";
  end;
  agent[a].phase := AgentIdle;
  undefine agent[a].op;
  undefine agent[a].line;
  undefine agent[a].home;
end;

procedure send_dbid(t: Tracker);
var a: Agent;
begin
  a := tracker[t].owner;
  assert agent[a].phase = AgentWait & agent[a].op = ReduceLine
    "second data-buffer ID";
  agent[a].phase := AgentData;
  tracker[t].beats := 0;
  tracker[t].phase := TrackerData;
end;

-- Start state

startstate "reset"
begin
  undefine agent;
  for a: Agent do
    agent[a].phase := AgentIdle;
    for l: Line do
      agent[a].copy[l] := false;
      invalidate[a][l] := false;
      inv_ack[a][l] := false;
    end;
  end;
  undefine tracker;
  for t: Tracker do
    free_tracker(t);
  end;
  undefine chain;
  undefine queue;
  queue.length := 0;
  for l: Line do
    chain[l].length := 0;
    dir_victim[l] := false;
    for a: Agent do
      present[l][a] := false;
      victim_pending[l][a] := false;
    end;
    mem_fresh[l] := true;
    mem_poison[l] := false;
    next_ticket[l] := 0;
  end;
  undefine slot;
  for s: Slot do
    slot[s].valid := false;
  end;
  draining := false;
end;

-- Agents

ruleset a: Agent; l: Line; op: Opcode do
  rule "agent sends request"
    !draining & agent[a].phase = AgentIdle &
    (op = ReadShared -> !agent[a].copy[l]) &
    (op = WriteNoSnp -> USE_WRITE = 1) &
    (op = Atomic -> USE_ATOMIC = 1)
  ==>
  begin
    agent[a].phase := AgentSent;
    agent[a].op := op;
    agent[a].line := l;
  end;
end;

ruleset a: Agent do
  rule "agent sends operand beat"
    agent[a].phase = AgentData & tracker[agent[a].home].phase = TrackerData &
    tracker[agent[a].home].beats < 2
  ==>
  var t: Tracker;
  begin
    t := agent[a].home;
    assert !tracker[t].buffer_victim "operand overwrote a victim in the buffer";
    tracker[t].beats := tracker[t].beats + 1;
    if exists u: Tracker do tracker[u].phase = TrackerInstall end &
       forall v: Slot do slot[v].valid & slot_pinned(v) end then
      cover "install waits on every slot pinned" true;
    end;
  end;

  rule "agent sends CompAck"
    agent[a].phase = AgentAck
  ==>
  var t: Tracker;
  begin
    t := agent[a].home;
    assert tracker[t].phase = TrackerAck "unexpected CompAck";
    agent[a].phase := AgentIdle;
    undefine agent[a].op;
    undefine agent[a].line;
    undefine agent[a].home;
    leave_chain(t);
    free_tracker(t);
  end;

  -- The quarantine ends the agent's part in the request, and the model lets
  -- the agent start again as if it had been released at once.
  rule "requester quarantined while its data is awaited"
    USE_QUARANTINE = 1 & !draining & agent[a].phase = AgentData &
    tracker[agent[a].home].phase = TrackerData & tracker[agent[a].home].beats < 2
  ==>
  var t: Tracker;
  begin
    cover "requester quarantined while its data is awaited" true;
    t := agent[a].home;
    if tracker[t].beats > 0 then
      cover "quarantine after the first operand beat" true;
    end;
    tracker[t].phase := TrackerAbandoned;
    undefine tracker[t].beats;
    agent[a].phase := AgentIdle;
    undefine agent[a].op;
    undefine agent[a].line;
    undefine agent[a].home;
  end;

  ruleset l: Line do
    rule "agent answers invalidate"
      invalidate[a][l]
    ==>
    begin
      invalidate[a][l] := false;
      agent[a].copy[l] := false;
      undefine agent[a].fresh[l];
      assert !inv_ack[a][l] "second invalidation ack in flight";
      inv_ack[a][l] := true;
    end;
  end;
end;

-- Home: ingress

ruleset a: Agent; t: Tracker do
  rule "home accepts request"
    agent[a].phase = AgentSent & tracker[t].phase = TrackerFree
  ==>
  var l: Line;
  begin
    l := agent[a].line;
    tracker[t].phase := TrackerWait;
    tracker[t].owner := a;
    tracker[t].line := l;
    tracker[t].op := agent[a].op;
    tracker[t].ticket := next_ticket[l];
    next_ticket[l] := next_ticket[l] + 1;
    for b: Agent do
      tracker[t].pending[b] := false;
    end;
    tracker[t].buffer_victim := false;
    chain[l].entry[chain[l].length] := t;
    chain[l].length := chain[l].length + 1;
    agent[a].phase := AgentWait;
    agent[a].home := t;
    if tracker[t].op = ReduceLine then
      if dir_victim[l] then
        cover "reduction waits behind a directory victim" true;
      end;
      for s: Slot do
        if slot[s].valid & slot[s].line = l then
          if slot[s].victim then
            cover "reduction arrives on a line chosen as a victim" true;
          end;
          if slot[s].flushing then
            cover "reduction arrives on a line being flushed" true;
          end;
        end;
      end;
    end;
  end;
end;

-- Home: chained requests on a line in the atomic line cache

ruleset t: Tracker do
  -- checked at acceptance, at wake-up and at install alike
  rule "reduction gets its DBID"
    tracker[t].phase = TrackerWait & tracker[t].op = ReduceLine &
    (exists s: Slot do slot_dbid(s) & slot[s].line = tracker[t].line end) &
    only_atomics_ahead(t)
  ==>
  var l: Line;
  begin
    l := tracker[t].line;
    if !is_head(t) then
      cover "chained reduction gets its DBID" true;
    end;
    if exists u: Tracker do busy(u) & tracker[u].line = l & u != t &
                            tracker[u].op = ReduceLine end then
      cover "reduction meets another reduction" true;
    end;
    for s: Slot do
      if slot_dbid(s) & slot[s].line = l then
        tracker[t].slot := s;
      end;
    end;
    send_dbid(t);
  end;

  rule "reduction joins the op queue"
    tracker[t].phase = TrackerData & tracker[t].beats = 2 & is_head(t)
  ==>
  begin
    undefine tracker[t].beats;
    join_queue(t);
  end;

  rule "atomic joins the op queue"
    tracker[t].phase = TrackerWait & tracker[t].op = Atomic & is_head(t) &
    (line_open(tracker[t].line) | (FIX_POISON_PIN = 1 & line_held(tracker[t].line)))
  ==>
  begin
    cover "atomic hits the line cache" true;
    for s: Slot do
      if (slot_open(s) | slot_held(s)) & slot[s].line = tracker[t].line then
        tracker[t].slot := s;
      end;
    end;
    join_queue(t);
  end;

  -- A reduction of a quarantined requester still joins the op queue in line
  -- order, and leaves it without writing.
  rule "abandoned reduction joins the op queue"
    tracker[t].phase = TrackerAbandoned & is_head(t)
  ==>
  begin
    join_queue(t);
    tracker[t].phase := TrackerAbandoned;
  end;
end;

-- Home: line heads

ruleset t: Tracker do
  -- A plain request drains the line's queued ops, writes the line to memory
  -- and drops it.
  rule "plain request flushes the line cache"
    tracker[t].phase = TrackerWait & !is_reduce_or_atomic(tracker[t].op) &
    is_head(t) & line_open(tracker[t].line)
  ==>
  begin
    for s: Slot do
      if slot_open(s) & slot[s].line = tracker[t].line then
        slot[s].flushing := true;
        if slot_queued(s) then
          cover "plain request drains queued ops" true;
        end;
        if exists u: Tracker do
             busy(u) & tracker[u].op = ReduceLine & tracker[u].line = tracker[t].line
           end then
          cover "reduction meets a plain request" true;
        end;
      end;
    end;
  end;

  -- A head waits while its line is still in a slot or a victim buffer.
  rule "head looks up"
    tracker[t].phase = TrackerWait & is_head(t) & !dir_victim[tracker[t].line] &
    !in_slot(tracker[t].line) & !in_buffer(tracker[t].line)
  ==>
  var l: Line; r: Agent;
  begin
    l := tracker[t].line;
    r := tracker[t].owner;
    if tracker[t].op = ReadShared then
      assert mem_fresh[l] "read returns stale data";
      take_effect(t);
      if mem_poison[l] then
        cover "read returns poisoned data" true;
      end;
      present[l][r] := true;
      agent[r].copy[l] := true;
      agent[r].fresh[l] := mem_fresh[l];
      agent[r].phase := AgentAck;
      tracker[t].phase := TrackerAck;
    else
      for b: Agent do
        if present[l][b] then
          tracker[t].pending[b] := true;
          invalidate[b][l] := true;
          present[l][b] := false;
        end;
      end;
      tracker[t].phase := TrackerSnoop;
    end;
  end;

  -- memory read and merge once every ack is in
  rule "head takes its line"
    tracker[t].phase = TrackerSnoop & !any_pending(t)
  ==>
  var l: Line;
  begin
    l := tracker[t].line;
    if tracker[t].op = WriteNoSnp then
      take_effect(t);
      stale_all(l);
      mem_fresh[l] := true;
      mem_poison[l] := false;
      send_comp(t, StatusOk);
      leave_chain(t);
      free_tracker(t);
    elsif mem_poison[l] then
      cover "atomic or reduction on a poisoned line" true;
      take_effect(t);
      send_comp(t, StatusPoisoned);
      leave_chain(t);
      free_tracker(t);
    else
      tracker[t].merged_fresh := mem_fresh[l];
      tracker[t].phase := TrackerInstall;
    end;
  end;
end;

ruleset t: Tracker; a: Agent do
  rule "home takes invalidation ack"
    tracker[t].phase = TrackerSnoop & tracker[t].pending[a] & inv_ack[a][tracker[t].line]
  ==>
  begin
    inv_ack[a][tracker[t].line] := false;
    tracker[t].pending[a] := false;
  end;
end;

-- Directory victim entry, the head of its line until its acks are in

ruleset l: Line do
  rule "directory evicts line"
    !dir_victim[l] & chain[l].length = 0 & exists a: Agent do present[l][a] end
  ==>
  begin
    dir_victim[l] := true;
    for a: Agent do
      if present[l][a] then
        victim_pending[l][a] := true;
        invalidate[a][l] := true;
        present[l][a] := false;
      end;
    end;
  end;

  rule "directory victim finishes"
    dir_victim[l] & !exists a: Agent do victim_pending[l][a] end
  ==>
  begin
    dir_victim[l] := false;
  end;

  ruleset a: Agent do
    rule "directory victim takes invalidation ack"
      victim_pending[l][a] & inv_ack[a][l]
    ==>
    begin
      inv_ack[a][l] := false;
      victim_pending[l][a] := false;
    end;
  end;
end;

-- Home: install

ruleset t: Tracker; s: Slot do
  rule "install chooses a victim"
    tracker[t].phase = TrackerInstall & isundefined(tracker[t].victim_slot) &
    (forall v: Slot do slot[v].valid end) &
    slot[s].valid & !slot[s].victim & !slot[s].flushing & !slot[s].poison &
    !slot_pinned(s) & !slot_queued(s)
  ==>
  begin
    slot[s].victim := true;
    tracker[t].victim_slot := s;
  end;

  rule "install takes a slot"
    tracker[t].phase = TrackerInstall &
    ((!slot[s].valid & isundefined(tracker[t].victim_slot)) |
     (!isundefined(tracker[t].victim_slot) & tracker[t].victim_slot = s))
  ==>
  var l: Line;
  begin
    l := tracker[t].line;
    if slot[s].valid then
      cover "reduction or atomic install evicts a line" true;
      if tracker[t].op = ReduceLine then
        cover "reduction meets an eviction" true;
      end;
      assert !slot_pinned(s) "pinned line left the line cache";
      assert !slot_queued(s) "victim left with ops queued";
      tracker[t].buffer_victim := true;
      tracker[t].victim_line := slot[s].line;
      tracker[t].victim_fresh := slot[s].fresh;
      tracker[t].victim_poison := slot[s].poison;
    end;
    undefine tracker[t].victim_slot;
    slot[s].valid := true;
    slot[s].line := l;
    slot[s].fresh := tracker[t].merged_fresh;
    slot[s].poison := false;
    slot[s].victim := false;
    slot[s].flushing := false;
    undefine tracker[t].merged_fresh;
    tracker[t].slot := s;
    if tracker[t].op = Atomic then
      -- head atomic executes at install
      assert slot[s].fresh "atomic reads stale data";
      take_effect(t);
      stale_all(l);
      slot[s].fresh := true;
      send_comp(t, StatusOk);
      leave_chain(t);
      undefine tracker[t].slot;
      if tracker[t].buffer_victim then
        tracker[t].phase := TrackerVictim;
      else
        free_tracker(t);
      end;
    elsif FIX_VICTIM_LEFT = 1 & tracker[t].buffer_victim then
      tracker[t].phase := TrackerInstalled;
    else
      send_dbid(t);
    end;
  end;
end;

ruleset t: Tracker do
  -- AXI W may be held back, so the victim leaves at any later time.
  rule "victim leaves for memory"
    busy(t) & tracker[t].buffer_victim
  ==>
  var l: Line;
  begin
    l := tracker[t].victim_line;
    mem_fresh[l] := tracker[t].victim_fresh;
    mem_poison[l] := tracker[t].victim_poison;
    tracker[t].buffer_victim := false;
    undefine tracker[t].victim_line;
    undefine tracker[t].victim_fresh;
    undefine tracker[t].victim_poison;
    if tracker[t].phase = TrackerVictim then
      free_tracker(t);
    end;
  end;

  -- buffer masks and poison cleared with the DBID
  rule "head reduction sends its DBID"
    tracker[t].phase = TrackerInstalled & !tracker[t].buffer_victim &
    !slot[tracker[t].slot].poison
  ==>
  begin
    cover "head reduction DBID after its victim left" true;
    send_dbid(t);
  end;
end;

ruleset t: Tracker do
  rule "head reduction ends on its poisoned install"
    tracker[t].phase = TrackerInstalled & !tracker[t].buffer_victim &
    slot[tracker[t].slot].poison
  ==>
  begin
    cover "head reduction finds its install poisoned" true;
    take_effect(t);
    send_comp(t, StatusPoisoned);
    leave_chain(t);
    free_tracker(t);
  end;
end;

-- Atomic line cache

rule "line cache executes"
  queue.length > 0
==>
var t: Tracker; s: Slot; l: Line;
begin
  t := queue.entry[0];
  s := tracker[t].slot;
  l := tracker[t].line;
  assert slot[s].valid "operation executes on an empty slot";
  assert slot[s].line = l "operation executes on a line that is not its own";
  assert !slot[s].victim "operation executes on a victim";
  leave_queue();
  take_effect(t);
  if tracker[t].phase = TrackerAbandoned then
    cover "abandoned reduction leaves the op queue" true;
  elsif slot[s].poison then
    cover "operation completes poisoned on a held line" true;
    send_comp(t, StatusPoisoned);
  else
    assert slot[s].fresh "operation reads stale data";
    stale_all(l);
    slot[s].fresh := true;
    send_comp(t, StatusOk);
  end;
  free_tracker(t);
end;

ruleset s: Slot do
  rule "line cache drops flushed line"
    slot[s].valid & slot[s].flushing & !slot[s].victim & !slot_queued(s)
  ==>
  var l: Line;
  begin
    l := slot[s].line;
    assert !slot_pinned(s) "pinned line left the line cache";
    mem_fresh[l] := slot[s].fresh;
    mem_poison[l] := slot[s].poison;
    undefine slot[s];
    slot[s].valid := false;
  end;

  rule "uncorrectable error in the line cache"
    USE_POISON = 1 & !draining & slot[s].valid & !slot[s].poison
  ==>
  begin
    slot[s].poison := true;
    if slot_pinned(s) then
      cover "uncorrectable error on a pinned line" true;
    end;
  end;

  -- A poisoned line is written out poisoned once no op and no pin holds it.
  rule "line cache drops poisoned line"
    slot[s].valid & slot[s].poison & !slot[s].victim & !slot[s].flushing &
    !slot_queued(s) & (FIX_POISON_PIN = 0 | !slot_pinned(s))
  ==>
  var l: Line;
  begin
    l := slot[s].line;
    mem_fresh[l] := slot[s].fresh;
    mem_poison[l] := true;
    undefine slot[s];
    slot[s].valid := false;
  end;
end;

-- Traffic stops so that the liveness check sees no help from later requests.

rule "traffic stops"
  DRAIN_CHECK = 1 & !draining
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

invariant "no pinned line leaves the line cache"
  forall t: Tracker do
    pinned(t) ->
      (slot[tracker[t].slot].valid & slot[tracker[t].slot].line = tracker[t].line)
  end;

invariant "every cached copy holds the last write"
  forall a: Agent do forall l: Line do
    agent[a].copy[l] -> agent[a].fresh[l]
  end end;

invariant "presence covers every copy"
  forall a: Agent do forall l: Line do
    agent[a].copy[l] -> (present[l][a] | invalidate[a][l])
  end end;

invariant "a directory victim blocks its line"
  forall l: Line do dir_victim[l] ->
    forall t: Tracker do
      (busy(t) & tracker[t].line = l & tracker[t].phase != TrackerVictim) ->
        tracker[t].phase = TrackerWait
    end
  end;

invariant "line cache holds only lines without copies"
  forall s: Slot do forall a: Agent do
    slot[s].valid -> !present[slot[s].line][a]
  end end;

invariant "one slot per line"
  forall s: Slot do forall v: Slot do
    (s != v & slot[s].valid & slot[v].valid) -> slot[s].line != slot[v].line
  end end;

invariant "a line is never in a slot and a victim buffer at once"
  forall l: Line do !(in_slot(l) & in_buffer(l)) end;

liveness "every request completes"
  (draining | DRAIN_CHECK = 0) & quiet();
