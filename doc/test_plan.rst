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
