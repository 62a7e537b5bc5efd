Test plan
=========

The block is tested at three levels. Generic blocks and the hardest units (the
directory pipeline, the ingress credit manager, the hazard chains and the atomic
ALU) have testbenches of their own, each against a model written from the rules
rather than from the RTL. Everything else is tested at the top level by a C++ harness that drives
lhn_top through its ports. Bound checker modules carry the concurrent assertions of
every unit, and they are compiled into every test. ``make test`` runs all of it and
ends with ``N passed, N failed``.

Top-level environment
---------------------

The harness in ``dv/tb`` runs on Verilator and on the simulator's verilate mode
(``make test-top`` and ``make test-top-sim``). It contains:

* MESI L2 models on agents 0 to 31 with voluntary full and partial writebacks,
  Evicts, silent shared drops, CompAck, write data only after a data-buffer ID,
  random snoop delays and answers that carry the attempt number. Agents 32 to 35
  issue non-coherent reads and writes only.
* An AXI4 memory model with a 40-cycle latency, completion out of order across IDs,
  injected ``SLVERR`` and ``DECERR``, poison kept from ``WUSER`` to ``RUSER``, and
  random stalls on every channel.
* A transaction-level home model and a scoreboard, which check every response, data
  beat and memory write. Every read must return the last write in the home's order,
  every request must complete exactly once, poisoned data must never come back as
  good, and the L2 models together must hold one owner or any number of sharers.
* Fabric credits withheld on each output channel, reset in mid-traffic with the L2
  and memory models reset too, an access on every input in the first cycle after
  reset, and a random initial state for the design.
* A cycle watchdog in every test.

Directed tests
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it shows
   * - ``reset_init``
     - Readies low through reset and the init walk and rising together, APB usable
       at once, inputs offered in the first cycle after reset are not taken.
   * - ``rows_read_shared``, ``rows_read_unique``, ``rows_clean_unique``,
       ``rows_writeback``, ``rows_noncoherent``
     - Every row of the request table, including requests from an agent already in
       the presence set, CleanUnique from a non-sharer, stale writebacks and
       Evicts of agents not in the set.
   * - ``atomic_not_built``
     - An atomic completes with status error and changes nothing.
   * - ``order_same_line``, ``order_same_set``
     - Back-to-back requests from several agents on one line and on one set.
   * - ``dr05_write_after_write``, ``dr05_read_after_write``
     - A writeback then a partial non-coherent write of one line land in order with
       a reordering memory, and a read after a write returns the write.
   * - ``parity_request``, ``parity_answers``, ``parity_data_in``
     - Header and payload parity errors on each input channel.
   * - ``dr07_reserve``, ``credit_grant_order``, ``credit_misuse``
     - Credit exhaustion and grants with the writeback reserve, grant order, and a
       credit claimed without a grant.
   * - ``completion_order_backpressure``
     - Completions under withheld credits.
   * - ``snoop_unexpected``
     - Unexpected and duplicate snoop answers and data are dropped and never
       applied.
   * - ``axi_read_errors``, ``axi_write_errors``
     - ``SLVERR`` and ``DECERR`` on either read beat poison the whole line, and
       write errors change nothing visible at the ports.
   * - ``poison_writeback``
     - Poisoned writeback data is written with ``WUSER`` and read back poisoned.
   * - ``dr04_evict_crosses_forward``
     - A forward that crosses the owner's Evict is answered NoCopy and the home
       sends memory data.
   * - ``review_writeback_crosses_forward``
     - Review case R-1. An owner's writeback waits behind a ReadUnique, the owner
       answers the forward with its dirty data, the requester gets it and the
       writeback completes without DBID.
   * - ``review_compack_before_dirty_copy``
     - Review case R-2. The requester's CompAck arrives before the owner's dirty
       copy, the copy is still written to memory, and a third reader gets it.
   * - ``dr05_read_behind_two_writes``
     - A read of a line waits for the last of two writes in flight to it.
   * - ``test_model_wb_crosses_recall``, ``test_model_wb_crosses_forward``,
       ``test_model_compack_before_forward_answer``
     - Counterexamples of the message model that need no resend or victim entry.
   * - ``dr10_same_set_burst``
     - A burst of requests to one set at the ports.
   * - ``dr14_partial_recall_merge``
     - Partial recall bytes merged with memory data in both arrival orders under
       full data-out and write traffic, with data-in ready high throughout.
   * - ``fabric_backpressure``
     - Random traffic with credits withheld on every output channel.
   * - ``reset_mid_traffic``
     - Reset in mid-traffic, then traffic again.

