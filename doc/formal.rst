Formal proofs
=============

Three coherence properties, the order of line reduction DBIDs, and the waiter table
of the barrier and queue-lock unit are proved with SymbiYosys. Each one is proved on the unit that owns it, inside a
harness that plays the rest of the block, and the harness keeps to stated
assumptions about what the other units do at that unit's ports. The proofs are
unbounded (k-induction or PDR), so a pass holds for every reachable state of the
harness and not only for a number of cycles. ``make formal``
runs them all, two at a time, and fails unless every proof ends with PASS. A
failed, undecided or timed-out proof, or one that does not run, fails the target.

The same properties are written again as concurrent assertions in bound checkers
(``dv/checkers``), so every top-level test checks them on the full lhn36 build as
well.

Proof build
-----------

The proofs use reduced configuration packages, each picked by its file list. The
ownership and retirement proofs share ``dv/formal/lhn_formal_cfg_pkg.sv``
(``lhn_formal.f``). The hazard proof has its own, ``dv/formal/lhn_hazard_formal_cfg_pkg.sv``
(``lhn_hazard_formal.f``), because the hazard unit's state grows with every tracker and
the unit takes any power of two of trackers from 4. The units are the RTL of the
shipped builds, unchanged.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Ownership and retirement
     - Hazard head and grant order
   * - Requester agents
     - 3, presence as a 3-bit vector
     - 3
   * - Directory sets x ways
     - 8 x 16
     - 8 x 16 (not used by the unit)
   * - Trackers
     - 16
     - 4
   * - Victim entries
     - 2
     - 2
   * - Line blocks
     - 2 (the fewest the line block unit accepts)
     - 2
   * - Home ID and transaction ID widths
     - 5 and 2
     - 3 and 2
   * - Line address
     - 42 bits
     - 42 bits

The lhn128 pointer format of the presence field is not covered by the proofs.

Results
-------

.. list-table::
   :header-rows: 1
   :widths: 22 18 14 16 30

   * - Property
     - Unit
     - Engine
     - Method
     - Run time
   * - Exclusive ownership (``dir_exclusive``)
     - ``lhn_dir_decide``
     - smtbmc, bitwuzla
     - k-induction, depth 2
     - PASS, 10 s
   * - One head per line (``hazard_head``)
     - ``lhn_hazard``
     - smtbmc, bitwuzla
     - k-induction, depth 1
     - PASS, 1 min 12 s to 1 min 49 s
   * - Bounded retirement (``tracker_retire``)
     - ``lhn_tracker_entry``
     - abc pdr
     - PDR
     - PASS, 2 min 21 s to 3 min 14 s
   * - Reduction grant order (``hazard_grant``)
     - ``lhn_hazard``
     - smtbmc, bitwuzla
     - k-induction, depth 1
     - PASS, 16 s to 20 s
   * - Reduction grants reachable (``hazard_grant_cover``)
     - ``lhn_hazard``
     - smtbmc, bitwuzla
     - cover, 16 steps
     - PASS, 29 s, every cover reached by step 6
   * - Waiter table (``sync_table``)
     - ``lhn_sync``
     - smtbmc, bitwuzla
     - k-induction, depth 3
     - PASS, 3 s to 4 s
   * - Waiter table outcomes reachable (``sync_table_cover``)
     - ``lhn_sync``
     - smtbmc, bitwuzla
     - cover, 24 steps
     - PASS, 15 s, every cover reached by step 6
   * - Retirement flows reachable (``tracker_retire_cover``)
     - ``lhn_tracker_entry``
     - smtbmc, bitwuzla
     - cover, 16 steps
     - PASS, 5 s, every cover reached by step 9

