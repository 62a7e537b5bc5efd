-- latacunga-hn home protocol at message level

const
  AGENT_COUNT: 3;
  LINE_COUNT: 1;
  TRACKER_COUNT: 3;
  WRITEBACK_RESERVE: 1;
  ATTEMPT_COUNT: 1;
  OWED_MAX: 2;
  REQUEST_LIMIT: 3;
  EVICT_FROM: 2;
  USE_READ_UNIQUE: 1;
  USE_CLEAN_UNIQUE: 1;
  USE_READ_NOSNP: 1;
  USE_WRITE_NOSNP: 1;
  USE_ATOMIC: 1;
  AGENT_REQUEST_LIMIT: 2;
  SILENT_DROP: 1;
  DRAIN_CHECK: 1;
  -- RETRY: 0 holds a request at ingress until it fits, in place of a Retry
  -- and a credited resend.
  RETRY: 1;

  -- Protocol fixes. Setting one to 0 brings back the rule that the fix replaced.
  FIX_WRITEBACK_SNOOP: 1;
  FIX_FORWARD_ACK: 1;
  FIX_OWNER_HOLD: 1;
  FIX_NOCOPY_WAIT: 1;
  FIX_FORWARD_REPEAT: 1;
  FIX_LOST_SNOOP: 1;
  FIX_FORWARD_SERVE: 1;
  FIX_STRAY_ANSWER: 1;
  FIX_SETTLE_WAIT: 1;

  -- Faults injected per run: snoop answers and first data beats dropped for
  -- parity, and answers from agents that the job did not snoop.
  LOSS_LIMIT: 0;
  STRAY_LIMIT: 0;
  -- ACK_BEFORE_TIMEOUT: 1 takes the last snoop timeout of a forward only once
  -- the line that the owner forwarded and the requester's CompAck are in, as
  -- for the agents' answers.
  ACK_BEFORE_TIMEOUT: 0;

  -- COMPACK_TABLE: 1 lets a line block wait for the CompAck of data or a
  -- Comp that the home sends, so the tracker can free first.
  -- LINE_BLOCK: 0 lets later requests act while a line block waits.
  -- FIX_COMPACK_ID: 0 gives a line block the tracker's home ID instead of
  -- its own.
  COMPACK_TABLE: 0;
  BLOCK_COUNT: 1;
  LINE_BLOCK: 1;
  FIX_COMPACK_ID: 1;

type
  Agent: scalarset(AGENT_COUNT);
  Line: scalarset(LINE_COUNT);
  Tracker: scalarset(TRACKER_COUNT);
  Block: scalarset(BLOCK_COUNT);
  Attempt: 0..ATTEMPT_COUNT-1;
  ChainIndex: 0..TRACKER_COUNT-1;
  ChainLength: 0..TRACKER_COUNT;
  TrackerCount: 0..TRACKER_COUNT;
  OwedCount: 0..OWED_MAX;
  LossCount: 0..LOSS_LIMIT;
  StrayCount: 0..STRAY_LIMIT;

  CacheState: enum {CacheI, CacheS, CacheE, CacheM};
  Opcode: enum {ReadShared, ReadUnique, CleanUnique, WriteBack, Evict,
                ReadNoSnp, WriteNoSnp, Atomic};
  RequestClass: enum {ClassRead, ClassWriteback};
  DirState: enum {DirI, DirS, DirO};
  RequestPhase: enum {PhaseIdle, PhaseSent, PhaseRetried, PhaseWriteSent};
  RequestKind: enum {ReqNone, ReqPlain, ReqCredit};
  ResponseKind: enum {RspNone, RspRetry, RspComp, RspCompDbid, RspDbid,
                      RspData, RspResult};
  UpKind: enum {UpNone, UpCompAck, UpWriteData};
  SnoopKind: enum {SnpNone, SnpInv, SnpRecall, SnpFwdShared, SnpFwdUnique};
  AnswerKind: enum {AnsNone, AnsInvAck, AnsNoCopy, AnsFwdDone, AnsData};
  TrackerState: enum {TrackerFree, TrackerHeld, TrackerBusy};
  BlockState: enum {BlockFree, BlockTaken, BlockWaiting};

  -- fresh: the copy holds the last write of its line in home order
  AgentLine: record
    cache: CacheState;
    fresh: boolean;
    op: Opcode;
    phase: RequestPhase;
    wb_held: boolean;
    wb_fresh: boolean;
  end;

  -- A home ID names either a tracker (home) or a line block (block).
  ResponseSlot: record
    kind: ResponseKind;
    grant: CacheState;
    fresh: boolean;
    home: Tracker;
    block: Block;
  end;

  UpSlot: record
    kind: UpKind;
    home: Tracker;
    block: Block;
    fresh: boolean;
  end;

  SnoopSlot: record
    kind: SnoopKind;
    line: Line;
    dest: Agent;
  end;

  -- partial: beat 0 of a data answer was dropped
  AnswerSlot: record
    kind: AnswerKind;
    line: Line;
    fresh: boolean;
    partial: boolean;
  end;

  TrackerEntry: record
    state: TrackerState;
    owner: Agent;
    req_class: RequestClass;
    line: Line;
    op: Opcode;
    looked: boolean;
    job: SnoopKind;
    pending: array [Agent] of boolean;
    snooped: array [Agent] of boolean;
    open: array [Agent] of array [Attempt] of boolean;
    attempt: Attempt;
    nocopy: boolean;
    served: boolean;
    lost: boolean;
    grant: CacheState;
    dataless: boolean;
    wait_data: boolean;
    wait_ack: boolean;
    done: boolean;
    block: Block;
  end;

  DirEntry: record
    state: DirState;
    present: array [Agent] of boolean;
  end;

  Chain: record
    length: ChainLength;
    entry: array [ChainIndex] of Tracker;
  end;

  -- home: the tracker that took the line block, kept once the line block
  -- waits only if it answers to that tracker's home ID
  BlockEntry: record
    state: BlockState;
    agent: Agent;
    line: Line;
    home: Tracker;
  end;