Random tests and measurements
-----------------------------

``random_mix`` runs 32 requesters on a mixed footprint with sharing on four fixed
seeds, and ``random_hot`` concentrates the traffic on a few lines. ``random_backpressure`` adds withheld credits and AXI stalls, and
``random_errors`` adds injected memory errors and poisoned data. ``random_throughput``
measures completed line requests per cycle over a steady-state window with the
40-cycle memory model and no backpressure, against the target of 0.45.
``random_flips`` flips one stored bit per 1,000 RAM reads through the RAM wrappers'
hook and reports the throughput against the same run without flips.

Builds
------

The lhn36 tests above run on the lhn36 build. The same harness is compiled for lhn128
and for the layout build (``make test-top-lhn128``, ``make test-top-layout``), and
``make test`` runs all three. Each build reads its widths and sizes at compile time, so
every message is packed at the build's widths and the home IDs are checked against the
build's tracker count.

lhn128
^^^^^^

L2 models sit on agents 0 to 119 and non-coherent requesters on 120 to 127, which
makes group 15 the only group without an L2. The home model keeps each entry in the
lhn128 format: up to four pointers, and every agent of every set group once a fifth
sharer has made it coarse. The entry goes back to pointers only when a request
rewrites it to O or I, as the request table gives it. A coarse entry is never emptied
by Evicts, so it stays S until such a request.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it shows
   * - ``lhn128_rows_read_shared``, ``lhn128_rows_read_unique``,
       ``lhn128_rows_clean_unique``, ``lhn128_rows_writeback``,
       ``lhn128_rows_noncoherent``
     - Every row of the request table with agents spread over the 128 IDs, the top
       bit of the agent ID included, and the exact set of agents invalidated from
       pointers.
   * - ``coarse_overflow``
     - Four sharers stay pointers and a fifth makes the entry coarse without a snoop.
       A ReadUnique invalidates every agent of the five groups and the entry is
       pointers again, so the next ReadUnique invalidates only the owner and two
       readers. A WriteNoSnp clears a coarse entry and the next reader gets E.
   * - ``coarse_snoop_groups``
     - ReadUnique on coarse entries of five to eight groups, with the requester inside
       a set group and outside, and on an entry with all fifteen L2 groups set. The
       snoops reach every agent of every set group except the requester, and the
       owner is then recalled alone.
   * - ``r3_clean_unique_coarse``
     - Review case R-3. Agent 0 shares a line and its CleanUnique is retried while 56
       reads fill the read trackers. Agent 40 invalidates it, agents 1, 9, 17 and 25
       read the line so the entry goes coarse, and agent 0 resends with its credit. It
       receives data with grant E, and every other agent of the five groups is
       invalidated. A CleanUnique from a sharer that still holds its copy also gets
       data.
   * - ``coarse_evict``
     - Evicts on a coarse entry get Comp and leave the group bits set. Once every
       sharer has evicted, the next reader gets S, and a ReadUnique still invalidates
       the evicted agents.
   * - ``coarse_forwards``
     - Forward-shared and forward-unique to owners with 7-bit IDs, a shared line going
       coarse between them, and a recall of the new owner. Fails because the memory
       port issues the recall's read while the recall write of its own tracker is in
       flight, the lhn128 form of ``dr05_read_behind_two_writes``.
   * - ``lhn128_random_mix`` (seeds 1 to 3), ``lhn128_random_hot`` (seeds 1 and 2)
     - All 128 agents on a footprint of 192 lines, and on 16 lines with most of the
       traffic on four. The home model checks every answer, the run must make entries
       coarse, and at the end every cached copy must be in the model's presence set.
   * - ``lhn128_atomic_coarse``
     - An atomic on a coarse entry invalidates every agent of the set groups, the
       requester's own group included, returns the memory value and writes the sum.
       Written from the atomic specification, and fails until the atomic units are
       merged.
   * - ``lhn128_victim_coarse``
     - Sixteen coarse lines fill a set, and a seventeenth line needs a victim whose
       entry invalidates exactly the agents of the victim's set groups under a victim
       home ID. Fails until the victim engine is merged.
   * - ``lhn128_quarantine_in_group``
     - An agent inside a coarse group that never answers is quarantined after the
       resends. The ReadUnique that waited on it gets poisoned data, the quarantine
       register shows the agent, and a later snoop of its group leaves it out. Fails
       until the RAS unit is merged.

