Protocol models
===============

We check the home protocol with two Murphi models before its RTL is written,
the barrier and queue-lock unit with a third and line reductions with a
fourth. The message model (``model/lhn_msg.m``) holds the home, the L2 agents and every message between
them, and checks ownership, data, exactly-once completion and progress. The
directory pipeline model (``model/lhn_dirpipe.m``) runs stages D0 to D4 cycle
by cycle with the tracker table, the hazard chains and the victim buffer, and
checks that no lookup acts on an old row. The sync model (``model/lhn_sync.m``)
runs the execute stage and the waiter table of the barrier and queue-lock unit
cycle by cycle, and checks mutual exclusion, answers and progress. All four
are checked by rumur. ``make model`` builds and runs every configuration
listed below, and ``make model-variants`` brings back, one at a time, each
rule that a fix replaced and expects the checker to fail with the recorded
counterexample.

The models are small on purpose. Every count is the smallest at which the
requests of interest still meet. Where a model could not finish at the size we
wanted, we cut it down and say below what the cut leaves out. Every rule the
models had to settle on their own is listed in `Decisions`_, or for the sync
model in its own section, and belongs in the specification.

Message model
-------------

Contents
~~~~~~~~

The model holds the home, MESI L2 agents and lines, with these parts:

===================== =========================================================
Part                  Contents
===================== =========================================================
Agents                cache state I, S, E or M per line, one outstanding request
                      per line, a writeback buffer that holds dirty data until
                      the data-buffer ID or a snoop takes it
Requests              ReadShared, ReadUnique, CleanUnique, WriteBack, Evict,
                      ReadNoSnp, WriteNoSnp and one atomic executed at home
Ingress               retry, owed credits per requester and class, credit
                      grants, the writeback reserve, credited requests, or
                      in runs without Retry a request held until it fits
Hazard chains         one chain per line in acceptance order, only the head
                      acts
Directory             I, S or O with a presence vector, written by the lookup
Snoops                invalidate, recall, forward-shared, forward-unique, one
                      agent per message, owner ID and attempt number, a
                      timeout that resends to the silent agents or waits, and
                      the last timeout that settles the job
Parity drops          with ``LOSS_LIMIT`` set, snoop answers dropped whole and
                      snoop data that loses beat 0, and with ``STRAY_LIMIT``
                      set, answers from agents that the job did not snoop
Atomic line cache     one slot per line, in which the home holds the line
                      while the directory is I, flushed by any other request
                      and evicted at any time when no tracker holds the line
Memory                one copy per line, read and written at once
Line blocks           with ``COMPACK_TABLE`` set, ``BLOCK_COUNT`` line blocks,
                      each with a home ID of its own, that hold a line for a
                      CompAck after its tracker has freed
===================== =========================================================

The network is a set of unordered bags, one per channel. Each bag is split by
a key (requester and line for requests, responses, CompAck and write data,
owner ID, agent and attempt for snoops and answers), and each key holds one
message. Credit grants are counted per requester and class. An agent has at most one request
per line outstanding, so a second message under a key can only come from a
protocol error, and the model reports it as one. Any message in any bag may be
delivered next, so snoops and answers overtake one another freely, and a
resent snoop may arrive before the first attempt.

We track data with one ghost bit per copy instead of values. A copy is fresh
when it holds the last write of its line in home order. A write (an agent
taking a line in M, a non-coherent write or an atomic at home) marks every
other copy of the line stale, in caches, writeback buffers, messages, memory
and the atomic line cache. A stale copy never becomes fresh again, so one bit
is exact where a small write counter would wrap. Beats and byte masks are not
modeled: a data message carries the whole line, and a partial write counts as
a merge over the old line, so it must land on fresh data. A poisoned line
counts as fresh, because it never returns as good data. Poison comes only from
a snoop marked lost, which writes the line to memory poisoned and poisons the
data that the home sends for it.

An agent that gets a line in E writes it at once or not at all. Later writes
change nothing the model tracks, because no other copy exists while the line
is exclusive, and leaving them out removes a large number of interleavings.
The home does its directory lookup as soon as a tracker heads its line. This
loses nothing, because only the head changes the entry of its line.

Checks
~~~~~~

====================================== ======================================
Check                                  How
====================================== ======================================
One owner or many sharers              invariant over all agent cache states
Every read returns the last write      invariant: every cached copy is fresh,
                                       and assertions that ReadNoSnp data, an
                                       atomic operand and the base of a
                                       partial write are fresh when the home
                                       uses them
Presence covers every copy             invariant: an agent with a copy is in
                                       the presence vector or still pending on
                                       a snoop of a tracker for the line
Directory entry well formed            invariant: O has one agent, I none, S
                                       at least one
Atomic line cache                      invariant: a line in the cache has
                                       directory state I
Writeback reserve                      invariant: read-class trackers, busy or
                                       held for a read credit, never exceed
                                       the pool minus the reserve
Exactly-once completion                a second response, CompAck or write
                                       data under one key is an error, and an
                                       agent rejects any response its request
                                       does not expect, so a requester that
                                       its owner served may not be served
                                       again by the home
Lost answers                           the data checks above, with a dropped
                                       answer or beat 0 and a lost snoop's
                                       poison
Unexpected messages                    a snoop or answer that the receiving
                                       state does not expect is an error
Snoop never overtakes the data         assertion that no snoop reaches an
                                       agent while the data or Comp of its
                                       ReadShared, ReadUnique or CleanUnique
                                       is still on its way
No request acts before the CompAck     assertion at the lookup that no line
                                       block waits on its line
CompAck finds one waiter               assertion that a CompAck, matched by
                                       agent and home ID alone, names exactly
                                       one busy tracker or waiting line
                                       block, and that it is its own line's
Deadlock                               rumur stuttering deadlock check
Progress                               liveness: from every state, once new
                                       requests stop, every request completes
                                       and every tracker frees
====================================== ======================================

For the progress check a ghost flag stops new requests at any point, and
requests resume only when everything is idle. This keeps later traffic from
unsticking a request that would otherwise wait forever. Cover statements on
every table row and every race the model is meant to reach make a run fail if
it never gets there. Each run lists the covers that its size cannot reach,
and it also fails if one of those is hit, so the lists below stay exact. The
progress property is proved in a second pass without covers (see
`Results`_).

Line blocks
~~~~~~~~~~~

Without line blocks, a ReadShared, ReadUnique or CleanUnique keeps its
tracker until the CompAck arrives, and the tracker holds the line. With
``COMPACK_TABLE`` set the model has ``BLOCK_COUNT`` line blocks, and each has a
home ID of its own, as in the specification. When the home sends the data or
the dataless Comp of such a request itself and a line block is free, the
tracker takes the line block, and the data or Comp carries the line block's
home ID in place of the tracker's. The CompAck returns it. A request served by
a forward never takes a line block, because the owner sends the data with the
tracker's home ID. When every line block is taken, the tracker waits for the
CompAck itself.

A tracker with a line block retires once everything but the CompAck is done.
If the CompAck has arrived by then, the line block frees with the tracker.
Otherwise the line block stays the head of the line and frees when the
CompAck arrives, and the next tracker of the line looks up only then. The
retired tracker is free at once, for another line or for an owed credit.

A CompAck carries only its agent and the home ID it received. The home
matches it against every busy tracker and every waiting line block, and the
model asserts that exactly one of them answers to it. Because a line block's
home ID is never a tracker's, the tracker's home ID can serve the same agent
again while the line block still waits. The ``unfixed_compack_id`` variant gives
the line block the tracker's home ID instead, and the CompAck then matches two
waiters (see `Counterexamples`_).

Runs
~~~~

The model at three agents and one line, with every opcode and Retry, has
3,515,488 states, and the two-line runs with Retry had up to 7.9 million. Most
of these states come from the retry protocol, because a Retry, its owed credit,
the tracker held for the grant and the credited resend multiply every
interleaving of the line protocol. The runs therefore check the two apart. In a
run without Retry (``RETRY`` at 0), a request that does not fit waits at
ingress until it does, under the same writeback reserve. To the line this is
the same as any number of retries followed by a credited resend, except that no
tracker is held for a grant meanwhile. The runs with Retry check the retry
protocol with fewer opcodes or fewer requests in flight.

