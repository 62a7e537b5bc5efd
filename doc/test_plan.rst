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
  issue non-coherent reads and writes. Every agent issues atomics of every operation,
  width and flavor, and an L2 answers the recall or invalidation of a line it holds
  while its own atomic on that line waits.
* An AXI4 memory model with a 40-cycle latency, completion out of order across IDs,
  injected ``SLVERR`` and ``DECERR``, poison kept from ``WUSER`` to ``RUSER``, and
  random stalls on every channel.
* A transaction-level home model and a scoreboard, which check every response, data
  beat and memory write. Every read must return the last write in the home's order,
  every request must complete exactly once, poisoned data must never come back as
  good, and the L2 models together must hold one owner or any number of sharers.
  Atomics are executed by the model at their place in the line's order, and the
  atomic line cache is followed through its writes at the memory port.
* A record of every FP atomic the model executed, recomputed by ``fp_check.py`` with
  softfloatpy (adds) and from the FP rules (min and max) after the top-level tests.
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

Atomics
-------

An atomic runs at home in its line's order. The model reads the old value from the
line as the order leaves it, applies the operation table of the specification and
expects the old value in AtomicResult, or Comp with result zero for a posted atomic.
FP add and FP min and max are computed bit by bit from the FP rules, so the model
does not depend on the host's floating point. For example, a 64-bit FP add of
``0x3ff0000000000001`` and ``0x3ca0000000000000`` is a tie and must round up to
``0x3ff0000000000002``.

The line cache is not visible at the ports except through memory writes. When a
non-atomic request finds a line that the model holds as cached, a full-line write
with the line's value must reach memory before the request's data leaves. Any other
full-line write of a cached line is an eviction, or the write of a line the cache
could not take. It must equal a value the line held between the last operation that
completed before the write and the last one accepted before it. A line with a
poisoned beat is never cached and must be written whole with its beat poison. The
answers of one line's atomics must leave in the line's order, except that a rejected
atomic may overtake. Every test that issues atomics reads all lines it
touched before the end, so memory is current when it is compared.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it shows
   * - ``atomic_int_ops``, ``atomic_fp_ops``
     - Every operation at both widths, posted and value-returning, on edge values:
       wrap-around, signed and unsigned boundaries, compare-and-swap hit and miss,
       ignored upper operand bits at 32 bits, zeros of both signs, subnormals,
       infinities, quiet and signaling NaNs, ties, cancellation to zero and overflow.
       The word is set by a swap or by a dirty owner (in some cases the requester
       itself) and read back by a fetch-or of zero.
   * - ``atomic_bad_requests``
     - Reserved ``amo_op`` codes and misaligned addresses complete with status error
       and result zero, and neither recall a dirty owner nor flush a cached line.
   * - ``atomic_meets_writeback``
     - An atomic meets the owner's voluntary writeback in flight, in both orders, full
       and partial.
   * - ``atomic_cas_poisoned``
     - Compare-and-swap on a poisoned owner copy and on poisoned memory, hit and miss,
       returns an error. An atomic on the clean beat succeeds and the line stays out of
       the cache.
   * - ``atomic_partial_recall``
     - A recall returns partial dirty bytes that cover part of the operand word,
       answered before and after the memory data.
   * - ``atomic_cache_flush_read``
     - A cached line is written back by another agent's read, which gets E, and is
       read again. Every other request type flushes too.
   * - ``atomic_cache_eviction``
     - Twenty-four hot lines with operations queued, so installs evict and some lines
       cannot be installed.
   * - ``atomic_shared_line``
     - Atomics on a line shared by five agents, from a sharer, a non-sharer and a
       non-coherent agent. Every copy is invalidated and the completion waits for the
       slowest ack.
   * - ``dr01_posted_after_acks``
     - DR-01. A posted swap of a shared flag completes only after a 150-cycle ack, and
       a posted atomic on poisoned data returns status error.
   * - ``dr02_read_behind_install``
     - DR-02. A request of each non-atomic type right behind an installing atomic gets
       the atomic's result (ReadShared gets E), for a line in I, owned dirty and
       cached.
   * - ``dr12_hot_line_chain``
     - DR-12. 32 atomics issued together on one cached line complete within two cycles
       each.
   * - ``dr13_home_time``, ``atomic_home_time``
     - DR-13 and the home-time target, see below.
   * - ``r6_poisoned_line_not_installed``
     - R-6. A owns a line dirty with beat 0 poisoned. B's compare-and-swap on beat 0
       fails, a later read returns poison in beat 0 and A's data in beat 1, and memory
       holds the same.
   * - ``atomic_descriptor_handoff``
     - Three producers and four consumers (one non-coherent) on a ring of eight
       entries. A producer writes the payload through its L2, clears the next entry's
       ownership with a far swap, then swaps the control word with the ownership bit.
       Consumers poll with a fetch-or of zero or a plain load and check the payload.
       Snoops are answered after up to 30 cycles.