var
  agent: array [Agent] of array [Line] of AgentLine;
  request: array [Agent] of array [Line] of RequestKind;
  response: array [Agent] of array [Line] of ResponseSlot;
  up: array [Agent] of array [Line] of UpSlot;
  grants: array [Agent] of array [RequestClass] of OwedCount;
  snoop: array [Tracker] of array [Agent] of array [Attempt] of SnoopSlot;
  answer: array [Tracker] of array [Agent] of array [Attempt] of AnswerSlot;

  tracker: array [Tracker] of TrackerEntry;
  chain: array [Line] of Chain;
  owed: array [Agent] of array [RequestClass] of OwedCount;
  dir: array [Line] of DirEntry;
  mem_fresh: array [Line] of boolean;
  alc_valid: array [Line] of boolean;
  alc_fresh: array [Line] of boolean;
  block: array [Block] of BlockEntry;
  draining: boolean;
  losses: LossCount;
  strays: StrayCount;

-- Helpers

function op_class(op: Opcode): RequestClass;
begin
  if op = WriteBack | op = Evict then
    return ClassWriteback;
  end;
  return ClassRead;
end;

-- Requests outstanding over all agents and per agent, capped by the run
-- to keep the state space small
function outstanding(): 0..AGENT_COUNT * LINE_COUNT;
var n: 0..AGENT_COUNT * LINE_COUNT;
begin
  n := 0;
  for a: Agent do
    for l: Line do
      if agent[a][l].phase != PhaseIdle then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function quiet(): boolean;
begin
  return (forall a: Agent do forall l: Line do agent[a][l].phase = PhaseIdle end end) &
         (forall t: Tracker do tracker[t].state != TrackerBusy end) &
         (forall b: Block do block[b].state = BlockFree end) &
         (forall a: Agent do forall c: RequestClass do grants[a][c] = 0 end end);
end;

function agent_outstanding(a: Agent): 0..LINE_COUNT;
var n: 0..LINE_COUNT;
begin
  n := 0;
  for l: Line do
    if agent[a][l].phase != PhaseIdle then
      n := n + 1;
    end;
  end;
  return n;
end;

function grants_state(op: Opcode): boolean;
begin
  return op = ReadShared | op = ReadUnique | op = CleanUnique;
end;

function is_head(t: Tracker): boolean;
begin
  if tracker[t].state != TrackerBusy then
    return false;
  end;
  if chain[tracker[t].line].length = 0 then
    return false;
  end;
  return chain[tracker[t].line].entry[0] = t;
end;

function any_pending(t: Tracker): boolean;
begin
  return exists a: Agent do tracker[t].pending[a] end;
end;

function any_open(t: Tracker): boolean;
begin
  return exists a: Agent do exists k: Attempt do tracker[t].open[a][k] end end;
end;

function agent_open(t: Tracker; a: Agent): boolean;
begin
  return exists k: Attempt do tracker[t].open[a][k] end;
end;

function earlier_open(t: Tracker; a: Agent; k: Attempt): boolean;
begin
  return exists j: Attempt do j < k & tracker[t].open[a][j] end;
end;

-- pending with no answer taken, a held NoCopy counting as one
function silent(t: Tracker; a: Agent): boolean;
begin
  return tracker[t].pending[a] & !tracker[t].nocopy;
end;

function job_in_flight(t: Tracker): boolean;
begin
  return exists a: Agent do exists k: Attempt do
    snoop[t][a][k].kind != SnpNone | answer[t][a][k].kind != AnsNone
  end end;
end;

function is_forward(t: Tracker): boolean;
begin
  return tracker[t].job = SnpFwdShared | tracker[t].job = SnpFwdUnique;
end;

function forward_in_flight(t: Tracker): boolean;
var r: Agent; l: Line;
begin
  r := tracker[t].owner;
  l := tracker[t].line;
  return is_forward(t) & (response[r][l].kind != RspNone | up[r][l].kind != UpNone);
end;

-- Old snoops and answers may still hold the slots of a reused home ID.
function reuse_early(): boolean;
begin
  return FIX_OWNER_HOLD = 0 | FIX_SETTLE_WAIT = 0;
end;

-- Counts for the reserve rule that leave out the retiring tracker x
function free_other(x: Tracker): TrackerCount;
var n: TrackerCount;
begin
  n := 0;
  for t: Tracker do
    if t != x & tracker[t].state = TrackerFree then
      n := n + 1;
    end;
  end;
  return n;
end;

function writeback_busy_other(x: Tracker): TrackerCount;
var n: TrackerCount;
begin
  n := 0;
  for t: Tracker do
    if t != x & tracker[t].state = TrackerBusy then
      if tracker[t].req_class = ClassWriteback then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

-- read-class trackers, busy or held for a read credit
function read_taken(): TrackerCount;
var n: TrackerCount;
begin
  n := 0;
  for t: Tracker do
    if tracker[t].state != TrackerFree then
      if tracker[t].req_class = ClassRead then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

function free_count(): TrackerCount;
var n: TrackerCount;
begin
  n := 0;
  for t: Tracker do
    if tracker[t].state = TrackerFree then
      n := n + 1;
    end;
  end;
  return n;
end;

function writeback_busy(): TrackerCount;
var n: TrackerCount;
begin
  n := 0;
  for t: Tracker do
    if tracker[t].state = TrackerBusy then
      if tracker[t].req_class = ClassWriteback then
        n := n + 1;
      end;
    end;
  end;
  return n;
end;

-- A read-class request may take a free tracker only if the writeback
-- reserve still stands afterwards.
function accept_fits(c: RequestClass): boolean;
begin
  if c = ClassWriteback then
    return free_count() >= 1;
  end;
  return free_count() + writeback_busy() >= WRITEBACK_RESERVE + 1;
end;

function owed_writeback_any(): boolean;
begin
  return exists a: Agent do owed[a][ClassWriteback] > 0 end;
end;

-- Tracker x is retiring and may be held for (a, c).
function grant_eligible(x: Tracker; a: Agent; c: RequestClass): boolean;
begin
  if owed[a][c] = 0 then
    return false;
  end;
  if c = ClassWriteback then
    return true;
  end;
  if owed_writeback_any() then
    return false;
  end;
  return free_other(x) + writeback_busy_other(x) >= WRITEBACK_RESERVE;
end;

function grant_any(x: Tracker): boolean;
begin
  return exists a: Agent do exists c: RequestClass do grant_eligible(x, a, c) end end;
end;

-- A tracker that took a line block may free before its CompAck, and the
-- line block waits for it instead.
function can_retire(t: Tracker): boolean;
begin
  if tracker[t].state != TrackerBusy then
    return false;
  end;
  if !tracker[t].looked | !tracker[t].done | tracker[t].wait_data then
    return false;
  end;
  if tracker[t].wait_ack & isundefined(tracker[t].block) then
    return false;
  end;
  if any_pending(t) then
    return false;
  end;
  return FIX_OWNER_HOLD = 0 | !any_open(t);