The run times are wall-clock times from two ``make formal`` runs, measured with other
engineers' synthesis and simulation jobs on the machine (load average 14 to 17 on
eight cores), so they are upper figures. The cover run was started on its own
afterwards. Each proof stops at 30 minutes. ``make formal`` runs two proofs at a time
(``FORMAL_JOBS``) and took 2 min 23 s and 3 min 15 s in all. On the final tree, with
less load, it took 57 s (4 s, 35 s and 41 s for the three proofs). That is under ten
minutes, so ``.ci/run`` runs ``make formal`` on every landing, beside the mutants
where it has four cores or more. With the waiter table
proof added, one ``make formal`` run took 4 min 22 s under a load average of about 25,
of which ``tracker_retire`` took 103 s and ``sync_table`` 3 s. With the sync unit's
head flags, ``sync_table`` run alone takes 5 s.

Exclusive ownership
-------------------

A directory entry in the O state names exactly one agent, and an E grant leaves only
when no other copy stays recorded. We prove this on the decide stage (D3), which is
where every entry is made or changed. The harness keeps one directory set in a
register and writes the decide stage's new row back after every lookup. This is what
the RAM, the SECDED correction and the bypass of younger lookups give the next lookup
of the set, and the directory unit tests check that part.

One line of the set is watched. Its tag is chosen freely by the solver and then held,
so the result covers every line. The assertions are:

* ``owned_single_agent``: the watched line's entry among the enabled ways is in state
  I, S or O, and in O its presence vector has exactly one bit set.
* ``one_entry_per_line``: the watched line has at most one entry among the enabled
  ways. The first property needs this one, because the hit entry is the OR of every
  matching way.
* ``exclusive_grant_alone``: when a lookup of the watched line is not replayed and
  grants E, every agent recorded in the line's entry other than the requester (and
  not quarantined) is a target of the lookup's invalidate, recall or forward-unique,
  and the entry written for the line is O with the requester alone. Only E is granted
  by the home; an agent makes M from E.

The assumptions are:

* Lookups come from the agents of the build.
* A way that fails decode stays disabled until a broadcast-set clear rewrites it as
  invalid, and a clear does not share its cycle with a lookup.
* Every other input of the stage is free in every cycle: the busy ways, the
  quarantine mask, the victims carried by older lookups, the victim buffer state and
  broadcast mode.

Checker: ``lhn_dir_owner_chk`` checks, at every lookup in D3 of lhn36, every enabled
way of the row read and of the row written, and the E grant rule.

One head per line
-----------------

No two heads share a line, counting trackers and line blocks, and a request that is
accepted while a victim entry holds its line does not act on the line before that
entry finishes. A tracker heads its line from its head pulse until it retires, or
until it installs its line in the atomic line cache and so hands the line to the
cache. A line block heads its line from the cycle after its tracker retires and
passes it the CompAck wait until the cycle after its release reaches the hazard unit.
A victim entry heads its line from the cycle after the directory moves it in until
the cycle it retires. The harness drives the hazard unit's ports and plays the
ingress, the trackers with their line blocks, the victim engine and the atomic line
cache. The assertions are ``one_head_per_line`` and ``victim_entry_first``.

For the victim rule the harness keeps, for each tracker, the victim entries it has to
wait for. A request accepted while trackers are active on its line waits for the
same entries as they do, one that finds only a line block waits for none, and any
other request waits for the active victim entry of its line. ``victim_entry_first``
checks that a tracker with an entry still to wait for gets no head pulse and that the
line cache picks no op or flush for it. The line cache takes a pick at the clock
edge, so a pick in the cycle the entry retires counts as coming after it.

As an example, a victim entry holds line A and no tracker is active on A. A ReadShared
of A is accepted and linked behind the victim entry. A ReadUnique of A accepted next
is linked behind the ReadShared and waits for the same entry. Neither may get its
head pulse before the victim entry retires.

The property leaves out the following cases.

* A tracker that was accepted before the victim entry was made, and every request
  linked behind it. Its line may already have a head that has not looked up, and
  that lookup replays until the victim entry finishes, so the tracker and the victim
  entry can hold the line together by design.
* The atomic line cache as a head. A tracker that moves into the op queue leaves its
  chain, and the proof does not check that a non-atomic request waits for the cache
  to drop its line.
* Resets after the first cycle, and builds larger than the proof build. The lhn36
  sizes rest on the checker below.