Agents, lines, trackers and line blocks are scalarsets, so the checker folds
states that differ only by a renaming of them. We keep rumur's default,
heuristic symmetry reduction. The exhaustive one folds more states but is
much slower per state. On the full one-line model it had searched 1.23
million states in 290 seconds and was stopped there, where the default
finished all 3.5 million in 108. Fields that no later step reads are
undefined, so that they never tell two states apart.

===================== ====== ===== ========= ======== ===== ======================
Run                   Agents Lines Trackers  Attempts Retry Requests
                                   (reserve)
===================== ====== ===== ========= ======== ===== ======================
``msg_agents``        3      1     3 (1)     1        no    every opcode, at most
                                                            three outstanding
``msg_credit``        3      1     3 (1)     1        yes   ReadShared,
                                                            ReadUnique, WriteBack,
                                                            Evict and atomics, at
                                                            most three outstanding
``msg_lines``         3      2     2 (1)     1        yes   ReadShared, WriteBack
                                                            and Evict, at most two
                                                            outstanding
``msg_lines_unique``  3      2     2 (1)     1        no    ReadShared,
                                                            ReadUnique, WriteBack
                                                            and Evict, at most two
                                                            outstanding
``msg_lines_atomic``  3      2     2 (1)     1        no    ReadShared, atomics,
                                                            WriteBack and Evict,
                                                            at most two
                                                            outstanding
``msg_lines_clean``   3      2     2 (1)     1        no    ReadShared,
                                                            CleanUnique, WriteBack
                                                            and Evict, at most two
                                                            outstanding, silent
                                                            drops
``msg_lines_write``   3      2     2 (1)     1        no    ReadShared,
                                                            WriteNoSnp, WriteBack
                                                            and Evict, at most two
                                                            outstanding
``msg_resend``        2      1     3 (1)     2        yes   every opcode, at most
                                                            two outstanding
``msg_resend_wait``   2      1     3 (1)     3        no    as ``msg_resend``
                                                            without WriteNoSnp
``msg_resend_acked``  2      1     3 (1)     2        yes   as ``msg_resend``, one
                                                            answer or beat 0
                                                            dropped, forward's line
                                                            and CompAck in before
                                                            the last timeout
``msg_resend_stray``  2      1     3 (1)     2        yes   as ``msg_resend``, one
                                                            answer from an agent
                                                            the job did not snoop
``msg_lines_resend``  2      2     2 (1)     2        no    ReadShared,
                                                            ReadUnique, WriteBack
                                                            and Evict, at most two
                                                            outstanding
``msg_agents_table``  3      1     3 (1)     1        no    as ``msg_agents``, with
                                                            one line block
``msg_lines_table``   3      2     2 (1)     1        yes   as ``msg_lines``, with
                                                            one line block
===================== ====== ===== ========= ======== ===== ======================

In every two-line run an agent has one request outstanding, and only in
``msg_lines_clean`` does an agent drop a shared copy silently.

``msg_agents`` covers the three-party cases: forwards crossing Evicts and
writebacks, invalidations of two sharers, CleanUnique races, recalls,
non-coherent requests and atomics against owners and sharers. ``msg_credit``
checks read and writeback retries, credit grants and the writeback reserve
while forwards, invalidations and atomics with their recalls hold the trackers.

``msg_lines`` shares two trackers between two lines for the retry and credit
rules, with forwards (ReadShared of an owned line) crossing writebacks and
Evicts. ``msg_lines_unique`` adds forward-unique and the invalidation of
sharers, with every answer of the owner (data, FwdDone, NoCopy when its Evict
crossed the forward, and the dirty data of a writeback that crossed it), while
the other line waits for the second tracker. ``msg_lines_atomic`` adds recalls
by head atomics, the line installed in the atomic line cache, atomics that hit
it, and its flush by a non-atomic request. ``msg_lines_clean`` adds CleanUnique
upgrades that invalidate the other sharer, and CleanUnique served as ReadUnique
once a silent drop or an invalidation took the copy. ``msg_lines_write`` adds
WriteNoSnp, with its invalidations and its recall of an owner whose writeback
crossed it. The progress check of the two-line runs is the weaker one (the
system can always become idle, with new requests allowed), because the drain
flag doubles the states.

``msg_resend`` sends every snoop up to twice, with every answer free to arrive
late, for the attempt and owner ID rules, and ``msg_lines_resend`` does the
same with the other line taking the second tracker. A timeout that finds
nobody silent can only wait from the second attempt on, because before that
every open attempt has a silent agent, so ``msg_resend_wait`` runs three
attempts for the timeouts that wait for a held answer or for an answer still
in flight.

``msg_resend_acked`` lets the home drop one snoop answer, or beat 0 of one
snoop data answer, for parity anywhere in the run. A dropped answer leaves its
attempt open, and the last timeout then settles the job with the snoop lost.
The model takes the last timeout only once no snoop or answer of the job is
in flight, because agents must answer before it, and for a forward only once
the line that the owner forwarded and the requester's CompAck are in, as the
specification asks. Without that bound the home can serve a forward twice
(see `The forward's bound`_). ``msg_resend_stray`` lets one answer, with the home ID
and an attempt of a running job, arrive from an agent that the job did not
snoop.

``msg_agents_table`` repeats ``msg_agents`` with one line block. In
``msg_lines_table`` one line block serves two lines, so the table is full
whenever the line block waits, and a tracker that retires into the line block
can be held for an owed credit at once.

What the message model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- Beats, byte masks and the line buffers. Partial writes are merged whole,
  and of the two data beats only the loss of beat 0 is modeled. Losing beat 1
  loses the whole answer, which a dropped answer covers.
- Timeouts as time and attempts 2 and 3. A timeout may expire at any moment
  while the job has a pending agent or an open attempt, and the last attempt
  is attempt 1 (attempt 2 in ``msg_resend_wait``), not attempt 3.
- More than one dropped answer, or more than one stray answer, per run, and
  the two together. Snoops, CompAcks, write data and the owner's line to the
  requester are never dropped, so an agent is never silent at the last
  timeout, and a stray answer always comes from an agent that the job did not
  snoop, never a second answer from one that it did.
- Quarantine and the tracker watchdog. The model has neither, so the release
  of every CompAck wait on a quarantined agent, in trackers and line blocks,
  and the recovery of an overdue CompAck wait are not checked.
- The AXI port. Memory is read and written at once, so per-line memory
  ordering is assumed.
- The atomic line cache op queue. Atomics on a cached line take a tracker and
  run when they head the chain, in the same order the queue would use.
- Round-robin order of credit grants. The model grants a freed tracker to any
  requester with an owed credit, which includes every round-robin order, so
  the safety checks cover it. Starvation is not checked, because the progress
  check only asks that completion stays reachable. That every owed requester
  is granted before any is granted twice is a property of the arbiter and is
  left to its tests.
- More than one line block. ``msg_agents_table`` never fills its one line
  block, and ``msg_lines_table`` fills it whenever it waits.
- The tracker held for a credit in the runs without Retry. A request waits at
  ingress instead, so these runs never see a held tracker delay other
  requests. The runs with Retry leave out CleanUnique, ReadNoSnp and
  WriteNoSnp at three agents, and meet them only in ``msg_resend``.
- Credit misuse by an agent, request parity errors and CompAck or write data
  from a faulty agent.
- Requests issued while the requester holds the line, for ReadUnique from S
  and for the non-coherent requests and atomics. The table rows for them are
  reached in ``msg_agents`` only through a copy the requester lost meanwhile.
- In the one-line runs a second line. At two lines ReadNoSnp and the drain
  flag, and in each two-line run the opcodes of the others, so forward-unique,
  CleanUnique, WriteNoSnp and atomics meet only on one line. Resends at two
  lines only with ReadShared, ReadUnique, WriteBack and Evict. In the resend
  runs a third agent.

Two table rows are never reached with agents that follow the rules:
ReadShared finding the line owned by its own requester, and CleanUnique
finding the line owned by its requester. The home handles both as the table
says.

Directory pipeline model
------------------------