end;

function snoop_slots_free(t: Tracker; k: Attempt): boolean;
begin
  return forall a: Agent do snoop[t][a][k].kind = SnpNone end;
end;

-- Message senders

procedure send_response(a: Agent; l: Line; kind: ResponseKind;
                        grant: CacheState; fresh: boolean; t: Tracker);
begin
  assert response[a][l].kind = RspNone "second response in flight for one request";
  response[a][l].kind := kind;
  response[a][l].home := t;
  if kind = RspData then
    response[a][l].grant := grant;
    if grant != CacheI then
      response[a][l].fresh := fresh;
    end;
  end;
end;

procedure send_snoop(t: Tracker; a: Agent; k: Attempt);
begin
  assert snoop[t][a][k].kind = SnpNone "snoop slot busy";
  snoop[t][a][k].kind := tracker[t].job;
  snoop[t][a][k].line := tracker[t].line;
  if tracker[t].job = SnpFwdShared | tracker[t].job = SnpFwdUnique then
    snoop[t][a][k].dest := tracker[t].owner;
  end;
  tracker[t].open[a][k] := true;
  if STRAY_LIMIT > 0 then
    tracker[t].snooped[a] := true;
  end;
end;

procedure start_job(t: Tracker; kind: SnoopKind);
begin
  tracker[t].job := kind;
  tracker[t].attempt := 0;
  for a: Agent do
    if tracker[t].pending[a] then
      send_snoop(t, a, 0);
    end;
  end;
end;

-- Every copy of line l but the one about to be written goes stale.
procedure stale_all(l: Line);
begin
  for a: Agent do
    if agent[a][l].cache != CacheI then
      agent[a][l].fresh := false;
    end;
    if agent[a][l].wb_held then
      agent[a][l].wb_fresh := false;
    end;
    if response[a][l].kind = RspData then
      if !isundefined(response[a][l].fresh) then
        response[a][l].fresh := false;
      end;
    end;
    if up[a][l].kind = UpWriteData then
      if !isundefined(up[a][l].fresh) then
        up[a][l].fresh := false;
      end;
    end;
  end;
  for t: Tracker do
    for a: Agent do
      for k: Attempt do
        if answer[t][a][k].kind = AnsData then
          if answer[t][a][k].line = l then
            answer[t][a][k].fresh := false;
          end;
        end;
      end;
    end;
  end;
  mem_fresh[l] := false;
  if alc_valid[l] then
    alc_fresh[l] := false;
  end;
end;

-- Tracker bookkeeping

procedure clear_tracker(t: Tracker);
var s: TrackerState;
begin
  s := tracker[t].state;
  undefine tracker[t];
  tracker[t].state := s;
end;

procedure start_tracker(t: Tracker; a: Agent; l: Line);
begin
  clear_tracker(t);
  tracker[t].state := TrackerBusy;
  tracker[t].owner := a;
  tracker[t].line := l;
  tracker[t].op := agent[a][l].op;
  tracker[t].req_class := op_class(agent[a][l].op);
  tracker[t].looked := false;
  tracker[t].job := SnpNone;
  for b: Agent do
    tracker[t].pending[b] := false;
    if STRAY_LIMIT > 0 then
      tracker[t].snooped[b] := false;
    end;
    for k: Attempt do
      tracker[t].open[b][k] := false;
    end;
  end;
  tracker[t].nocopy := false;
  tracker[t].served := false;
  tracker[t].lost := false;
  tracker[t].dataless := false;
  tracker[t].wait_data := false;
  tracker[t].wait_ack := false;
  tracker[t].done := false;
  chain[l].entry[chain[l].length] := t;
  chain[l].length := chain[l].length + 1;
end;

procedure leave_chain(t: Tracker);
var l: Line; b: Block;
begin
  l := tracker[t].line;
  if !isundefined(tracker[t].block) then
    b := tracker[t].block;
    if tracker[t].wait_ack then
      cover "tracker freed before its CompAck" true;
      block[b].state := BlockWaiting;
      if FIX_COMPACK_ID = 1 then
        undefine block[b].home;
      end;
    else
      undefine block[b];
      block[b].state := BlockFree;
    end;
  end;
  assert chain[l].entry[0] = t "retiring tracker is not the head";
  for i: ChainIndex do
    if i + 1 < chain[l].length then
      chain[l].entry[i] := chain[l].entry[i + 1];
    end;
  end;
  chain[l].length := chain[l].length - 1;
  undefine chain[l].entry[chain[l].length];
end;

-- Line blocks

function line_blocked(l: Line): boolean;
begin
  return exists b: Block do block[b].state = BlockWaiting & block[b].line = l end;
end;

-- The home's data or Comp takes a free line block, if there is one, and
-- then carries its home ID.
procedure send_granted(t: Tracker; kind: ResponseKind; grant: CacheState;
                       fresh: boolean);
var l: Line; r: Agent; found: boolean;
begin
  l := tracker[t].line;
  r := tracker[t].owner;
  send_response(r, l, kind, grant, fresh, t);
  if COMPACK_TABLE = 0 then
    return;
  end;
  found := false;
  for b: Block do
    if !found & block[b].state = BlockFree then
      found := true;
      block[b].state := BlockTaken;
      block[b].agent := r;
      block[b].line := l;
      block[b].home := t;
      tracker[t].block := b;
      if FIX_COMPACK_ID = 1 then
        undefine response[r][l].home;
        response[r][l].block := b;
      end;
    end;
  end;
  if !found then
    cover "line blocks all taken" true;
  end;
end;