The assumptions are listed below. Each one follows from the specification except
where the reason says otherwise, and each is also checked by an assertion of
``lhn_hazard_head_chk`` in every top-level test.

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Assumption
     - Reason
     - Checker assertion
   * - The ingress allocates only a tracker that has retired.
     - A tracker serves one request at a time.
     - ``alloc_tracker_free``
   * - A tracker retires only after its head pulse or after it moved into the line
       cache queue.
     - Only the head of a line acts on it, and a queued atomic is answered by the
       line cache.
     - ``retire_after_head``
   * - Only a tracker that heads its line installs it, and not in the cycle it
       retires.
     - A line enters the cache when a head atomic on it has executed. The harness
       also asks for an atomic, which the checker does not see.
     - ``install_by_head``
   * - A victim entry is moved in only while free and retires only while active.
     - A victim takes an available entry.
     - ``victim_alloc_free``
   * - A victim entry is not made for a line that an active victim entry holds.
     - The move takes the line out of the directory, and every lookup of the line
       replays until the entry finishes, so the line has no entry to evict.
     - ``victim_line_alone``
   * - A victim entry is not made for a line that an active line block holds or is
       passed in the same cycle, and a line block is not passed a line that an active
       victim entry holds.
     - A line block's way is busy, so no victim is taken from it. A head whose line
       is in the victim buffer replays its lookup, so it cannot send the data or Comp
       that takes a line block before the entry finishes.
     - ``victim_block_apart``
   * - A retire passes its line to a line block only from a tracker that heads its
       line, on that tracker's line, and as the only retire of its cycle. Such a
       retire does not free the tracker (``trk_haz_free`` stays low), while every
       other retire does.
     - A line block is taken by a head tracker and blocks the line from the cycle
       its tracker retires. The specification does not say that the passing retire
       is alone in its cycle. The tracker table grants one retire per cycle, and the
       hazard unit relies on it.
     - ``pass_from_head``
   * - A line block is passed a line only while it is free to the hazard unit and is
       released only while it waits. The block index is otherwise free.
     - A line block is taken only when free and frees once.
     - ``block_pass_free``, ``block_release_busy``
   * - A line sits in at most one line cache tag. The tags, the drops and the line
       cache ready are otherwise free in every cycle.
     - A line is installed only by the head atomic of an uncached line, and a request
       that finds the line being flushed or evicted waits until it has left.
     - ``alc_tag_alone``

Induction needs four invariants, which are proved with the property:

* ``chain_intact``: a head is at the front of its chain, every waiting tracker names
  an active predecessor on its own line (a tracker, a victim entry or a line block
  that is not a tail), a tracker or line block that is not a tail has a successor, a
  predecessor has at most one successor, and a line has at most one tail and one
  front among the active trackers.
* ``block_heads_line``: an active line block keeps the line it was passed, and no
  front tracker, no other active line block and, while the block is a tail, no
  tracker tail is on its line.
* ``chain_rooted``: each chain runs from one root to one tail. A root is an active
  tracker at the front of its line or waiting on a victim entry or line block. A line
  has at most one root among the trackers, a root that is also a tail is the only
  active tracker of its line, and every active tracker, and every line block that is
  not a tail, has a tracker tail on its line. The harness also keeps the rank of each
  tracker, the number of trackers ahead of it in its chain (0 for a root, one more
  than its predecessor otherwise), so the prev pointers cannot form a cycle.
* ``victims_kept``: the unit's active trackers are the allocated trackers that have
  not moved into the op queue, its victim lines are the ones the harness moved in, no
  two active victim entries hold one line, and a victim entry that is not a tail has a
  tracker linked behind it. No active victim entry and active line block share a
  line. Every active tracker of a line waits for the same victim entries, a tracker
  linked behind a victim entry waits for that entry alone, one linked behind a line
  block waits for none, and a tracker with an entry to wait for is still waiting.

These clauses are local forms of facts that otherwise follow only from walking a chain
through its prev pointers, and induction would have to find that walk itself. The
assertions are checked on the current state (in ``always_comb``), so induction at
depth 1 assumes them in the state it starts from. ``LHN_FORMAL_JOINED`` joins them
into one assertion for engines that prove each assertion alone, such as abc PDR.

