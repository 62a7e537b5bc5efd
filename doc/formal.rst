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
     - 28 s to 46 s
   * - One active tracker per line (``hazard_head``)
     - ``lhn_hazard``
     - smtbmc, bitwuzla
     - k-induction, depth 2
     - undecided, see below
   * - Bounded retirement (``tracker_retire``)
     - ``lhn_tracker_entry``
     - abc pdr
     - PDR
     - 5 min 19 s (a run with the cover statements left in the model timed out at
       30 minutes)

The run times were measured on a loaded machine (load average above 60 on eight
cores), so they are upper figures. Each proof stops at 30 minutes, so ``make formal``
takes longer than ten minutes while the hazard proof is open, and it runs outside
CI.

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

One active tracker per line
---------------------------

No two trackers head the same line. A tracker heads its line from its head pulse
until it retires, or until it installs its line in the atomic line cache and so hands
the line to the cache. The harness drives the hazard unit's ports and plays the
ingress, the trackers, the victim engine and the atomic line cache. The assertion is
``one_head_per_line``. Induction needs the chain invariant ``chain_intact``, which is
proved with it: a head is at the front of its chain, every waiting tracker names an
active predecessor on its own line (or an active victim entry), a predecessor has at
most one successor, and a line has at most one tail and one front among the active
trackers.

The assumptions are:

* The ingress allocates only a tracker that has retired.
* A tracker retires only after its head pulse or after it moved into the line cache
  queue.
* Only a head atomic installs its line.
* A victim entry is moved in only when free and retires only when active.
* A line sits in at most one line cache tag. The tags, the drops and the line cache
  ready are otherwise free in every cycle.

The proof is not closed. Its base case passes, and the induction step was still open
when the run was stopped (over 15 minutes at depth 2 and over 10 minutes at depth 3
with bitwuzla). Earlier runs without the chain invariant, abc PDR for 20 minutes and
k-induction with yices, did not decide either, and the counterexamples that k-induction
returned on the way came from unreachable chain states, each now excluded by a clause
of ``chain_intact``. No reachable violation has been found. Until the step closes,
``make formal`` fails on this proof at its time limit (30 minutes), and the property
rests on the checker below.

Checker: ``lhn_hazard_head_chk`` tracks the head pulses at the hazard unit's ports
in lhn36 and checks the same rule.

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
Events arrive only while they are owed. A cover run (``tracker_retire_cover``) shows
the retirement of a read, a write and a rejected atomic, so the assumptions leave
the flows reachable. It is kept out of ``make formal`` because it is a bounded search.

The proof leaves out what these delays cannot bound:

* Lookups are never replayed. A replay waits for another tracker or victim entry to
  free, which is not bounded by the entry alone.
* Atomics served by the atomic line cache are left out, and the line cache inputs
  are idle, so a line cache flush is not covered.
* The watchdog aborts (lost write data or CompAck) are held low.
* The head pulse is an assumption. How long a tracker waits behind others on its
  line is the sum of their retirements.

Checker: ``lhn_tracker_retire_chk`` is bound to every tracker entry of lhn36 with
the same formula and larger limits (H 64, G 32, L 16, A 64, M 128, C 32, K 64, a
bound of 536 cycles). It checks only allocations whose waits all kept within these
limits and that avoided the cases listed above. The formula is proved only at the
values of the table.