-- Final action once every snoop answer and the write data are in.
procedure progress(t: Tracker);
var l: Line; r: Agent;
begin
  if tracker[t].done | any_pending(t) | tracker[t].wait_data then
    return;
  end;
  l := tracker[t].line;
  r := tracker[t].owner;

  -- A lost snoop writes the line to memory poisoned. Poison counts as
  -- fresh, because it never returns as good data.
  if tracker[t].lost then
    cover "lost snoop poisons the line" true;
    mem_fresh[l] := true;
  end;

  switch tracker[t].op
  case ReadShared, ReadUnique, CleanUnique:
    if tracker[t].served then
      cover "owner served the forward" true;
    elsif is_forward(t) & !tracker[t].wait_ack & FIX_FORWARD_SERVE = 1 then
      cover "CompAck showed the forward served" true;
    elsif tracker[t].dataless then
      send_granted(t, RspComp, CacheE, true);
    else
      if tracker[t].job = SnpFwdShared | tracker[t].job = SnpFwdUnique then
        cover "forward answered with no copy" true;
      end;
      send_granted(t, RspData, tracker[t].grant, mem_fresh[l]);
    end;
  case ReadNoSnp:
    assert mem_fresh[l] "non-coherent read returns stale data";
    if tracker[t].lost then
      cover "non-coherent read returns poison" true;
    end;
    send_response(r, l, RspData, CacheI, true, t);
  case WriteNoSnp:
    -- partial write merges over recalled dirty bytes or memory
    assert mem_fresh[l] "write merged over stale data";
    stale_all(l);
    mem_fresh[l] := true;
    send_response(r, l, RspComp, CacheI, true, t);
  case Atomic:
    assert mem_fresh[l] "atomic reads stale data";
    if tracker[t].lost then
      cover "atomic on a lost recall executes nothing" true;
    else
      stale_all(l);
      alc_valid[l] := true;
      alc_fresh[l] := true;
    end;
    send_response(r, l, RspResult, CacheI, true, t);
  case WriteBack, Evict:
    error "writeback-class tracker left without completion";
  end;
  tracker[t].done := true;
end;

procedure set_owner(l: Line; a: Agent);
begin
  dir[l].state := DirO;
  for b: Agent do
    dir[l].present[b] := (b = a);
  end;
end;

procedure set_empty(l: Line);
begin
  dir[l].state := DirI;
  for b: Agent do
    dir[l].present[b] := false;
  end;
end;

function dir_owner_is(l: Line; a: Agent): boolean;
begin
  return dir[l].state = DirO & dir[l].present[a];
end;

function others_present(l: Line; a: Agent): boolean;
begin
  return exists b: Agent do b != a & dir[l].present[b] end;
end;

-- Unique request: invalidate the other sharers or forward to the owner.
procedure lookup_unique(t: Tracker);
var l: Line; r: Agent;
begin
  l := tracker[t].line;
  r := tracker[t].owner;
  tracker[t].grant := CacheE;
  tracker[t].wait_ack := true;
  if dir[l].state = DirO & !dir[l].present[r] then
    cover "forward-unique" true;
    for b: Agent do
      tracker[t].pending[b] := dir[l].present[b];
    end;
    start_job(t, SnpFwdUnique);
  elsif dir[l].state = DirS & others_present(l, r) then
    cover "unique invalidates sharers" true;
    for b: Agent do
      tracker[t].pending[b] := b != r & dir[l].present[b];
    end;
    start_job(t, SnpInv);
  end;
  set_owner(l, r);
end;

-- Non-coherent write or atomic: every copy goes, requester included.
procedure lookup_home_write(t: Tracker);
var l: Line;
begin
  l := tracker[t].line;
  if dir[l].state != DirI then
    for b: Agent do
      tracker[t].pending[b] := dir[l].present[b];
    end;
    if dir[l].state = DirO then
      start_job(t, SnpRecall);
    else
      start_job(t, SnpInv);
    end;
  end;
  set_empty(l);
end;

-- Agent side

procedure send_up(a: Agent; l: Line; kind: UpKind; t: Tracker);
begin
  assert up[a][l].kind = UpNone "second upstream message in flight for one request";
  up[a][l].kind := kind;
  up[a][l].home := t;
end;

-- The CompAck returns the home ID that the data or Comp carried.
procedure send_ack(a: Agent; l: Line; rsp: ResponseSlot);
begin
  assert up[a][l].kind = UpNone "second upstream message in flight for one request";
  up[a][l].kind := UpCompAck;
  if isundefined(rsp.block) then
    up[a][l].home := rsp.home;
  else
    up[a][l].block := rsp.block;
  end;
end;

procedure answer_snoop(t: Tracker; a: Agent; k: Attempt; kind: AnswerKind;
                       l: Line; fresh: boolean);
begin
  assert answer[t][a][k].kind = AnsNone "answer slot busy";
  answer[t][a][k].kind := kind;
  answer[t][a][k].line := l;
  if kind = AnsData then
    answer[t][a][k].fresh := fresh;
    answer[t][a][k].partial := false;
  end;
end;

-- Owner sends the line straight to the requester.
procedure forward_data(t: Tracker; dest: Agent; l: Line; kind: SnoopKind;
                       fresh: boolean);
begin
  if kind = SnpFwdShared then
    send_response(dest, l, RspData, CacheS, fresh, t);
  else
    send_response(dest, l, RspData, CacheE, fresh, t);
  end;
end;

-- Directory lookup by the line head. The lookup runs as soon as the
-- tracker heads its line, because nothing but the head changes the entry.
procedure lookup(t: Tracker);
var l: Line; r: Agent;
begin
  l := tracker[t].line;
  r := tracker[t].owner;
  tracker[t].looked := true;
  assert LINE_BLOCK = 0 | !line_blocked(l) "request acted before its line's CompAck";

  -- atomic line cache
  if alc_valid[l] then
    if tracker[t].op = Atomic then
      cover "atomic hits the line cache" true;
      assert alc_fresh[l] "atomic in the line cache reads stale data";
      stale_all(l);
      alc_fresh[l] := true;
      send_response(r, l, RspResult, CacheI, true, t);
      tracker[t].done := true;
      return;
    end;
    cover "line cache flushed" true;
    mem_fresh[l] := alc_fresh[l];
    alc_valid[l] := false;
    undefine alc_fresh[l];