The targets for atomics are checked by these tests, which print their figures under
their own name:

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Test
     - Measurement
     - Target
   * - ``atomic_hot_int``
     - 32 requesters on one fetch-add line, posted and value-returning mixed, 2,000
       completions after a 600-cycle warm-up
     - at least 0.5 completions per cycle
   * - ``atomic_hot_fp64``
     - the same with FP64 adds
     - at least 0.25 completions per cycle
   * - ``atomic_home_time``, ``dr13_home_time``
     - atomics on a line owned dirty elsewhere, the recall answered before and after
       the memory data. Home time is acceptance to response less the union of the
       recall round trip and the memory read (issue to last beat)
     - at most 14 cycles
   * - ``dr12_hot_line_chain``
     - first to last completion of 32 atomics on one cached line
     - at most 62 cycles

A test here that fails on a known design issue is listed in
``dv/tb/known_failures.txt`` with its reason.

Random tests and measurements
-----------------------------

``random_mix`` runs 32 requesters on a mixed footprint with sharing on four fixed
seeds, and ``random_hot`` concentrates the traffic on a few lines. ``random_backpressure`` adds withheld credits and AXI stalls, and
``random_errors`` adds injected memory errors and poisoned data. ``random_throughput``
measures completed line requests per cycle over a steady-state window with the
40-cycle memory model and no backpressure, against the target of 0.45.
``random_flips`` flips one stored bit per 1,000 RAM reads through the RAM wrappers'
hook and reports the throughput against the same run without flips.
``random_mix_atomic``, ``random_backpressure_atomic``, ``random_errors_atomic`` and
``random_hot_atomic`` run the same shapes with a quarter of the actions turned into
atomics on the hot lines, some of them reserved or misaligned. The earlier seeds
stay as they are.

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
   * - R-3, coarse presence in lhn128
     - Agent 0 shares a line, its CleanUnique is retried, agent 40 invalidates it,
       agents 1, 9, 17 and 25 read the line so the entry goes coarse, then agent 0
       resends CleanUnique with its credit. It must receive data. Needs lhn128
       top-level tests.
   * - R-4, broadcast set and the requester's own dirty line
     - Flip two bits in the entry of a line owned dirty by A, then A writes it back,
       and separately sends an atomic. The data must reach memory and the atomic
       must see it. Needs the victim engine.
   * - R-5, late answer after a resend
     - Delay an invalidation ack past the timeout so that attempt 1 is sent, answer
       attempt 0, then reuse the home ID for another line. The late ack must be
       dropped. Needs the RAS unit.
   * - DR-03, DR-06
     - Victim cases. Need the victim engine.
   * - DR-08, DR-09
     - Quarantine and resend cases. Need the RAS unit.
   * - Model cases
     - The directed tests listed in the protocol models document that need a resend
       or a victim wait for the RAS unit and the victim engine.