Contents
~~~~~~~~

One rule fires per clock. It runs D1, D3 and D4 on the lookups in those
stages, moves every lookup one stage on and issues the source that D0 picked.
Everything else (a request reaching a tracker, a tracker retiring, a victim
entry finishing its back-invalidation) happens between clocks, at any time.

========================= =====================================================
Part                      Contents
========================= =====================================================
Directory rows            one row per set, each way valid and tag, pLRU, all
                          sets in one one-port bank
Pipeline                  D1 to D4 registers. D0 compares its set with the four
                          lookups ahead and either reads the bank or takes the
                          youngest matching lookup's new row at D3.
Write slot                a lookup that writes does so in D4. D0 offers no
                          source that must read the bank in that cycle.
D1                        victim buffer check and the busy ways recorded in the
                          tracker table
D3                        tag compare, busy ways, invalid way first, pLRU
                          victim among ways that are not busy, move to the
                          victim buffer, replay with its cause
D4                        row write, victim entry valid, result to the tracker
Trackers                  chained, ready, in the pipeline, waiting for a victim
                          entry, busy-ways replay, full-buffer replay, active
Hazard chains             one queue per line, a victim entry of the line
                          blocks the head
Victim buffer             one entry, handed on a free to the oldest full-buffer
                          replay
========================= =====================================================

Requests either allocate (coherent reads: a miss takes a way) or free
(requests that leave the line with no entry: a hit invalidates the way and a
miss changes nothing). Every tracker hit writes its row, as the directory
update of the request. The staleness of rows is tracked with the same kind of
ghost bit as data in the message model: a D3 that writes a set marks every
other copy of that row old, in the bank and in every lookup in flight.

Checks
~~~~~~

====================================== ======================================
Check                                  How
====================================== ======================================
No lookup acts on a stale row          assertion at D3 that the row is fresh
Bank port                              assertion that no read meets the D4
                                       write of the bank
One live entry per line                assertions at D3 that a line is never
                                       allocated while a victim entry holds
                                       it, and that a lookup whose line is in
                                       the victim buffer always says so
Busy way never a victim                assertions at D3 against every active
                                       tracker's way and the ways touched by
                                       older lookups in flight
Every replay is woken                  liveness: once new requests stop, every
                                       tracker frees and the victim buffer
                                       empties, and the deadlock check
====================================== ======================================

Runs
~~~~

The model at two ways and three trackers did not finish in five minutes (more
than 53 million states at ten minutes), so ``make model`` checks it in two
configurations.

==================== ===== ==== ============= ======== ========================
Run                  Sets  Ways Lines per set Trackers Adds
==================== ===== ==== ============= ======== ========================
``dirpipe_trackers`` 2     1    2             3        busy-ways replays, three
                                                       lookups in flight on one
                                                       set
``dirpipe_ways``     2     2    3             2        invalid way first, pLRU
                                                       choice among ways that
                                                       are not busy
==================== ===== ==== ============= ======== ========================

What the pipeline model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- The init walk, the scrubber and the victim engine as D0 sources. A scrubber
  write-back is the same row write as a tracker hit, and with the scrubber the
  smaller run did not finish in 400 seconds.
- SECDED errors, the broadcast-set table and the quarantine mask.
- Line blocks. A line block keeps its tracker's way busy after the tracker
  has retired, which the model shows only as an active tracker that retires
  later.
- Entry states and presence vectors. A row holds only tags, and every tracker
  hit counts as a change.
- More than one bank. All sets share one bank, which is the harder case for
  the write slot, because with four banks lookups to different banks never
  meet.
- Idle D0 slots while a tracker is ready. The arbiter is work-conserving.
- In ``dirpipe_trackers`` the pLRU choice (one way), and in ``dirpipe_ways``
  the busy-ways replay (it needs a third tracker).

Barrier and queue-lock model
----------------------------

The sync model (``model/lhn_sync.m``) runs the execute stage of the barrier and
queue-lock unit cycle by cycle, with the waiter table, the lookup slots, the
wake queue and the agents that use them. It was written from the "Sync
operations" section of the interface specification, without the RTL, and
checks mutual exclusion, that no waiter is lost or answered twice, the park
order and progress.

Contents
~~~~~~~~

One rule fires per clock. It executes at most one request, lets egress take
the answer at the wake queue's output or stall, picks the answer that the
wake queue offers from the next cycle, and moves the lookups made in the cycle
into their slots. Everything else happens between clocks, at any time: an
agent sends a request, a request makes its lookup, an agent is quarantined,
and software writes a cancel or the cancel takes effect. Such an event acts
in the cycle of the next clock, ahead of its execute.

================ ==============================================================
Part             Contents
================ ==============================================================
Agents           three, each with at most one sync request outstanding. An
                 idle agent sends LockAcquire or BarrierArrive, and a holder
                 sends LockRelease. After a not-queued or poisoned answer an
                 agent is idle again, so it may retry or give up, and while
                 the lock word names a quarantined agent an idle agent may
                 send LockRelease to free it.
Words            one lock word (holder) and one barrier word (count and
                 generation) on different lines, so the requests of one word
                 execute in sending order and those of the two words in any
                 order
Participants     N is 2 or 3 for every arrival, one start state each
Lookup slots     a compare bit per entry, made in any cycle after the request
                 is sent and at least one cycle before it executes. Every park
                 rewrites its entry's bit in every slot, a slot loaded in the
                 same cycle included.
Execute          at most one request per cycle, the head of its line, with
                 the outcome table of the specification. The head waiter and
                 the waiter flag come from the slot's bits and the entries'
                 state, the free entry from the entries' state.
Waiter table     two entries, each free, parked or holding its answer, with
                 word, agent, the recorded holder of a lock waiter, the
                 generation of a barrier waiter, and the park-order matrix.
                 A request that would park in a full table is answered not
                 queued.
Wake queue       one answer at its output until egress takes it, then the
                 oldest ready entry in park order from the next cycle. The
                 entry is free from the cycle after egress takes its answer.
Quarantine       of any agent at any cycle, for good. It answers the agent's
                 waiters with error and the waiters of a lock that it holds
                 with poison, and the execute stage checks the requester and
                 the lock's holder against the mask. In ``sync_window`` an
                 execute in the two clocks after a quarantine may read the
                 mask from before it, and at each of these clocks the
                 removal is made again for what was parked.
Cancel           of one word or of every word, one at a time. Its compare is
                 made when it is written and kept exact as a slot's is, and it
                 takes effect in a later cycle.
================ ==============================================================

A quarantined agent sends nothing more and drops its belief that it holds
the lock, but it still receives the answers it is owed. Result values are not
modelled, apart from the barrier generation that a waiter parked in. Fields
that no later step reads are undefined, among them the compare bits of
entries that are not parked.

Checks
~~~~~~

====================================== ======================================
Check                                  How
====================================== ======================================
Mutual exclusion                       invariant: at most one agent that is
                                       not quarantined holds the lock, an
                                       agent whose release has not executed
                                       included
Lock word names its holder             invariant: for each agent that is not
                                       quarantined, the word names it exactly
                                       when it holds the lock or its
                                       handover answer waits in the table
No lost wake                           invariants: every parked lock waiter
                                       waits behind the holder it recorded,
                                       and that holder is not quarantined.
                                       Every parked barrier waiter belongs to
                                       the current generation, whose count
                                       covers them.
Exactly-once answers                   invariants tie every taken entry to
                                       the parked request of its agent, and
                                       assertions reject an answer for an
                                       agent with no request or from another
                                       entry, and a holder's release that is
                                       not answered done
Park order                             assertions that a handover picks the
                                       oldest parked waiter of the lock, and
                                       that egress never sends a done answer
                                       ahead of an older one of its word
Barrier completion                     assertions that a completion wakes
                                       only waiters of the barrier from its
                                       own generation and leaves none parked
No done answer to a quarantined agent  assertion at every handover and
                                       completion
Deadlock                               rumur's stuttering deadlock check
Progress                               liveness: from every state, once new
                                       requests stop, every agent is
                                       answered and the table empties
====================================== ======================================