end;

  switch tracker[t].op
  case ReadShared:
    tracker[t].wait_ack := true;
    if dir[l].state = DirO & !dir[l].present[r] then
      cover "forward-shared" true;
      tracker[t].grant := CacheS;
      for b: Agent do
        tracker[t].pending[b] := dir[l].present[b];
      end;
      start_job(t, SnpFwdShared);
      dir[l].state := DirS;
      dir[l].present[r] := true;
    elsif dir[l].state = DirS then
      tracker[t].grant := CacheS;
      dir[l].present[r] := true;
    else
      tracker[t].grant := CacheE;
      set_owner(l, r);
    end;

  case ReadUnique:
    lookup_unique(t);

  case CleanUnique:
    if dir[l].state = DirS & dir[l].present[r] then
      cover "clean-unique upgrade" true;
      tracker[t].dataless := true;
      lookup_unique(t);
    elsif dir_owner_is(l, r) then
      tracker[t].dataless := true;
      lookup_unique(t);
    else
      cover "clean-unique served as read-unique" true;
      lookup_unique(t);
    end;

  case WriteBack:
    if dir_owner_is(l, r) then
      send_response(r, l, RspCompDbid, CacheI, true, t);
      tracker[t].wait_data := true;
      set_empty(l);
    else
      cover "stale writeback" true;
      send_response(r, l, RspComp, CacheI, true, t);
    end;
    tracker[t].done := true;

  case Evict:
    if dir[l].present[r] then
      dir[l].present[r] := false;
      if dir[l].state = DirO | !others_present(l, r) then
        set_empty(l);
      end;
    else
      cover "evict of an absent agent" true;
    end;
    send_response(r, l, RspComp, CacheI, true, t);
    tracker[t].done := true;

  case ReadNoSnp:
    if dir[l].state = DirO then
      cover "non-coherent read recalls the owner" true;
      for b: Agent do
        tracker[t].pending[b] := dir[l].present[b];
      end;
      start_job(t, SnpRecall);
      set_empty(l);
    end;

  case WriteNoSnp:
    send_response(r, l, RspDbid, CacheI, true, t);
    tracker[t].wait_data := true;
    lookup_home_write(t);

  case Atomic:
    lookup_home_write(t);
end;

  progress(t);
end;

function lookup_ready(t: Tracker): boolean;
begin
  if !is_head(t) | tracker[t].looked then
    return false;
  end;
  if LINE_BLOCK = 1 & line_blocked(tracker[t].line) then
    return false;
  end;
  return !reuse_early() | snoop_slots_free(t, 0);
end;

procedure try_lookup(l: Line);
begin
  if chain[l].length > 0 then
    if lookup_ready(chain[l].entry[0]) then
      lookup(chain[l].entry[0]);
    end;
  end;
end;

-- Start state

startstate "reset"
begin
  undefine agent;
  for a: Agent do
    for l: Line do
      agent[a][l].cache := CacheI;
      agent[a][l].phase := PhaseIdle;
      agent[a][l].wb_held := false;
      request[a][l] := ReqNone;
      undefine response[a][l];
      response[a][l].kind := RspNone;
      undefine up[a][l];
      up[a][l].kind := UpNone;
    end;
    for c: RequestClass do
      grants[a][c] := 0;
      owed[a][c] := 0;
    end;
  end;
  for t: Tracker do
    undefine tracker[t];
    tracker[t].state := TrackerFree;
    for a: Agent do
      for k: Attempt do
        undefine snoop[t][a][k];
        snoop[t][a][k].kind := SnpNone;
        undefine answer[t][a][k];
        answer[t][a][k].kind := AnsNone;
      end;
    end;
  end;
  for l: Line do
    undefine chain[l];
    chain[l].length := 0;
    undefine dir[l];
    set_empty(l);
    mem_fresh[l] := true;
    alc_valid[l] := false;
    undefine alc_fresh[l];
  end;
  for b: Block do
    undefine block[b];
    block[b].state := BlockFree;
  end;
  draining := false;
  losses := 0;
  strays := 0;
end;

-- L2 agents

ruleset a: Agent; l: Line do

  -- new request
  ruleset op: Opcode do
    rule "agent sends request"
      !draining & agent[a][l].phase = PhaseIdle & outstanding() < REQUEST_LIMIT &
      agent_outstanding(a) < AGENT_REQUEST_LIMIT &
      (op = ReadShared -> agent[a][l].cache = CacheI) &
      (op = ReadUnique -> agent[a][l].cache = CacheI) &
      (op = CleanUnique -> agent[a][l].cache = CacheS) &
      (op = WriteBack -> agent[a][l].cache = CacheM) &
      (op = Evict -> ((EVICT_FROM >= 1 & agent[a][l].cache = CacheE) |
                      (EVICT_FROM = 2 & agent[a][l].cache = CacheS))) &
      (op = ReadUnique -> USE_READ_UNIQUE = 1) &
      (op = CleanUnique -> USE_CLEAN_UNIQUE = 1) &
      (op = ReadNoSnp -> USE_READ_NOSNP = 1) &
      (op = WriteNoSnp -> USE_WRITE_NOSNP = 1) &
      (op = Atomic -> USE_ATOMIC = 1) &
      ((op = ReadNoSnp | op = WriteNoSnp | op = Atomic) -> agent[a][l].cache = CacheI)
    ==>
    begin
      assert request[a][l] = ReqNone "request slot busy";
      agent[a][l].op := op;
      agent[a][l].phase := PhaseSent;
      request[a][l] := ReqPlain;
      if op = WriteBack then
        agent[a][l].wb_held := true;
        agent[a][l].wb_fresh := agent[a][l].fresh;
      end;
      if op = WriteBack | op = Evict then
        agent[a][l].cache := CacheI;
        undefine agent[a][l].fresh;
      end;
    end;
  end;

  rule "agent drops shared copy"
    SILENT_DROP = 1 & agent[a][l].cache = CacheS & agent[a][l].phase = PhaseIdle
  ==>
  begin
    agent[a][l].cache := CacheI;
    undefine agent[a][l].fresh;
  end;

  -- resend on credit
  ruleset c: RequestClass do
    rule "agent uses credit grant"
      grants[a][c] > 0 & agent[a][l].phase = PhaseRetried &
      op_class(agent[a][l].op) = c
    ==>
    begin
      assert request[a][l] = ReqNone "request slot busy";
      grants[a][c] := grants[a][c] - 1;
      request[a][l] := ReqCredit;
      agent[a][l].phase := PhaseSent;
      cover "credited request sent" true;
    end;
  end;

  -- An agent that gets a line exclusive writes it at once or not at all.
  -- Later writes would change nothing the model tracks, because no other
  -- copy can exist while the line is exclusive.
  ruleset write: boolean do
  rule "agent takes response"
    response[a][l].kind != RspNone &
    (write -> (response[a][l].kind = RspComp & agent[a][l].op = CleanUnique) |
              (response[a][l].kind = RspData & response[a][l].grant = CacheE))
  ==>
  var rsp: ResponseSlot;
  begin
    rsp := response[a][l];
    undefine response[a][l];
    response[a][l].kind := RspNone;
    alias me: agent[a][l] do
      switch rsp.kind
      case RspRetry:
        assert me.phase = PhaseSent & request[a][l] = ReqNone "unexpected retry";
        me.phase := PhaseRetried;

      case RspData:
        assert me.phase = PhaseSent "unexpected data";
        if grants_state(me.op) then
          assert rsp.grant = CacheS | rsp.grant = CacheE "data without a cache state";
          assert me.cache = CacheI | (me.cache = CacheS & me.op != ReadShared)
            "data for a line already held";
          me.cache := rsp.grant;
          me.fresh := rsp.fresh;
          if write then
            stale_all(l);
            me.cache := CacheM;
            me.fresh := true;
          end;
          send_ack(a, l, rsp);
          me.phase := PhaseIdle;
          undefine me.op;
        elsif me.op = ReadNoSnp then
          assert rsp.grant = CacheI "non-coherent read granted a state";
          me.phase := PhaseIdle;
          undefine me.op;
        else
          error "data for a request that takes none";
        end;

      case RspComp:
        switch me.op
        case CleanUnique:
          assert me.phase = PhaseSent & me.cache = CacheS "upgrade without a shared copy";
          me.cache := CacheE;
          if write then
            stale_all(l);
            me.cache := CacheM;
            me.fresh := true;
          end;
          send_ack(a, l, rsp);
        case Evict:
          assert me.phase = PhaseSent "unexpected completion";
        case WriteBack:
          assert me.phase = PhaseSent "unexpected completion";
          cover "writeback overtaken by a snoop" true;
          me.wb_held := false;
          undefine me.wb_fresh;
        case WriteNoSnp:
          assert me.phase = PhaseWriteSent "completion before write data";
        else
          error "unexpected completion";
        end;
        me.phase := PhaseIdle;
        undefine me.op;

      case RspCompDbid:
        assert me.phase = PhaseSent & me.op = WriteBack & me.wb_held
          "unexpected data-buffer ID";
        send_up(a, l, UpWriteData, rsp.home);
        up[a][l].fresh := me.wb_fresh;
        me.wb_held := false;
        undefine me.wb_fresh;
        me.phase := PhaseIdle;
        undefine me.op;

      case RspDbid:
        assert me.phase = PhaseSent & me.op = WriteNoSnp "unexpected data-buffer ID";
        send_up(a, l, UpWriteData, rsp.home);
        me.phase := PhaseWriteSent;

      case RspResult:
        assert me.phase = PhaseSent & me.op = Atomic "unexpected atomic result";
        me.phase := PhaseIdle;
        undefine me.op;

      else
        error "empty response";
      end;
    end;
  end;
  end;