The proof is closed by k-induction at depth 1 with bitwuzla on the four-tracker
build, at the full 42-bit line width. At 16 trackers, the build of the other proofs,
the same harness with bitwuzla was still open when it was stopped after 20 minutes, so
the four-tracker build is the one proved. Chains there can still run through every
tracker, victim entry and line block of the build, but the line cache pick has two
groups of two trackers instead of the eight groups of eight of lhn36, and the wider
pick rests on the checker and the unit tests. PDR on the joined assertion and yices
were not run on this version of the harness.

To show that the victim rule can fail, the victim CAM of a copy of the unit was
disabled. A BMC run of the harness without the four invariants then failed
``victim_entry_first`` at step 3, and in lhn36 the checker stopped ``random_victim.1``
at cycle 2148. The copy is not part of the project.

Checker: ``lhn_hazard_head_chk`` tracks the head pulses, line cache picks, retires,
line block passes and releases, and victim moves and retires at the hazard unit's
ports in lhn36, and checks ``one_head_per_line`` and ``victim_entry_first`` with the
same definitions, together with the assumptions of the table above. It held in 23
lhn36 top-level tests on atomics, victim entries, line blocks and reset in traffic, on
the Verilator build and on the simulator's, and in 7 tests of the layout build on the
simulator. The full suites and the lhn128 build were not run with this version.

Bounded retirement
------------------

An allocated tracker retires within a bound when everything it waits on answers
within a stated delay. The harness drives one tracker entry and answers it within
these delays, counted in cycles:

.. list-table::
   :header-rows: 1

   * - Wait
     - Limit
     - Proved with
   * - Head pulse after the allocation
     - H
     - 4
   * - Each arbiter grant (lookup, memory read, memory write, line send, response,
       retire) after its request
     - G
     - 2
   * - Directory result after the lookup grant
     - L
     - 4
   * - Snoop summary after the directory result
     - A
     - 8
   * - Memory read data and memory write acceptance after the grant
     - M
     - 8
   * - Line send done and response taken by egress after the grant (output credits)
     - C
     - 4
   * - CompAck once nothing else is left, and write data once the data-buffer ID is out
     - K
     - 4

The bound is 8 + H + 5G + L + A + M + C + K cycles from the allocation to the retire
grant, 50 cycles with the values above. The assertion is ``retire_in_bound``.
Events arrive only while they are owed.

A read whose data or Comp takes a line block no longer waits for its CompAck. Once the
entry holds a block, the CompAck is not owed to it any more, and the harness may hold
it back for ever. The entry must then retire within the same bound without it. A block
is taken only with a line send or response grant and only while the entry asks for
one (``block_want``), and the block wake-ups of replays are free like the other
wake-ups. The input that says the requester is quarantined is free as well, so a
quarantine can end the CompAck wait in any cycle. A cover run (``tracker_retire_cover``) shows
the retirement of a read, a write, a rejected atomic and a read that holds a line
block with its CompAck still missing, so the assumptions leave the flows reachable. It is kept out of ``make formal`` because it is a bounded search.

The proof leaves out what these delays cannot bound:

* Lookups are never replayed. A replay waits for another tracker or victim entry to
  free, which is not bounded by the entry alone.
* Atomics served by the atomic line cache are left out, and the line cache inputs
  are idle, so a line cache flush is not covered.
* The watchdog aborts (lost write data or CompAck) are held low.
* The head pulse is an assumption. How long a tracker waits behind others on its
  line is the sum of their retirements.

Checker: ``lhn_tracker_retire_chk`` is bound to every tracker entry of lhn36 with
the same formula, the same line block rule, and larger limits (H 64, G 32, L 16, A 64, M 128, C 32, K 64, a
bound of 536 cycles). It checks only allocations whose waits all kept within these
limits and that avoided the cases listed above. The formula is proved only at the
values of the table.

Reduction grant order
---------------------

A line reduction gets its DBID (a grant) only when nothing ahead of it on its line can
take the line out of the line cache, and the DBIDs of one line leave in chain order.
We prove three assertions on the hazard unit:

* ``grant_not_past_plain``: a reduction is never granted while a plain request is
  ahead of it on its line, or a line block passed by one.
* ``grant_in_chain_order``: a reduction is never granted while a reduction ahead of it
  on its line has no DBID yet.
* ``grant_once``: the unit grants only reductions, and each one once.

A request is ahead of a tracker when it was allocated earlier on the same line and
has not yet left its chain by retiring, moving into the op queue or installing its
line. Plain means anything but a well-formed atomic, sync request or reduction, so a
malformed reduction counts as plain. A head reduction's own DBID decision
(``trk_haz_reduce_granted``) counts as a grant of the order. The unit reports a grant
on ``haz_trk_reduce_grant`` in the cycle after it decides it, so the report is checked
against the order of the cycle before. A request that leaves in the cycle of the
decision is no longer ahead, because the unit wakes its successor in that same cycle.
For example, with ReadUnique, ReduceLine A and ReduceLine B on one line, A may be
granted in the cycle the ReadUnique retires, and B one cycle after A at the earliest.

The order is kept by ``lhn_hazard_grant_order`` in ``dv/checkers``, from the unit's
ports only. Both the proof harness (``dv/formal/lhn_hazard_grant_formal.sv``) and the
checker read it. The harness uses the hazard proof's configuration package (4
trackers, 2 victim entries, 2 line blocks) at the full 42-bit line width. Every input
is free in every cycle, within the assumptions below.

.. list-table::
   :header-rows: 1
   :widths: 50 30 20

   * - Assumption
     - Reason
     - Checker assertion
   * - The ingress allocates only a free tracker, never with a reserved opcode.
     - Reserved opcodes are dropped at the ingress.
     -
   * - A tracker retires only after its head pulse or its move into the op queue. A
       reduction retires only after its move, or as a head without a DBID (poisoned
       merged line).
     - A reduction with a DBID always passes through the op queue.
     -
   * - Only a head atomic that is no reduction installs its line and leaves its chain.
     - A head reduction installs without leaving its chain.
     -
   * - A head reduction decides its own DBID once, while it heads its line.
     - Its install and victim write come first.
     - ``head_grant_alone``
   * - ``trk_haz_reduce_ready`` is raised only for a reduction that holds its DBID.
     - Its operand is asked for with the DBID.
     - ``ready_after_grant``
   * - Only a plain request that heads its line passes it to a line block.
     - A line block holds a CompAck wait, and reductions and atomics have no CompAck.
     - ``pass_from_plain``
   * - Victim entries, line blocks and line cache tags keep the rules of the head
       proof.
     - See One head per line.
     - ``lhn_hazard_head_chk``

The proof is closed by k-induction at depth 1 with seven invariants, checked on the
current state like those of the head proof:

* ``others_kept_in_step``: the unit's victim entries and line blocks are the ones the
  harness moved in, with their lines, and a line has at most one line block and never
  a victim entry and a line block together.
* ``kinds_kept_in_step``: the unit and the order agree on the line and kind of every
  tracker in a chain.
* ``flags_placed_in_step``: head pulses, checks, line cache waits and queue moves sit
  at the front of a chain, and a granted reduction neither checks nor waits for a drop.
* ``ahead_ordered_in_step``: what is ahead of a tracker is a strict order on its line,
  and nothing is ahead of a tracker at the front.
* ``links_kept_in_step``: a tracker waiting for a tracker has that tracker, and what
  is ahead of it, ahead of it. One waiting for a victim entry or line block of its line
  has nothing else ahead.
* ``tails_kept_in_step``: the tail of a line has every other tracker and the line block
  of the line ahead of it, and a line block that is not a tail has a tracker on its
  line.
* ``grants_kept_in_step``: the unit's grant flag of a reduction matches the order, and
  a granted tracker has only granted reductions and atomics ahead of it.

The cover run (``hazard_grant_cover``) grants a reduction behind a granted reduction,
after a plain request, after a line block and after a victim entry, and three
reductions of one line, all by step 6. Like the other cover runs it is kept out of
``make formal``.

