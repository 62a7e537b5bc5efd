Formal proofs
=============

Three coherence properties are proved with SymbiYosys. Each one is proved on the
unit that owns it, inside a harness that plays the rest of the block, and the
harness keeps to stated assumptions about what the other units do at that unit's
ports. The proofs are unbounded (k-induction or PDR), so a pass holds for every
reachable state of the harness and not only for a number of cycles. ``make formal``
runs them all, two at a time, and fails unless every proof ends with PASS. A
failed, undecided or timed-out proof, or one that does not run, fails the target.

The same properties are written again as concurrent assertions in bound checkers
(``dv/checkers``), so every top-level test checks them on the full lhn36 build as
well.

Proof build
-----------

The proofs use a reduced configuration package, ``dv/formal/lhn_formal_cfg_pkg.sv``,
picked by the file list ``dv/formal/lhn_formal.f``. The units are the RTL of the
shipped builds, unchanged.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Proof build
   * - Requester agents
     - 3, presence as a 3-bit vector
   * - Directory sets x ways
     - 8 x 16
   * - Trackers
     - 16 (the hazard unit's line cache pick needs a power of two of at least 16)
   * - Victim entries
     - 2
   * - Line blocks
     - 2 (the fewest the line block unit accepts)
   * - Home ID and transaction ID widths
     - 5 and 2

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
     - PASS, 11 s
   * - One head per line (``hazard_head``)
     - ``lhn_hazard``
     - smtbmc, yices
     - k-induction, depth 1
     - undecided, see below
   * - Bounded retirement (``tracker_retire``)
     - ``lhn_tracker_entry``
     - abc pdr
     - PDR
     - PASS, 55 s
   * - Retirement flows reachable (``tracker_retire_cover``)
     - ``lhn_tracker_entry``
     - smtbmc, bitwuzla
     - cover, 16 steps
     - PASS, 5 s, every cover reached by step 9

The run times were measured with other engineers' synthesis and simulation jobs on
the machine (load average near 20 on eight cores), so they are upper figures. Each
proof stops at 30 minutes. While the hazard proof is open, ``make formal``
takes more than ten minutes and fails, so it is not part of CI.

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

No two heads share a line, counting trackers and line blocks. A tracker heads its
line from its head pulse until it retires, or until it installs its line in the atomic
line cache and so hands the line to the cache. A line block heads its line from the
cycle after its tracker retires and passes it the CompAck wait until the cycle after
its release reaches the hazard unit. The harness drives the hazard unit's ports and
plays the ingress, the trackers with their line blocks, the victim engine and the
atomic line cache. The assertion is ``one_head_per_line``.

Victim entries are not counted. A victim entry takes a line out of the directory, and
that line may already have a head tracker that has not looked up yet. The tracker's
lookup then replays until the victim entry finishes, so a victim entry and a head
tracker can share a line by design. Only new requests queue behind a victim entry.

Induction needs three invariants, which are proved with the property:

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

These clauses are local forms of facts that otherwise follow only from walking a chain
through up to 16 prev pointers, and induction would have to find that walk itself.
The assertions are checked on the current state (in ``always_comb``), so induction at
depth 1 assumes them in the state it starts from. With assertions sampled at the clock
edge, as in the first version of the harness, depth 2 was the least useful depth.

The assumptions are:

* The ingress allocates only a tracker that has retired.
* A tracker retires only after its head pulse or after it moved into the line cache
  queue.
* Only a head atomic installs its line.
* A victim entry is moved in only when free and retires only when active.
* A retire passes its line to a line block only from a tracker that heads its line,
  with that tracker as the only retire of the cycle and the tracker's own line. Such a
  retire does not free the tracker (``trk_haz_free`` stays low), while every other
  retire does.
* A line block is passed a line only while it is free to the hazard unit and is
  released only while it waits. The block index is otherwise free.
* A line sits in at most one line cache tag. The tags, the drops and the line cache
  ready are otherwise free in every cycle.

The proof is not closed. Its base case passes. The induction step at depth 1 with
yices timed out at 30 minutes on the proof build, and a run with requests narrowed to
lines 0 to 63 (``LINE_BITS`` of 6) was still open when it was stopped after 31 minutes. We take that narrowing to
lose no case, because the unit only compares lines for equality and sees at most 39
lines at once, but this argument is not part of the proof. abc PDR on the narrowed
lines, with the assertions joined into one (``LHN_FORMAL_JOINED``), was stopped
undecided after 25 minutes. Every counterexample that
induction returned came from an unreachable state. The last one, before the roots
and ranks were added, had three waiting trackers whose prev pointers formed a loop
beside a root that was the tail of the same line. Runs of the earlier harness, with
assertions sampled at the clock edge, stayed open for 21 minutes (bitwuzla, depth 2)
and 7 minutes (abc PDR). No reachable violation has been found. Until the step
closes, ``make formal`` fails on this proof at its time limit (30 minutes), and the
property rests on the checker below.

Checker: ``lhn_hazard_head_chk`` tracks the head pulses, retires, line block passes
and releases at the hazard unit's ports in lhn36 and checks the same rule. It also
checks the two line block assumptions above (``block_pass_free`` and
``block_release_busy``).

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