end;

-- Snoops at the agent

ruleset t: Tracker; a: Agent; k: Attempt do
  rule "agent answers snoop"
    snoop[t][a][k].kind != SnpNone &
    (reuse_early() -> answer[t][a][k].kind = AnsNone)
  ==>
  var s: SnoopSlot; l: Line;
  begin
    s := snoop[t][a][k];
    undefine snoop[t][a][k];
    snoop[t][a][k].kind := SnpNone;
    l := s.line;
    alias me: agent[a][l] do
      assert !(me.phase = PhaseSent & grants_state(me.op) &
               (response[a][l].kind = RspData | response[a][l].kind = RspComp))
        "snoop overtook the data at the requester";
      switch s.kind
      case SnpInv:
        if me.cache = CacheS then
          me.cache := CacheI;
          undefine me.fresh;
          answer_snoop(t, a, k, AnsInvAck, l, true);
        elsif me.cache = CacheI & !me.wb_held then
          answer_snoop(t, a, k, AnsNoCopy, l, true);
        else
          error "invalidate reached an owner";
        end;

      case SnpRecall:
        if me.cache = CacheM then
          answer_snoop(t, a, k, AnsData, l, me.fresh);
          me.cache := CacheI;
          undefine me.fresh;
        elsif me.cache != CacheI then
          answer_snoop(t, a, k, AnsInvAck, l, true);
          me.cache := CacheI;
          undefine me.fresh;
        elsif me.wb_held & FIX_WRITEBACK_SNOOP = 1 then
          cover "recall met a waiting writeback" true;
          answer_snoop(t, a, k, AnsData, l, me.wb_fresh);
          me.wb_held := false;
          undefine me.wb_fresh;
        else
          answer_snoop(t, a, k, AnsNoCopy, l, true);
        end;

      case SnpFwdShared, SnpFwdUnique:
        if me.cache = CacheM | me.cache = CacheE |
           (me.cache = CacheS & FIX_FORWARD_REPEAT = 0) then
          forward_data(t, s.dest, l, s.kind, me.fresh);
          if me.cache = CacheM then
            answer_snoop(t, a, k, AnsData, l, me.fresh);
          else
            answer_snoop(t, a, k, AnsFwdDone, l, true);
          end;
          if s.kind = SnpFwdShared then
            me.cache := CacheS;
          else
            me.cache := CacheI;
            undefine me.fresh;
          end;
        elsif me.cache = CacheI & me.wb_held & FIX_WRITEBACK_SNOOP = 1 then
          cover "forward met a waiting writeback" true;
          forward_data(t, s.dest, l, s.kind, me.wb_fresh);
          answer_snoop(t, a, k, AnsData, l, me.wb_fresh);
          me.wb_held := false;
          undefine me.wb_fresh;
        else
          if me.cache = CacheS then
            cover "repeated forward found a shared copy" true;
          end;
          answer_snoop(t, a, k, AnsNoCopy, l, true);
        end;

      else
        error "empty snoop";
      end;
    end;
  end;
end;

-- Home: ingress and retry

ruleset a: Agent; l: Line do

  rule "home retries request"
    RETRY = 1 & request[a][l] = ReqPlain & !accept_fits(op_class(agent[a][l].op))
  ==>
  var c: RequestClass;
  begin
    c := op_class(agent[a][l].op);
    if c = ClassWriteback then
      cover "writeback-class request retried" true;
    else
      cover "read-class request retried" true;
    end;
    request[a][l] := ReqNone;
    assert response[a][l].kind = RspNone "second response in flight for one request";
    response[a][l].kind := RspRetry;
    owed[a][c] := owed[a][c] + 1;
  end;

  ruleset t: Tracker do
    rule "home accepts request"
      request[a][l] = ReqPlain & tracker[t].state = TrackerFree &
      accept_fits(op_class(agent[a][l].op))
    ==>
    begin
      request[a][l] := ReqNone;
      start_tracker(t, a, l);
      try_lookup(l);
    end;

    rule "home accepts credited request"
      request[a][l] = ReqCredit & tracker[t].state = TrackerHeld &
      tracker[t].owner = a & tracker[t].req_class = op_class(agent[a][l].op)
    ==>
    begin
      request[a][l] := ReqNone;
      start_tracker(t, a, l);
      try_lookup(l);
    end;
  end;

  rule "credited request finds no held tracker"
    request[a][l] = ReqCredit &
    !(exists t: Tracker do
        tracker[t].state = TrackerHeld & tracker[t].owner = a &
        tracker[t].req_class = op_class(agent[a][l].op) end)
  ==>
  begin
    error "credit used without a held tracker";
  end;