As in the message model, a ghost flag stops new traffic at any point. After
it agents send no LockAcquire and no release for a quarantined holder, and no
agent is quarantined or cancel written. Holders still release, and an idle
agent still arrives at a barrier whose count is above zero, so that the
generation can finish. A barrier with N at 3 whose third participant is
quarantined never finishes, and the specification leaves it to software,
which cancels it. The model writes that cancel only once every agent that is
not quarantined is parked on the barrier.

The two table rows for a free lock with waiters need a plain store, so they
have no cover.

What the sync model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- Plain loads and stores, poisoned and malformed words, and malformed
  requests. The rows for a free lock with waiters and the poisoned answers of
  a bad word are not reached.
- An arrival whose N is zero or not above the count. Every arrival of a
  search has the same N, so that error row is not reached.
- Everything before the execute stage: trackers, recalls, memory, the atomic
  line cache and tracker retirement (design review SY-1). A request joins the
  line of its word when it is sent.
- A full set of lookup slots. Three agents with one request each never fill
  the four slots.
- The release of a quarantined agent, and reset.
- The registers, the counters and the error log.
- Result values, apart from the barrier generation of a waiter, and the home
  ID of an answer.
- The response channel's round robin. Egress takes or stalls in any cycle,
  which includes every round-robin order, and answers sent at execution reach
  their agent at once.
- A slower wake queue. An answer is offered from the cycle after it is ready,
  as the specification gives, and no later.
- More agents, entries or words, and a lock and a barrier on one line, whose
  requests would execute in a single order.
- The quarantine window together with two entries or N at 3, which no single
  run holds (see `Run and results`_).

Run and results
~~~~~~~~~~~~~~~

``sync_unit`` is the size that was asked for. Two entries are the fewest at
which a park meets a full table while another word still waits, and three
agents let a holder, a waiter and a requester meet on one lock, or two
waiters and a completing arrival on the barrier. At this size the model
could not also hold the quarantine window. ``sync_unit`` therefore runs with
every request seeing a quarantine at once, and ``sync_window`` checks the
window with one entry and N at 2. One entry still lets a request park behind a
quarantined holder, a quarantined agent park on the barrier, and a park
find the table full. It leaves out two waiters of one word, which the
window does not need, because the removal answers every waiter it finds.