Two planted faults in a copy of the unit were tried. A grant step that also passes a
plain request, and a grant step behind a reduction without its DBID, each fail the
induction, and a bounded run from reset fails ``grants_kept_in_step`` at step 4 for
both. The copies are not part of the project.

The proof leaves out the lhn36 pick of eight groups of eight trackers, which rests on
the checker, and whether a grant is ever given. Checker: ``lhn_hazard_grant_chk`` is
bound to the hazard unit in every top-level test and checks the three assertions with
the same order, together with the assumptions marked above.

Waiter table
------------

The barrier and queue-lock unit is not yet connected to the request path, so its
proof drives the unit alone (``dv/formal/lhn_sync_formal.sv``). It uses the hazard
proof's configuration package (3 agents, 4 trackers, 2-bit transaction IDs) with 4
table entries and the 4 lookup slots of the shipped builds, and the requests use 4
word addresses, so that several requests meet on one word. The old word, its poison,
the operation, the participant count, the quarantine mask, the cancel command and
egress ready are free inputs in every cycle. The line cache's side is assumed: a
tracker looks up at most once, only while a slot is free, and executes only after its
lookup, at the earliest one cycle later. Resets after the first cycle are left out.

The harness keeps its own record of the entries that owe an answer, set by a park
and cleared when egress takes the answer, and its own park order. The assertions are:

* ``park_into_free_entry``, ``answer_owed`` and ``taken_iff_owed``: a park never
  lands on an entry that still owes an answer, and every answer that leaves is owed,
  so each parked waiter is answered exactly once.
* ``woken_in_park_order`` and ``answered_in_park_order``: a waiter is woken with done
  only when no older waiter of its word still waits, and the wake queue never sends
  a done answer ahead of an older one of its word. Cancel, poison and quarantine
  answers are exempt, as the specification allows.
* ``no_done_to_quarantined``: a handover or barrier completion never picks a waiter
  whose agent was quarantined in the mask of the cycle before. The head flags are kept
  with that mask, and a quarantine in the mask of the execution's own cycle is within
  the specification's two-cycle window.
* ``head_is_first_of_word`` and ``ahead_matches_park_order``: the head flags mark
  exactly the oldest waiter of each word that is not being removed, and the word
  order matrix holds the older waiters of the entry's word, with the columns of free
  entries clear.
* ``oldest_offered_first``, ``idle_only_when_empty`` and ``not_queued_only_when_full``:
  a new offer of the wake queue is the oldest ready answer, the queue offers nothing
  only while no answer is ready, and a request is not queued only when every entry
  is taken.
* ``lookup_matches_table``: every lookup slot and a pending cancel hold the compare
  of their address against the table as it is now. This is the rule that keeps a
  request correct however many parks execute between its staging cycle and its
  execution.
* ``age_matches_park_order``, ``park_order_total``, ``occupancy_counts_taken``,
  ``one_cause_each``, ``answer_of_offered_entry``, ``lookup_kept`` and ``rsp_held``:
  the invariants that make the induction close, and the wake queue's handshake.

Two planted faults were applied to copies of the unit while the proof was written.
A lookup slot that ignores the parks after its compare fails ``lookup_matches_table``
in a bounded run at step 4. A handover that picks the youngest waiter is not proved
(the induction fails on ``woken_in_park_order``). The cover run
(``sync_table_cover``) reaches a park, a handover, a full table, a barrier completion
that wakes two waiters, a cancel, a holder's quarantine, a poisoned word and a done
answer taken by egress. Like the retirement cover it is a bounded search and is kept
out of ``make formal``.

The proof does not cover the lhn36 and lhn128 table sizes, the outcome of each request
(the unit testbench checks those against its reference model), or that an answer is
eventually sent. Checker: ``lhn_sync_chk`` in ``dv/checkers/sync`` holds the same
properties as concurrent assertions and is bound into the unit testbench. It stays
out of ``dv/checkers`` proper until the unit joins the builds, because the top-level
testbench reads every checker there.