end;

-- Home: late directory lookup

ruleset t: Tracker do
  -- only reached when an old snoop of the reused owner ID blocks the slot
  rule "home looks up directory late"
    lookup_ready(t)
  ==>
  begin
    lookup(t);
  end;

  -- Snoop timeout before the last attempt. The snoop is resent to the
  -- silent agents, and with none silent the job waits one more timeout.
  rule "snoop timeout expires"
    tracker[t].state = TrackerBusy & (any_pending(t) | any_open(t)) &
    tracker[t].attempt < ATTEMPT_COUNT - 1 &
    (reuse_early() -> snoop_slots_free(t, tracker[t].attempt + 1))
  ==>
  begin
    tracker[t].attempt := tracker[t].attempt + 1;
    if exists a: Agent do silent(t, a) end then
      cover "snoop resent" true;
      for a: Agent do
        if silent(t, a) then
          send_snoop(t, a, tracker[t].attempt);
        end;
      end;
    elsif any_pending(t) then
      cover "timeout waits for a held answer" true;
    elsif FIX_SETTLE_WAIT = 1 then
      cover "timeout waits for an answer in flight" true;
    else
      -- before the fix the job settled here and freed its home ID
      for a: Agent do
        for k: Attempt do
          tracker[t].open[a][k] := false;
        end;
      end;
    end;
  end;

  -- Timeout of the last attempt. Agents answer before it expires, so it is
  -- taken only once nothing of the job is in flight, and any attempt still
  -- open then lost its answer to parity.
  rule "last snoop timeout expires"
    tracker[t].state = TrackerBusy & (any_pending(t) | any_open(t)) &
    tracker[t].attempt = ATTEMPT_COUNT - 1 & !job_in_flight(t) &
    (ACK_BEFORE_TIMEOUT = 1 -> !forward_in_flight(t))
  ==>
  begin
    assert !(exists a: Agent do silent(t, a) end) "agent silent at the last timeout";
    cover "job settled at the last timeout" true;
    if any_open(t) & tracker[t].job != SnpInv & FIX_LOST_SNOOP = 1 then
      tracker[t].lost := true;
    end;
    for a: Agent do
      tracker[t].pending[a] := false;
      for k: Attempt do
        tracker[t].open[a][k] := false;
      end;
    end;
    progress(t);
  end;

  -- retire, then hold the tracker for an owed credit or free it
  rule "home retires tracker"
    can_retire(t) & !grant_any(t)
  ==>
  var l: Line;
  begin
    l := tracker[t].line;
    leave_chain(t);
    tracker[t].state := TrackerFree;
    clear_tracker(t);
    try_lookup(l);
  end;

  ruleset a: Agent; c: RequestClass do
    rule "home retires tracker and grants credit"
      can_retire(t) & grant_eligible(t, a, c)
    ==>
    var l: Line;
    begin
      l := tracker[t].line;
      if c = ClassWriteback then
        cover "writeback credit granted" true;
      else
        cover "read credit granted" true;
      end;
      leave_chain(t);
      tracker[t].state := TrackerHeld;
      clear_tracker(t);
      tracker[t].owner := a;
      tracker[t].req_class := c;
      owed[a][c] := owed[a][c] - 1;
      assert grants[a][c] < OWED_MAX "credit grant count overflows";
      grants[a][c] := grants[a][c] + 1;
      try_lookup(l);
    end;
  end;
end;

-- Home: snoop answers

ruleset t: Tracker; a: Agent; k: Attempt do
  rule "home takes snoop answer"
    answer[t][a][k].kind != AnsNone
  ==>
  var ans: AnswerSlot; l: Line; conclusive: boolean;
  begin
    ans := answer[t][a][k];
    undefine answer[t][a][k];
    answer[t][a][k].kind := AnsNone;

    if tracker[t].state != TrackerBusy then
      return;
    end;
    tracker[t].open[a][k] := false;
    if !tracker[t].pending[a] then
      cover "late answer dropped" true;
      return;
    end;

    l := tracker[t].line;
    switch tracker[t].job
    case SnpInv:
      assert ans.kind = AnsInvAck | ans.kind = AnsNoCopy "wrong answer to invalidate";
      tracker[t].pending[a] := false;

    case SnpRecall, SnpFwdShared, SnpFwdUnique:
      -- Without beat 0 the bytes it held are gone, so the snoop is lost.
      -- Before the fix the answer was written over memory as if whole.
      if ans.kind = AnsData & ans.partial then
        cover "snoop data taken without beat 0" true;
        if FIX_LOST_SNOOP = 1 then
          tracker[t].lost := true;
        else
          mem_fresh[l] := ans.fresh & ans.line = l & mem_fresh[l];
        end;
      elsif ans.kind = AnsData then
        mem_fresh[l] := ans.fresh & ans.line = l;
      end;
      if ans.kind = AnsData | ans.kind = AnsFwdDone then
        assert ans.kind = AnsData | tracker[t].job != SnpRecall "forward answer to a recall";
        tracker[t].served := true;
        tracker[t].pending[a] := false;
      else
        assert ans.kind = AnsNoCopy | tracker[t].job = SnpRecall "wrong answer to forward";
        tracker[t].nocopy := true;
      end;

      -- An answer without data is final only once no attempt that could
      -- still carry the data is out.
      if tracker[t].pending[a] & tracker[t].nocopy then
        if FIX_NOCOPY_WAIT = 1 then
          conclusive := !agent_open(t, a);
        elsif tracker[t].job = SnpRecall then
          conclusive := true;
        else
          conclusive := ans.kind = AnsNoCopy & !earlier_open(t, a, k);
        end;
        if conclusive then
          tracker[t].pending[a] := false;
        end;
      end;

    else
      error "answer for an owner ID with no snoop job";
    end;

    progress(t);
  end;
end;

-- Home: parity drops and stray answers