Layout build
^^^^^^^^^^^^

The layout build has 256 sets and 16 trackers, eight of them reserved for the
writeback class. Its suite reruns a selection of the lhn36 tests under a ``layout_``
prefix: ``reset_init``, the five ``rows_`` tests, ``order_same_line``,
``order_same_set``, ``dr07_reserve``, ``credit_grant_order``, ``random_mix`` on seeds
1 and 2, ``random_hot`` on seed 1 and ``random_backpressure`` on seed 1. The
``layout_reserve`` test then fills the read share of the trackers with eight reads on
slow memory. None of them may be retried, the ninth read must be, and eight
writebacks must still be taken without a Retry.

Unit testbenches
----------------

.. list-table::
   :header-rows: 1

   * - Target
     - Tests
   * - ``test-common``
     - SECDED at every width in use, FIFO, arbiter starvation bound, find-first-set,
       RAM wrappers and the flip hook, reset synchronizer, checker self-tests
   * - ``test-dir``
     - init walk, table rows, same-set burst (lookups per cycle), busy-way replay,
       random lookups against the model, single and double bit flips, reset
   * - ``test-ingress``
     - random traffic, saturation, the reserve rule and DR-07, parity errors,
       quarantine, reset
   * - ``test-hazard``
     - directed chains, random same-line traffic with random retire order, reset
   * - ``test-amo-alu``
     - every operation at both widths and in both halves, compare-and-swap hit and
       miss, FP min and max, FP32 and FP64 add against softfloatpy (zeros, subnormals,
       infinities, NaNs, ties, cancellation, overflow and random pairs), forwarding
       from each history depth and just past it, one operation per cycle, poison in
       and forwarded, opcodes 13 to 15, reset with results in flight

Review and model cases not yet testable
---------------------------------------

These cases need parts that are not built yet. Their rules are in the specification,
and each will get its directed test with the part.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Case
     - Test to write
   * - R-4, broadcast set and the requester's own dirty line
     - Flip two bits in the entry of a line owned dirty by A, then A writes it back,
       and separately sends an atomic. The data must reach memory and the atomic
       must see it. Needs the victim engine.
   * - R-5, late answer after a resend
     - Delay an invalidation ack past the timeout so that attempt 1 is sent, answer
       attempt 0, then reuse the home ID for another line. The late ack must be
       dropped. Needs the RAS unit.
   * - R-6, failed atomic on a poisoned line
     - A owns a line dirty with beat 0 poisoned, B's compare-and-swap on beat 0
       fails, and a later read must return poison in beat 0 and A's data in beat 1.
       Needs the atomic units.
   * - DR-01, DR-02, DR-12, DR-13
     - Atomic cases of the design review. Need the atomic units.
   * - DR-03, DR-06
     - Victim cases. Need the victim engine.
   * - DR-08, DR-09
     - Quarantine and resend cases. Need the RAS unit.
   * - Model cases
     - The directed tests listed in the protocol models document that need a resend
       or a victim wait for the RAS unit and the victim engine.