Only a request that is on its way can act on the old mask. A request sent
after the quarantine does the same in some other order of the events, so the
model opens the window only while a request that could miss the quarantine
(one of the agent's own, or one on a lock that the agent holds) is on its
way, and closes it once no such request has made its lookup. Each execute
in the window picks how many clocks old its mask is. At the size of
``sync_unit`` this model reached 6.7 million states, and its liveness proof
went on at a few hundred states a second, so we stopped it after a few
minutes. Earlier forms of the window, which kept it open longer, reached
10.4 and 19 million states.

The figures come from ``make MODEL_THREADS=2 model-run-sync_unit`` and
``model-run-sync_window``, not from the same ``make model`` as those in
`Results`_, and ``make test-sync`` ran beside them. The first pass of each
run hits every cover but those listed, so it does not try liveness, and the
second pass proves liveness without covers.

=============== ====== ======= ========= ========== ============ ==============
Run             Agents Entries N         States     Covers (s)   Liveness (s)
=============== ====== ======= ========= ========== ============ ==============
``sync_unit``   3      2       2 and 3   2,360,032  118          253
``sync_window`` 3      1       2         2,075,056  61           131
=============== ====== ======= ========= ========== ============ ==============

Both passes of both runs found no error. ``sync_unit`` does not reach the
three covers of the window, and ``sync_window`` does not reach a barrier
completion that wakes two waiters.

The variants run on one thread and fail at once. ``unfixed_sync_lookup`` and
``unfixed_holder_quarantine`` run without the quarantine window, as
``sync_unit`` does, so that they fail with the traces below.

============================== ====== ======== ==================================
Variant                        States Time (s) Fails with
============================== ====== ======== ==================================
``unfixed_sync_lookup``        7,722  0        barrier completion leaves a waiter
                                               parked
``unfixed_holder_quarantine``  12,731 1        lock waiter parked behind a holder
                                               that will release
``unfixed_quarantine_cover``   21,852 0        lock waiter parked behind a holder
                                               that will release
============================== ====== ======== ==================================

``unfixed_sync_lookup`` (design review SY-2, a slot keeps its compare as made)
  With N at 2, A1 and A2 send BarrierArrive and both make their lookups in the
  same cycle, on an empty table. A1 executes, counts 1 and parks. A2 executes
  in the next cycle and completes the barrier, but its slot never saw A1's
  park, so A1 stays parked into the next generation. A LockRelease whose
  lookup was made before an acquire parked frees the lock the same way and
  strands the waiter.

``unfixed_holder_quarantine`` (design review SY-4, a quarantine answers only the agent's own waiters)
  A1 takes the lock and A2 parks behind it. A1 is quarantined, A2 stays
  parked, and once traffic stops no agent can release the lock. With this
  invariant removed the same trace ends in the deadlock check.

``unfixed_quarantine_cover`` (a park made on the mask from before a quarantine is left in the table)
  A1 and A2 send LockAcquire, and A1 is quarantined. In the two clocks after
  the quarantine, A1's request takes the lock on the old mask and A2's request
  parks behind A1, also on the old mask. The quarantine found no waiter
  when it took effect, so A2 stays parked until some other agent happens to
  release the lock. A barrier arrival of the quarantined agent itself can park
  in the same way, and the next completion would then answer it done.

Decisions of the sync model
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The specification gives the outcome of each request, but the model needed
these rules on the timing of one cycle:

1. Within a cycle the cancel and quarantine removals come first, then the
   execute stage's reduce and table writes, then egress, and the wake queue
   picks its next answer last, among every entry ready by then. A request
   that executes in the cycle of a quarantine sees it, unless it reads the
   mask from before, which ``sync_window`` allows in the two clocks after a
   quarantine.
2. A compare bit is read only while its entry is parked. Every park rewrites
   its entry's bit in every slot and in a pending cancel, including a slot
   loaded in that cycle, whose compare read the table before the park.
3. The free entry is taken from the entries' state in the execute stage, so
   an entry that egress frees in one cycle is used by a park in the next.
4. A cancel makes its compare when it is written and takes effect at the
   earliest one cycle later. A request that parks after that stays parked.
5. A quarantine that finds its agent's handover answer in the wake queue
   leaves that answer alone and poisons the other waiters of the lock,
   because their recorded holder is now the agent.
6. A request that misses a quarantine, as the two-cycle rule allows, is
   handled as if it had executed just before it, so the quarantine's removal
   also answers what the request parked. Without that a waiter is stranded
   (``unfixed_quarantine_cover``). The specification now states this rule in
   "Quarantine and cancel".

Directed tests from the sync model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The unit is not yet connected, so these are in its own testbench, in
``tb_sync_model``. Its reference models may miss a quarantine that rose in
the cycle of an execution or in the two before, and then apply it again after
the request.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Stimulus
     - Expected outcome
   * - sync_model_lookup_barrier
     - With N = 2, two BarrierArrive requests on one word are both looked up
       before the first executes, and execute in consecutive cycles. The
       second lookup is made two cycles before, one cycle before and in the
       cycle of the first one's park.
     - The first parks and the second completes the barrier, and both are
       answered done, the first through the wake queue. The table ends
       empty.
   * - sync_model_holder_quarantine
     - A1 holds the lock and A2 is parked on it, and a waiter of another
       lock is parked behind its holder. A1 is quarantined.
     - A2 is answered with status poisoned, the other waiter stays parked
       until its holder releases, and the table ends empty.
   * - sync_model_quarantine_same_cycle
     - A1 holds the lock, and A1 is quarantined in each cycle from three
       before to three after the execution of A2's LockAcquire. Then the same
       around A1's own BarrierArrive with N = 2, followed by arrivals of other
       agents until the barrier completes.
     - A2 is answered with status poisoned and A1's arrival with status
       error, at once or through the wake queue. Neither stays parked, the
       completion wakes only the other agents and the table ends empty.


Line reduction model
--------------------

The reduction model (``model/lhn_reduce.m``) checks ReduceLine against the
line's chain, the atomic line cache and its slots, the tracker's line buffer
and the plain requests and evictions that meet it. It was written from the
"Line reductions at home" section of the architecture and the findings RD-1
to RD-5 of the design review, before the tracker and line cache RTL. It is a
model of its own because the message model has no slots, op queue or line
buffers, and adding them there would change every existing run.

Contents
~~~~~~~~

================== ============================================================
Part               Contents
================== ============================================================
Agents             two, each with one request outstanding, and a shared copy
                   per line taken by ReadShared. An agent sends the two
                   operand beats of a reduction after its DBID and the CompAck
                   of a read after its data.
Requests           ReadShared, WriteNoSnp, one atomic and ReduceLine, on two
                   lines
Trackers           two, each with a line buffer that holds the merged line,
                   then a victim on its way to memory, then the operand
Chains             one per line in acceptance order
Directory          a presence bit per agent and line, and a directory victim
                   entry per line that invalidates the sharers and is the
                   head of its line until its acks are in
Atomic line cache  one slot with its tag, victim, flushing and poisoned flags,
                   the pins derived from the reductions that hold it, and one
                   op queue in line order
Memory             one copy per line with a poison flag. A victim write
                   leaves the line buffer at any later time, as when AXI W is
                   held back.
Errors             an uncorrectable error in a slot at any time, and a
                   quarantine of a reduction's requester between its DBID and
                   its last beat
================== ============================================================

A head atomic or reduction whose line is not in the cache invalidates every
copy, takes the line from memory once the last ack is in and installs it,
choosing a victim first if no slot is free. The atomic executes at its
install. The reduction pins the line at its install and sends its DBID once
the victim has left its buffer. A reduction that is not the head gets its
DBID when its line is open in the cache (valid, not a victim, not flushing
and not poisoned) and everything ahead of it on the line is an atomic or a
reduction with its DBID. It joins the op queue once its two beats are in and
nothing ahead of it is left in the chain. A plain request at the head of a
line that is in the cache marks the slot flushing, and the slot is written to
memory and dropped once no op of the line is queued. A poisoned slot takes
the ops that reach it until its last pin ends, and each of them completes
with status poisoned. A reduction whose requester is quarantined goes through
the chain and the op queue like the others and leaves the queue without
writing.

Responses reach the agent at once, since the message model checks their
races on the response channel. As there, data is one ghost bit per copy
(fresh when it holds the last write of its line in home order), and fields
that no later step reads are undefined. Every request also takes a ticket
per line at acceptance. The tickets of a line count down at each effect (a
read's data, a write to memory, an execution, or an end without writing),
so a request must take effect with ticket 0.

Checks
~~~~~~

====================================== ======================================
Check                                  How
====================================== ======================================
Line order                             assertion that every request takes
                                       effect with ticket 0
Every read returns the last write      invariant that every shared copy is
                                       fresh, assertions that a read, an
                                       atomic's merged line and a queued
                                       op's slot are fresh when used
Exactly-once completion and DBID       assertions that an agent gets one
                                       Comp and at most one DBID per request,
                                       that a reduction's good Comp follows
                                       its data, and that no Comp precedes
                                       the last invalidation ack
No pinned line leaves the cache        invariant that every pin's slot holds
                                       its line, and assertions at the victim
                                       move and at the flush
Own line                               assertion that a queued op's slot is
                                       valid and holds the op's line
Operand and victim                     assertion that no operand beat is
                                       written while the buffer holds a
                                       victim
Cache and directory                    invariants that a cached line has no
                                       copies, that a line is in at most one
                                       slot and never in a slot and a victim
                                       buffer at once, and that no tracker
                                       acts while a directory victim holds
                                       its line
Deadlock                               rumur's stuttering deadlock check
Progress                               liveness: from every state, once new
                                       requests stop, every request completes
                                       and every tracker frees
====================================== ======================================

Covers show a reduction that meets a plain request (and the drain of its
queued op), an install that evicts a line, another reduction, a directory
victim, a line chosen as a victim and a line being flushed, an install that
waits with every slot pinned, an error on a pinned line, a head reduction
whose install is poisoned, and a quarantine before and after the first beat.

Runs and variants
~~~~~~~~~~~~~~~~~

``reduce_lines`` runs the model file as it stands: two agents, two lines, one
slot and two trackers, with every request kind and both errors. One slot is
the fewest at which an install must evict, and two agents and two trackers
let a reduction meet a plain request, another reduction or an install of the
other line. The figures come from ``make MODEL_THREADS=2
model-run-reduce_lines`` on an otherwise idle machine.

================ ======= ============ ============== ===========================
Run              States  Covers (s)   Liveness (s)   Result
================ ======= ============ ============== ===========================
``reduce_lines`` 649,958 38           38             no error, every cover hit,
                                                     liveness proved
================ ======= ============ ============== ===========================

The same model with three agents and three trackers (WriteNoSnp left out)
had passed 21 million states with 390,000 still queued when it was stopped at
ten minutes, so it is not a run.

Each variant brings back one rule that a review fix replaced.

================================= ====== ======== ================================
Variant                           States Time (s) Fails with
================================= ====== ======== ================================
``unfixed_reduce_victim_left``    17,768 0        operand overwrote a victim in
                                                  the buffer
``unfixed_reduce_victim_absent``  38,644 1        pinned line left the line cache
``unfixed_reduce_poison_pin``     1,154  0        no pinned line leaves the line
                                                  cache
================================= ====== ======== ================================

``unfixed_reduce_victim_left`` (RD-1, DBID at the install)
  A1's atomic on Y installs Y in the only slot. A0's ReduceLine X then heads
  X, takes X from memory, chooses Y as its victim and installs X, moving Y
  into its line buffer. It sends its DBID at once, and A0's first operand
  beat lands in the buffer while Y has not yet left for memory.

``unfixed_reduce_victim_absent`` (RD-4, a victim's tag counts as present)
  A1's atomic on X installs X, and A0's ReduceLine X, accepted behind it, has
  no DBID yet. A1's atomic on Y then chooses X as its victim. A0's reduction
  sees X's tag still valid with only an atomic ahead, gets its DBID and pins
  X, and the install moves X out of the slot.

``unfixed_reduce_poison_pin`` (RD-2, a poisoned line is dropped at once)
  A1's ReduceLine X installs X and pins it. An uncorrectable error hits the
  slot, and the line is written out poisoned and dropped while the pin
  stands. The operand would then queue for a slot that no longer holds X.

What the reduction model leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

- Owners, recalls and forwards, WriteBack and Evict, Retry and the writeback
  reserve. Copies are shared only, and the message model checks the rest.
- The DBID and data of WriteNoSnp, which writes memory once its acks are in.
- Byte masks, malformed reductions, poisoned operand beats and the ingress
  errors. Beats are counted, not valued, and a reduction adds to the whole
  line.
- Values, and the lanes' forwarding between the scalar ALU and the lanes
  (RD-3). Ops execute one at a time at the queue head.
- Cycles. The DBID rule may fire at any time once its condition holds, which
  includes the acceptance, wake-up and install events, but a stall from a
  missed event (RD-5) is not checked. For the same reason the victim choice
  in a cycle that sets a pin is not modelled apart from RD-4's victim tag.
- A quarantined agent's later traffic. The agent starts again at once, as if
  released, and its copies are kept.
- More slots, lines, agents or trackers. With one slot no two lines are
  cached at once.

Decisions of the reduction model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

1. A head atomic or reduction installs its line only after the last
   invalidation ack, so a line in the cache never has a copy and a later op
   on it can answer at once.
2. The DBID rule also asks that every reduction ahead on the line already has
   its DBID, so the DBIDs of a line go out in chain order. Without this a
   later reduction can pin the line while an earlier one waits for a poisoned
   line to be dropped, and neither moves.
3. An atomic that heads its chain on a poisoned line still held for pins goes
   to the op queue and completes with status poisoned. Waiting for the drop
   deadlocks against a pinned reduction behind it. A reduction without its
   DBID waits for the drop and then completes poisoned from memory, with no
   DBID.
4. A head reduction whose installed line is poisoned before its DBID ends
   with status poisoned and no DBID.
5. A reduction whose requester is quarantined after its DBID keeps its place.
   It joins the op queue in line order, leaves it without writing and then
   ends its pin.
6. A request for a line that is chosen as a victim, or whose victim is still
   in a line buffer, or that a directory victim entry holds, waits until the
   victim has left for memory, and then reads memory.
7. The victim choice never picks a line that is pinned, flushing, poisoned or
   has ops queued, and a line chosen as a victim takes no new op.
8. A flush drops its line once no op of the line is queued. No pin can be left
   by then, because no reduction gets a DBID behind a plain request.

Decisions
---------

These rules were open before the models were written. The models need them to
pass, and the specification must state them.

Message protocol:

1. A resent recall or forward is settled by the first answer that carries the
   line (snoop data or FwdDone). An answer without data (InvAck or NoCopy) is
   final only once every attempt sent to that agent has been answered. This
   replaces the rule that a NoCopy to the first attempt acts at once, and it
   also covers recalls, for which no such rule existed.
2. An agent forwards only from E or M. A forward that finds the line in S or I
   is answered NoCopy and sends nothing to the requester, because after a
   forward-shared the owner is left in S and a repeated forward would send the
   line again.
3. A tracker that resent a snoop stays at the head of its line, and its owner
   ID stays in use, until every attempt is answered. Holding only the owner ID
   is not enough, because a late attempt can still reach an agent that has
   taken the line again.
4. An agent whose writeback waits for its data-buffer ID and that answers a
   snoop with the dirty data is left with no copy, after a forward-shared as
   well. Its writeback then gets Comp without DBID.
5. WriteBack and Evict drop the cache line when they are sent. The dirty data
   of a writeback stays in the writeback buffer until a DBID or a snoop takes
   it.
6. An agent does not drop a shared copy silently while it has a request to the
   line outstanding.
7. A credit grant may reach the agent before the Retry it belongs to. The agent
   keeps the grant until it has a retried request of that class, and with two
   such requests it may use the grant for either.
8. Forwarded data is clean at the requester (S or E), and the requester may
   write the line as soon as it has E, before the owner's dirty copy reaches
   the home.

Directory pipeline:

9. A source whose set matches one of the four lookups ahead is offered even in
   a cycle whose bank is being written, because it reads nothing. Without this
   a burst on one set stalls in every write slot.
10. The busy-way mask at D3 is the tracker table as read in D1 plus the way
    touched by every older lookup of the same set among the four ahead, not
    only the one whose row is bypassed.
11. The victim tag carried in a bypassed row stays in the row down a chain of
    bypasses. Carrying only the victim of the lookup that made the row fails
    (see `Counterexamples`_).
12. A victim entry is taken at D3, so later D3 decisions see it as used. It is
    written at D4 and seen by D1 checks and by the hazard CAM from the next
    cycle. The tracker table records a tracker's way at D4, seen by D1 from
    the next cycle.
13. A lookup that finds its line in the victim buffer waits until no victim
    entry holds the line, checked every cycle, so an entry that finished while
    the lookup was in flight does not strand it.
14. A replay decided at D3 that sees, before its D4, a tracker or victim entry
    of its set free (busy-ways replay) or any victim entry free or released
    (full-buffer replay) is not parked. Its tracker looks up again.
15. A victim entry held for the oldest full-buffer replay and not used by that
    lookup at D3 goes to the next full-buffer replay, or becomes free.

Line blocks, once the CompAck wait leaves the tracker:

16. A line block answers to a home ID of its own, which the data or Comp
    carries in place of the tracker's. With the tracker's home ID, the same
    agent can be sent a second data response under that ID while its first
    CompAck is still on its way, and the CompAck then matches two waiters.
17. A waiting line block is cleared by its CompAck, never by a tracker that
    retires. A request that waits behind it looks up when it clears, even if
    every tracker is free by then.
18. Only data or a Comp that the home sends takes a line block. A request
    served by a forward keeps its tracker until the CompAck, and so does a
    request that finds every line block taken.

Counterexamples
---------------

Each trace below is the shortest the checker found. The variant names are the
``make model-variants`` targets, and each is the listed rule brought back.

``unfixed_writeback_snoop`` (agent answers NoCopy while its writeback waits)
  A1 gets X in E by ReadShared and writes it, then sends WriteBack X. A2's
  ReadNoSnp X, accepted before the writeback, recalls A1 once A1's ReadShared
  retires. A1 answers NoCopy because its writeback holds the data, the home
  returns memory data to A2, and the assertion on ReadNoSnp data fails. An
  atomic or a forward in place of the ReadNoSnp loses the data the same way.

``unfixed_forward_ack`` (CompAck settles the forward)
  A1 owns X dirty. A2's ReadShared forwards to A1, which sends the line to A2
  and the dirty copy home. A2's CompAck reaches the home first and settles the
  forward, the dirty copy arrives for a settled attempt and is dropped, and
  memory stays old. A0's ReadNoSnp X then returns stale data.

``unfixed_nocopy_wait`` (NoCopy to the first attempt acts at once)
  A1 holds X in E. A0's ReadShared forwards to A1, and the forward is resent.
  Attempt 1 reaches A1 first: A1 sends the line to A0, keeps S and answers
  FwdDone. Attempt 0 then finds A1 in S and is answered NoCopy, which reaches
  the home first. The home reads memory and sends A0 a second data response.
  The same rule fails for recalls. With A1 owning X dirty and A0's ReadNoSnp
  recalling it, A1 answers attempt 0 with the data and attempt 1 with NoCopy.
  If NoCopy arrives first and settles the recall, A0 gets memory data and the
  dirty data is dropped.

``unfixed_forward_repeat`` (an agent in S acts on a forward)
  A1 holds X in E. A0's ReadShared forwards to A1, which sends the line and
  keeps S. The resent forward reaches A1 in S, and A1 sends the line to A0 a
  second time.

``unfixed_owner_hold`` (the tracker retires with an attempt still out)
  A1 gets X in E from T0 and writes it. A0's ReadNoSnp X takes T1 and, once
  T0 has retired, recalls A1. A1 answers attempt 0 with its data and sends
  ReadShared X again, which takes T0 and waits behind T1. The recall is resent
  to A1, and T1 takes the data of attempt 0 and retires with attempt 1 still
  out. T0 looks up and sends A1 the line in E, and the old attempt 1 reaches
  A1 before that data. Before the check on snoops that overtake data was
  added, the shortest trace was the review case of a late answer accepted by
  the next user of the owner ID. A1 holds X in E, A0's ReadShared (T1)
  forwards to A1, which answers attempt 0 with FwdDone, and A0 then sends
  CleanUnique X. A1, now in S, answers the resent attempt 1 with NoCopy, and
  T1 retires while that NoCopy is in flight. A0's CleanUnique takes T1 and
  invalidates A1 on attempt 0, the old NoCopy (owner ID T1, attempt 1) is
  taken as A1's answer to it, and A0 gets E while A1 still holds S. The first
  trace does not reuse T1 at all, so the line must be held as well as the
  ID.

``unfixed_lost_snoop`` (snoop data without beat 0 is taken as whole)
  A1 gets X in E and writes it. A0's ReadNoSnp X recalls A1, which answers
  attempt 0 with its dirty data. Beat 0 is dropped for parity, the home takes
  the answer at beat 1 and writes it over memory as if whole, and A0 gets the
  old bytes of beat 0 unpoisoned. The same rule lets a last timeout make a
  held NoCopy final, with the recall's data answer dropped, and no snoop
  marked lost.

``unfixed_forward_serve`` (the home serves a forward after its CompAck)
  A1 holds X in E. A0's ReadShared forwards to A1, which sends A0 the line and
  FwdDone home. A0 takes the line and sends its CompAck. The forward is resent,
  A1 answers attempt 1 from S with NoCopy, which is held, and the FwdDone is
  dropped for parity. The CompAck arrives, the last timeout settles the job,
  and the home sends A0 a second line, which A0 rejects.

``unfixed_stray_answer`` (an answer counts without its agent being snooped)
  A1 holds X in E. A0's ReadShared forwards to A1, which serves attempt 0 and
  sends FwdDone. The forward is resent and A1 answers attempt 1 from S with
  NoCopy, which is held. A0, which the job never snooped, sends an answer with
  the job's home ID and attempt 0. Counted as the answer of attempt 0, it makes
  the held NoCopy final, and the home sends A0 memory data while A1's line is
  still on its way.

``unfixed_settle_wait`` (a timeout with nobody silent settles the job)
  A1 gets X in E and writes it. A0's ReadNoSnp X (T1) recalls A1, which
  answers attempt 0 with its data and sends ReadShared X again (T0, behind
  T1). The timeout of attempt 0 finds A1 silent and resends. The home then
  takes the data of attempt 0, and the timeout of attempt 1 finds nobody
  silent and settles the job with attempt 1 still out. T1 retires, T0 sends
  A1 the line in E, and the old attempt 1 reaches A1 before that data. With
  an invalidation in place of the recall, the old InvAck is taken by the next
  job of the home ID, which is the longer trace of design review R-5.

``unblocked_compack_table`` (the line is released with the tracker)
  This runs line blocks that do not hold their line. A1 and A2 send
  ReadShared X. A1's request takes T0, finds X in I and sends A1 the data in
  E with a line block's home ID. T0 now waits only for the CompAck, so it
  retires. A2's request, next on X, looks up at once, finds X owned by A1 and
  forwards to it, and the forward reaches A1 while A1's data is still on its
  way. Without line blocks this is ruled out by holding the tracker until the
  CompAck, so the line block must hold the line in its place.

``unfixed_compack_id`` (a line block answers to its tracker's home ID)
  A1 sends ReadShared Y, which takes T0 and gets the data in E. The data
  takes the only line block, which in this variant keeps T0's home ID. A1
  sends its CompAck, T0 retires and the line block waits for the CompAck on
  Y. A1 then sends ReadShared X, which takes T0 again and gets its data under
  the same home ID, with no line block free. A1's first CompAck now arrives
  and matches both the line block of Y and T0's wait for X's CompAck, and the
  home cannot tell which one it answers. Taken as X's, it would free X early
  and leave Y blocked behind a CompAck that A1 has already sent. A line
  block's own home ID (decision 16) removes the ambiguity.

``unfixed_victim_carry`` (DR-03, no victim tag in the bypassed row)
  T1 holds V in set 1 and retires just after T2's lookup for A in set 1
  issues. T2 evicts V at D3. T1 comes back for V and issues in the next cycle.
  It takes T2's row, which no longer has V, and its D1 check ran before the
  victim entry was written, so it acts on V as absent while V's
  back-invalidation runs.

``partial_victim_carry`` (the row carries only its own lookup's victim)
  Three lookups of one set issue in consecutive cycles: M for line A evicts V,
  M' for line B takes M's row, and L for V takes M' row, which carries no
  victim. L misses V while the victim entry holds it. This needs three lines in
  a set, so the variant runs with three lines per set.

``unfixed_full_replay`` (DR-06, full-buffer replay waits for its own set)
  A lookup of set 1 moves a victim into the only victim entry. A lookup of set
  0 then needs a victim, finds the buffer full and is parked as a busy-ways
  replay of set 0. The victim entry finishes and wakes set 1 only, nothing of
  set 0 ever frees, and the model deadlocks once new requests stop.

``unfixed_replay_wake`` (replays are woken only once parked)
  T1 allocates X in set 1. T0's lookup for Y in set 1 issues in the next
  cycle, finds the only way touched by T1 and decides a busy-ways replay at
  D3. T1 retires while T0 is in D4, so the wake-up finds no parked tracker. T0 is
  parked after the event it waits for, and never looks up again. The same
  happens when a reserved victim entry is released in the cycle another
  lookup's full-buffer replay reaches D4, which the model found before the
  release counted as a free.

The forward's bound
-------------------

The home serves a forward marked lost unless the requester's CompAck has
arrived. The owner's line to the requester and the requester's CompAck are two
trips through the mesh beyond the snoop answers, so the specification bounds
them by the timeout of attempt 3 as well. The variant
``unbounded_forward_line`` drops that bound and fails with "second response in
flight for one request":

- Stimulus: A1 holds X in E. A0 sends ReadShared X, and the home forwards to
  A1 (attempt 0). A1 sends A0 the line in S and FwdDone home. The timeout
  finds A1 silent and resends (attempt 1), A1 answers NoCopy from S, and the
  home holds it. The FwdDone is dropped for parity. The line to A0 is still
  on its way when the last timeout expires.
- Expected: A0 gets exactly one line for its request.
- Seen: the job settles with attempt 0 open, so the snoop is marked lost. No
  CompAck has arrived, so the home sends A0 its own poisoned line, the second
  data response of the request.

With ``SNOOP_TIMEOUT`` at 50 and mesh trips of over 100 cycles, the two trips
break the bound. ``msg_resend_acked`` runs the same size with the bound and
finds no error.

Results
-------

``make model`` checks every run in two passes, each on three checker threads
under a limit of one hour. rumur tries a liveness property only at the end of
a search that found no other error, and a cover that is not hit counts as an
error. The first pass keeps the covers and must report exactly the listed ones
as unhit, so it never reaches the progress property of a run that lists any.
The second pass checks the same model file and size with every cover
statement deleted. It passes only if the checker prints that it is trying to
prove the remaining liveness constraints and then reports no error, and it
fails as well on a time-out or a missing line. rumur proves liveness on one
thread after the search, by sweeping the stored states until no more of them
can be shown to reach the property, so the second pass is the longer one.

``make model-variants`` runs each variant on one thread, so that the search
and its trace repeat.

The message model figures below come from one ``make -k -j2 MODEL_THREADS=2``
of every ``model-run-msg_*`` target and every variant of ``model/lhn_msg.m``,
on the 8-core build
machine, which other jobs shared at a load average between 6 and 10. The
times are the checker alone, and both passes searched the same number of
states.

===================== ========== ========== ============ ================================
Run                   States     Covers (s) Liveness (s) Result
===================== ========== ========== ============ ================================
``msg_agents``        709,550    36         152          no error, listed
                                                         covers unhit
``msg_credit``        638,757    27         143          no error, listed
                                                         covers unhit
``msg_lines``         600,545    36         109          no error, listed
                                                         covers unhit
``msg_lines_unique``  781,326    51         126          no error, listed
                                                         covers unhit
``msg_lines_atomic``  625,033    40         107          no error, listed
                                                         covers unhit
``msg_lines_clean``   1,476,074  101        255          no error, listed
                                                         covers unhit
``msg_lines_write``   729,303    57         112          no error, listed
                                                         covers unhit
``msg_resend``        223,543    10         43           no error, listed
                                                         covers unhit
``msg_resend_wait``   442,479    26         119          no error, listed
                                                         covers unhit
``msg_resend_acked``  666,372    24         147          no error, listed
                                                         covers unhit
``msg_resend_stray``  518,366    31         129          no error, listed
                                                         covers unhit
``msg_lines_resend``  300,535    20         42           no error, listed
                                                         covers unhit
``msg_agents_table``  771,630    38         172          no error, listed
                                                         covers unhit
``msg_lines_table``   1,231,247  76         223          no error, listed
                                                         covers unhit
===================== ========== ========== ============ ================================

Every run reported exactly the covers listed for it in ``model/model.mk`` as
unhit, and its second pass proved liveness.

The pipeline figures come from an earlier ``make model`` with
``MODEL_THREADS`` at 3 and a load average between 7 and 18. Their model
file has not changed since, and neither have those of the sync and
reduction models (see their own sections), so they were not run again.

===================== ========== ========== ============ =====================
Run                   States     Covers (s) Liveness (s) Result
===================== ========== ========== ============ =====================
``dirpipe_trackers``  1,444,309  11         73           no error, listed
                                                         covers unhit
``dirpipe_ways``      5,607,414  34         194          no error, listed
                                                         covers unhit
===================== ========== ========== ============ =====================

The full one-line message model with every opcode and Retry stays out of
``make model``, because runs of that size (3.5 to 7.9 million states) took
from a minute and a half to an hour, depending on the load. It was last
checked before the timeout and lost-answer rules were added, and not on the
present model file.

Every variant failed with the message recorded for it in ``model/model.mk``.
The checker stops at the first error, so the states are those searched
before the counterexample was found. The message variants come from the run
above and the pipeline variants from the earlier one.

============================ ======================= ======= ======== ==========================
Variant                      Configuration           States  Time (s) Fails with
============================ ======================= ======= ======== ==========================
``unfixed_writeback_snoop``  full model, one line    21,504  2        stale data
``unfixed_forward_ack``      full model, one line    102,781 8        stale data
``unfixed_nocopy_wait``      ``msg_resend``          4,297   0        second response in flight
``unfixed_forward_repeat``   ``msg_resend``          3,044   1        second response in flight
``unfixed_owner_hold``       ``msg_resend``          20,535  1        snoop overtook the data
``unfixed_lost_snoop``       ``msg_resend`` with one 3,430   0        stale data
                             answer dropped
``unbounded_forward_line``   the same                13,058  1        second response in flight
``unfixed_forward_serve``    ``msg_resend_acked``    57,036  4        unexpected data
``unfixed_stray_answer``     ``msg_resend_stray``    7,645   0        second response in flight
``unfixed_settle_wait``      ``msg_resend_wait``     38,374  4        snoop overtook the data
``unblocked_compack_table``  full model, line block  1,199   0        snoop overtook the data
``unfixed_compack_id``       ``msg_lines_table``     546     0        CompAck matches more than
                                                                      one waiter
``unfixed_victim_carry``     ``dirpipe_trackers``    56,789  1        lookup missed its line in
                                                                      the victim buffer
``partial_victim_carry``     see below               309,424 4        lookup missed its line in
                                                                      the victim buffer
``unfixed_full_replay``      ``dirpipe_trackers``    508,162 6        deadlock
``unfixed_replay_wake``      ``dirpipe_trackers``    15,144  1        deadlock
============================ ======================= ======= ======== ==========================

The full model is the one-line model with every opcode and Retry, as the model
file sets it. ``partial_victim_carry`` runs ``dirpipe_trackers`` with three
lines per set.

Directed tests from the models
------------------------------

Every counterexample above becomes a directed top-level test. The tests for
the lost-snoop, forward-serve, stray-answer and settle-wait variants and for
the known failure are not written yet, so they are not in the table. Agent names are
L2 models of the testbench, and X and Y are lines of one slice (Y in the same
directory set as X where the test says so). The tests that need a snoop
resent set a short snoop timeout.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - Test
     - Stimulus
     - Expected outcome
   * - test_model_wb_crosses_recall
     - A1 takes X in E and writes it. A0 sends ReadNoSnp X and A1 sends
       WriteBack X right after, so that the recall reaches A1 before the
       writeback's DBID.
     - A1 answers the recall with its dirty data, A0 gets A1's data, the
       writeback gets Comp without DBID, and memory holds A1's data.
   * - test_model_wb_crosses_forward
     - As above with A0 sending ReadShared X, so that A1 gets a forward-shared
       while its writeback waits.
     - A1 sends the line to A0 in S and the dirty copy home, the writeback gets
       Comp without DBID, and a later ReadNoSnp X returns A1's data.
   * - test_model_compack_before_forward_answer
     - A1 owns X dirty. A2 sends ReadShared X. The testbench holds A1's
       snoop-forward data on data-in until A2's CompAck has been taken, then
       A0 sends ReadNoSnp X.
     - The tracker retires only after A1's data arrives, memory holds A1's
       data, and A0 gets it.
   * - test_model_forward_resend_nocopy_first
     - A1 holds X in E. A0 sends ReadShared X. The forward's attempt 0 is held
       past the timeout, attempt 1 is delivered and answered with FwdDone, then
       attempt 0 is delivered and answered NoCopy, and NoCopy reaches the home
       before FwdDone.
     - The home sends no data, A0 gets exactly one data response (from A1), and
       the directory has A0 and A1 as sharers.
   * - test_model_recall_resend_nocopy
     - A1 owns X dirty. A0 sends ReadNoSnp X. The recall is resent, A1 answers
       attempt 0 with its data and attempt 1 with NoCopy, and NoCopy reaches
       the home first.
     - The home waits for attempt 0, A0 gets A1's data, and memory holds it.
   * - test_model_forward_repeat_shared
     - A1 holds X in E. A0 sends ReadShared X. The forward is served on attempt
       0, then the resent attempt 1 reaches A1 in S.
     - A1 answers attempt 1 with NoCopy and sends nothing, and A0 gets exactly
       one data response.
   * - test_model_late_answer_owner_reuse
     - A1 holds X in E. A0 sends ReadShared X, the forward is resent, A1
       answers attempt 0 with FwdDone and attempt 1 with NoCopy, and the
       testbench holds the NoCopy on the snoop-response channel. A0 then sends
       CleanUnique X.
     - The CleanUnique is not looked up, and its tracker ID is not reused,
       until the held NoCopy has been taken. A0 gets its completion only after
       A1's answer to the new invalidate, and A1 holds no copy once A0 has E.
   * - test_model_compack_table_block
     - A1 sends ReadShared X, and the testbench holds A1's CompAck. A2 then
       sends ReadShared X and A0 sends ReadShared Y.
     - The forward of X reaches A1 only after A1's CompAck has been taken.
       With a line block free, A1's tracker may serve Y meanwhile.
   * - test_model_compack_id_reuse
     - With every tracker but one busy on other lines, A1 sends ReadShared Y
       and the testbench holds A1's CompAck. A1 then sends ReadShared X, which
       gets the same tracker.
     - Y's data carries a line block's home ID, and X's data the tracker's
       or another line block's. X is served without waiting for Y's CompAck,
       and each CompAck frees its own line alone, in either order.
   * - test_model_victim_behind_eviction
     - Fill X's directory set, then send a request for a line of the set that
       evicts V while a request for V follows one, two, three and four cycles
       behind.
     - Each request for V waits for V's victim entry and then looks up again,
       and V is never in the array and the victim buffer at once.
   * - test_model_victim_bypass_chain
     - In one directory set, issue three lookups in consecutive cycles: one
       that evicts V, one for another line of the set, and one for V.
     - The lookup for V reports V in the victim buffer and waits for it.
   * - test_model_full_victim_replay
     - Fill the victim buffer with entries of other sets whose recalls are
       answered late, then send a request that needs a victim in a full set
       with no busy way.
     - The request replays for a full buffer and completes when the first
       victim entry frees, with no other traffic.
   * - test_model_replay_free_in_flight
     - Hold every way of set S busy with active trackers, send a request that
       needs a victim in S, and retire the busy trackers in the cycles while
       its lookup is in D3 and D4.
     - The request looks up again and completes with no other traffic.
   * - test_model_reduce_victim_held
     - With the atomic line cache full of lines that are not pinned, A0 sends
       ReduceLine X for a line not in the cache, so that its install evicts a
       dirty line V, and the testbench holds AXI W back.
     - The DBID reaches A0 only after V's write data has left, memory holds
       V's data, and X holds the reduction's result.
   * - test_model_reduce_after_victim_choice
     - A1's atomic on X installs X. A0 sends ReduceLine X, and an install for
       another line chooses X as its victim in the cycle before A0's request
       is accepted, and in the cycles just before and after.
     - A0's reduction gets no DBID on the leaving line. It reads X from
       memory after X's victim write, installs it again, and its result
       holds the atomic's and the reduction's updates.
   * - test_model_reduce_pinned_poison
     - A0's ReduceLine X installs X and gets its DBID, and the testbench
       injects a double-bit error into X in the cache before the operand
       beats, with and without a scalar atomic on X queued ahead.
     - X stays in its slot until the reduction ends. Every op on X completes
       with status poisoned, nothing is written, and X is then written to
       memory poisoned.
   * - test_model_reservation_released
     - With two full-buffer replays waiting, free a victim entry so it is held
       for the older one, and make the older one hit on its next lookup in the
       cycle the younger one's replay reaches D4.
     - The entry goes to the younger replay, which completes with no other
       traffic.