ruleset t: Tracker; a: Agent; k: Attempt do
  rule "home drops snoop answer for parity"
    answer[t][a][k].kind != AnsNone & losses < LOSS_LIMIT
  ==>
  begin
    cover "snoop answer dropped" true;
    undefine answer[t][a][k];
    answer[t][a][k].kind := AnsNone;
    losses := losses + 1;
  end;

  rule "home drops first snoop data beat for parity"
    answer[t][a][k].kind = AnsData & !answer[t][a][k].partial & losses < LOSS_LIMIT
  ==>
  begin
    answer[t][a][k].partial := true;
    losses := losses + 1;
  end;

  -- An answer with the home ID and attempt of a running job, from an agent
  -- that the job never snooped. Before the fix it counted as a duplicate
  -- and answered one open snoop of its attempt.
  rule "home takes answer from an agent it did not snoop"
    strays < STRAY_LIMIT & tracker[t].state = TrackerBusy &
    (any_pending(t) | any_open(t)) & !tracker[t].snooped[a] &
    k <= tracker[t].attempt
  ==>
  var counted: boolean;
  begin
    cover "answer from an agent the job did not snoop" true;
    strays := strays + 1;
    if FIX_STRAY_ANSWER = 0 then
      counted := false;
      for b: Agent do
        if !counted & tracker[t].open[b][k] then
          tracker[t].open[b][k] := false;
          counted := true;
        end;
      end;
      for b: Agent do
        if tracker[t].pending[b] & tracker[t].nocopy & !agent_open(t, b) then
          tracker[t].pending[b] := false;
        end;
      end;
      progress(t);
    end;
  end;
end;

-- Home: CompAck and write data

ruleset a: Agent; l: Line do
  rule "home takes upstream message"
    up[a][l].kind != UpNone
  ==>
  var msg: UpSlot; t: Tracker; waiting: Block;
      matches: 0..TRACKER_COUNT + BLOCK_COUNT;
  begin
    undefine t;
    undefine waiting;
    msg := up[a][l];
    undefine up[a][l];
    up[a][l].kind := UpNone;

    -- The home matches a CompAck by its agent and home ID alone.
    if msg.kind = UpCompAck & COMPACK_TABLE = 1 then
      matches := 0;
      for u: Tracker do
        if tracker[u].state = TrackerBusy & tracker[u].owner = a & tracker[u].wait_ack then
          if isundefined(msg.block) then
            if u = msg.home & (FIX_COMPACK_ID = 0 | isundefined(tracker[u].block)) then
              matches := matches + 1;
              t := u;
            end;
          elsif !isundefined(tracker[u].block) then
            if tracker[u].block = msg.block then
              cover "CompAck reached a line block before its tracker retired" true;
              matches := matches + 1;
              t := u;
            end;
          end;
        end;
      end;
      for b: Block do
        if block[b].state = BlockWaiting & block[b].agent = a then
          if FIX_COMPACK_ID = 0 then
            if block[b].home = msg.home then
              matches := matches + 1;
              waiting := b;
            end;
          elsif !isundefined(msg.block) then
            if b = msg.block then
              matches := matches + 1;
              waiting := b;
            end;
          end;
        end;
      end;
      assert matches <= 1 "CompAck matches more than one waiter";
      assert matches = 1 "CompAck matches no waiter";
      if !isundefined(waiting) then
        assert block[waiting].line = l "CompAck released another line";
        if forall u: Tracker do tracker[u].state = TrackerFree end then
          cover "CompAck releases a line with every tracker free" true;
        end;
        undefine block[waiting];
        block[waiting].state := BlockFree;
        try_lookup(l);
        return;
      end;
    else
      t := msg.home;
    end;

    assert tracker[t].state = TrackerBusy "message for an idle tracker";
    assert tracker[t].owner = a & tracker[t].line = l "message for another request";

    if msg.kind = UpCompAck then
      assert tracker[t].wait_ack "unexpected CompAck";
      tracker[t].wait_ack := false;
      -- before the fix CompAck also settled a forward still in flight
      if FIX_FORWARD_ACK = 0 &
         (tracker[t].job = SnpFwdShared | tracker[t].job = SnpFwdUnique) then
        for b: Agent do
          tracker[t].pending[b] := false;
        end;
        tracker[t].served := true;
      end;
    else
      assert tracker[t].wait_data "unexpected write data";
      tracker[t].wait_data := false;
      if tracker[t].op = WriteBack then
        mem_fresh[l] := msg.fresh;
      end;
    end;

    progress(t);
  end;
end;

-- Atomic line cache eviction

ruleset l: Line do
  rule "line cache evicts"
    alc_valid[l] & chain[l].length = 0
  ==>
  begin
    mem_fresh[l] := alc_fresh[l];
    alc_valid[l] := false;
    undefine alc_fresh[l];
  end;
end;

-- New requests stop so that the liveness check sees no help from later
-- traffic. Without DRAIN_CHECK the check only asks that the system can
-- become idle.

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

invariant "one owner or many sharers"
  forall l: Line do forall a: Agent do forall b: Agent do
    (a != b & (agent[a][l].cache = CacheE | agent[a][l].cache = CacheM))
      -> agent[b][l].cache = CacheI
  end end end;

invariant "every cached copy holds the last write"
  forall l: Line do forall a: Agent do
    agent[a][l].cache != CacheI -> agent[a][l].fresh
  end end;

invariant "presence covers every copy"
  forall l: Line do forall a: Agent do
    agent[a][l].cache != CacheI ->
      (dir[l].present[a] |
       exists t: Tracker do
         tracker[t].state = TrackerBusy & tracker[t].line = l & tracker[t].pending[a]
       end)
  end end;

invariant "an owned entry has one agent"
  forall l: Line do
    (dir[l].state = DirO ->
       forall a: Agent do forall b: Agent do
         (dir[l].present[a] & dir[l].present[b]) -> a = b end end &
       exists a: Agent do dir[l].present[a] end) &
    (dir[l].state = DirI -> forall a: Agent do !dir[l].present[a] end) &
    (dir[l].state = DirS -> exists a: Agent do dir[l].present[a] end)
  end;

invariant "line cache holds only lines without copies"
  forall l: Line do
    alc_valid[l] -> dir[l].state = DirI
  end;

invariant "writeback reserve is never used by reads"
  read_taken() <= TRACKER_COUNT - WRITEBACK_RESERVE;

liveness "every request completes"
  (draining | DRAIN_CHECK = 0) & quiet();
