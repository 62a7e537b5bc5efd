Test plan
=========

The block is tested at three levels. Generic blocks and the hardest units (the
directory pipeline, the ingress credit manager and the hazard chains) have
testbenches of their own, each against a model written from the rules rather than
from the RTL. Everything else is tested at the top level by a C++ harness that drives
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
* Agents that lose or hold snoops, lose or delay snoop answers, and lose write data
  or send only its first beat, per line and attempt, and agents that keep a credit
  grant unused. A register model of the register map, moved by every event the
  harness causes, against which the RAS tests read every register.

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

Registers, timeouts and recovery
--------------------------------

The RAS tests set ``SNOOP_TIMEOUT`` to 100 to 300 cycles so that resends come
quickly, and compare every register with the register model at the end of each step.
Those that fail against the current RTL are listed with their reason in
``dv/tb/known_failures.txt``.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it shows
   * - ``ras_model_selfcheck``
     - The home model accepts legal resend and quarantine sequences with the right
       counts, and reports a resend before the timeout, home data while a NoCopy is
       held, a request served while a resent job holds its line, quarantine effects
       before the last timeout, unpoisoned data for a waiter and a snoop to a
       quarantined agent. Runs without the RAS unit.
   * - ``ras_registers_reset``
     - Every register at its reset value from the cycle the reset pin rises, PSLVERR and
       0 on every unmapped word, unmapped writes dropped with PSLVERR, writes to
       read-only registers dropped without it.
   * - ``ras_registers_access``
     - Every access type (RO, RW, RW1C, RC, logs, broadcast-set entries) with six
       patterns, back-to-back writes and reads, PSTRB and PPROT ignored.
   * - ``ras_counters_same_cycle``
     - Parity errors on the request, snoop-response and data-in channels in one cycle,
       and unexpected answers and CompAcks together, all counted. First-event capture,
       overflow, clearing the overflow alone and re-arming a log.
   * - ``ras_irq_enable_clear``
     - Status bits set whether enabled or not, irq as the OR of enabled status bits,
       RW1C clearing, memory read and write errors in their log with the line address.
   * - ``ras_snoop_lost_once``, ``ras_snoop_lost_twice``, ``ras_snoop_lost_three_times``
     - An invalidation, a forward (clean and dirty) and a recall whose first one, two
       or three attempts never reach the agent are served on the next attempt, with
       resends and timeouts counted and nobody quarantined. The owner's forwarded line
       comes at once, and data from the home waits for the timeout after the answered
       attempt, because the lost attempts are never answered.
   * - ``ras_quarantine_waiters``
     - A sharer or owner that never answers is quarantined after attempt 3. Its waiter
       (read behind an invalidation, forward, recall, CleanUnique, and its own
       writeback waiting for data) completes with poison after four timeouts, and the
       agent is released through ``QUARANTINE0``.
   * - ``ras_quarantined_requests``
     - Requests of a quarantined agent get Comp with status error and change nothing,
       its answers are dropped and counted, and it is served again after release.
   * - ``ras_credit_to_quarantined``
     - The corner case of the requirements: an agent owed a credit is quarantined
       before a tracker frees, and is never granted.
   * - ``ras_quarantine_frees_held_credit``
     - A tracker held for a grant that the agent keeps is freed when the agent is
       quarantined, so 56 reads fit at once afterwards.
   * - ``ras_watchdog_reclaims_held_credit``
     - The watchdog frees a tracker held for a grant that a live agent keeps, within
       its period bounds, and the credit spent afterwards is credit misuse.
   * - ``ras_watchdog_withheld_beat``
     - A writeback whose second beat is withheld and a WriteNoSnp whose data never
       comes are written with poison and retired by the watchdog, the WriteNoSnp gets
       Comp with status error, and the late beat is counted as unexpected.
   * - ``ras_scrub_single_flip``, ``ras_scrub_double_flip``
     - The patrol scrubber finds a one-bit flip in set 100 and corrects it, or a
       two-bit flip and logs it uncorrectable, with set, counters and status.
   * - ``review_late_answer_after_resend``
     - Review case R-5. An invalidation ack is late, so attempt 1 is sent, and its
       answer to attempt 1 arrives after the job ended and its home ID was reused. It
       is dropped and counted as unexpected.
   * - ``dr08_quarantine_lost_line``
     - DR-08. A quarantined agent's dirty and clean owned lines return poison and are
       written with poison when touched, and its writeback whose second beat never
       came is written with poison.
   * - ``dr09_resent_forward_no_double_data``
     - DR-09. The owner serves attempt 0 of a forward but answers late, the resent
       forward finds it in S or I, and the requester receives the line once.
   * - ``test_model_forward_resend_nocopy_first``, ``test_model_recall_resend_nocopy``,
       ``test_model_forward_repeat_shared``, ``test_model_late_answer_owner_reuse``
     - The message-model counterexamples that need a resend, as the protocol models
       document gives them.

Random tests and measurements
-----------------------------

``random_mix`` runs 32 requesters on a mixed footprint with sharing on four fixed
seeds, and ``random_hot`` concentrates the traffic on a few lines. ``random_backpressure`` adds withheld credits and AXI stalls, and
``random_errors`` adds injected memory errors and poisoned data. ``random_throughput``
measures completed line requests per cycle over a steady-state window with the
40-cycle memory model and no backpressure, against the target of 0.45.
``random_errors`` ends by reading every register and comparing it with the register
model, which has counted the memory errors and retries the run caused.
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
   * - R-6, failed atomic on a poisoned line
     - A owns a line dirty with beat 0 poisoned, B's compare-and-swap on beat 0
       fails, and a later read must return poison in beat 0 and A's data in beat 1.
       Needs the atomic units.
   * - DR-01, DR-02, DR-12, DR-13
     - Atomic cases of the design review. Need the atomic units.
   * - DR-03, DR-06
     - Victim cases. Need the victim engine.
   * - Model cases
     - The directed tests listed in the protocol models document that need a victim
       wait for the victim engine.
