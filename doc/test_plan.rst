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
  Every cached copy must be in the model's presence set or still wait for a snoop
  answer.
* Victim entries in the model. A victim entry starts with its first snoop, is the head
  of its line until its snoops are answered, and goes ahead of every request on the
  line that has not acted yet. Its snoops must match the entry (invalidate every
  sharer, or recall the owner) and its dirty data must reach memory with its strobes
  and poison.
* Broadcast lookups in the model. In a set where a test planted an uncorrectable
  entry, and in broadcast mode, a lookup may hit or miss the lost entry. The model
  settles which from the snoops and the completion it sees, and a broadcast must
  recall every agent (the requester only for writebacks, atomics and non-coherent
  requests) and then proceed as a miss.
* Fabric credits withheld on each output channel, reset in mid-traffic with the L2
  and memory models reset too, an access on every input in the first cycle after
  reset, and a random initial state for the design.
* A cycle watchdog in every test.
* Agents that lose or hold snoops, lose or delay snoop answers, and lose write data
  or send only its first beat, per line and attempt, and agents that keep a credit
  grant unused. Every agent reports a second snoop of one job and attempt. A register model of the register map, moved by every event the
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
   * - ``order_same_line``, ``order_same_set``
     - Back-to-back requests from several agents on one line and on one set.
   * - ``line_block_holds_line``
     - A ReadUnique's CompAck is held for 200 to 320 cycles while an unsupported
       atomic and another ReadUnique queue on its line. The atomic must not be answered,
       and the first requester must not be snooped, before that CompAck leaves.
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
   * - ``snoop_stray_answer_unexpected``
     - A dirty owner's recall data spends 110 cycles in the mesh, so its NoCopy to the
       resend is held. An InvAck or a data beat pair from an agent that the job never
       snooped, with the job's home ID and attempt 0, must count as unexpected (log
       cause 0) and change nothing. A ReadNoSnp and a fetch-add each get the owner's
       dirty word, and memory ends with it.
   * - ``review_slow_ack_not_reused``
     - Review case R-5 with ``SNOOP_TIMEOUT`` at 40. A sharer's InvAck to attempt 0 of
       a ReadUnique takes 130 cycles, after the resend was answered, and counts as a
       duplicate of its own job, which keeps its home ID until then. Twelve ReadUniques
       follow, each on a line whose attempt 0 reaches the same sharer 150 cycles late,
       and each must get its line after that sharer's own answer.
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
   * - ``snoop_fanout_backpressure``
     - Six invalidations of lines shared by twelve agents start together, from a
       non-sharer's ReadUnique or a sharer's CleanUnique, while the snoop credits are
       withheld in bursts. Every sharer gets exactly one invalidate per job, with
       attempt 0, each request completes after its acks, and nothing is resent.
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
   * - ``alc_flush_behind_queued_ops``
     - One, two or five atomics on a cached line, accepted back to back, with a
       ReadShared, ReadNoSnp, ReadUnique or Evict accepted in the next cycle. The
       request asks for its flush while the last atomic is staged for the queue. The
       line is written once, and a fetch-or of zero reads the swapped value plus every
       operand.
   * - ``alc_queue_beside_head_atomic``
     - Eight agents keep atomics going on one cached line while 24 head atomics on
       fresh lines execute. Both the stream line and every fresh line read back their
       expected values.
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
   * - ``alc_ram_correctable_logged``
     - A one-bit flip in one word of a hot cached line is corrected for the add that
       reads it, which returns the model's old value. ``ALC_CE_COUNT`` reads 1 and
       ``LB_ERR_LOG`` holds valid, the line-cache bit, the slot and the syndrome of
       the flipped bit.
   * - ``alc_ram_uncorrectable_drops_line``
     - A two-bit flip in one word of a cached line hit by a burst of ten atomics.
       The first atomic on that word and every later one on its beat complete with
       status error, the others complete normally. Right after the error the line is
       written to memory with all strobes and that beat poisoned and leaves the
       cache. Atomics of the burst that had not reached the operation queue by then
       are served from memory and each writes the merged line whole, the beat still
       poisoned. An atomic accepted after the error was answered must not be served
       by the cache. A later read gets the poison. Every read of the broken word is
       counted and logged as a line-cache uncorrectable error.
   * - ``alc_ram_error_slot_logged``
     - Six other lines are installed first, so the line with the flipped word sits in
       a later slot, and ``LB_ERR_LOG`` must name that slot.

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

Sync requests
-------------

A Sync request takes an atomic's path through the home model, and the model executes it
in line order where an atomic executes, with a waiter table of its own
(``dv/tb/home_sync.cpp``) of 64 entries in lhn36, 128 in lhn128 and 16 in the layout
build. The table keeps every parked request in park order with the word it found, the
recorded holder of each lock waiter and, once the waiter is woken, the answer it is due.
Each execution follows the outcome table of the specification, after the cases that take
precedence: a quarantined requester, then a poisoned word (in memory, in recalled data or
in the line cache), then a malformed word, whose waiters are all due status poisoned. The
new word goes into the line's value as an atomic's result does, so reads, flushes and
evictions are checked against it. An answer at execution is checked like an atomic's, with
``result[63]`` the done flag over bits 62:0 of the word found. A woken waiter must get
AtomicResult with home ID 0, its status, and the word it parked on. Done answers of one
word must leave in park order. An entry is free for executions from the cycle after its
answer reaches the port, also while the model still holds that answer (below), and
``SYNC_OCCUPANCY`` moves in that cycle. The waiter's counter counts once the answer is
matched. A quarantine takes
effect in the table at the cycle the home acts on it (one timeout after the harness loses
the last attempt), and ``SYNC_CANCEL`` at the cycle the test writes it.

The ports show no execution that parks. The model takes a request as accepted once a
later request of its line has passed it, or once it has had no Retry for 32 open cycles
of the response channel. An open cycle carries no response while the home holds at least
two response credits (one more than it needs, because the home may see a returned credit
a cycle late). A Retry waits in the round robin behind the other sources and for
credits, so a busy or starved response channel holds it back for as long as that lasts,
and those cycles do not count. The model executes a head that will park once its snoop
answers and memory read are in. A woken waiter's answer
may leave before the answer of the request that woke it, so an answer that reaches the port
before the model has woken its waiter is held until it has, and is matched after the waking
execution has written its word. The waking request must have been taken by the request port
before the answer left. A held answer also waits for every Sync request of its line that
the port took before the answer left and the model has not executed. When a request
that the model would park is answered not queued, and requests the model has not reached
could have taken the last entries, the model takes the answer. The model sees an execution
only when its answer leaves, so it accepts either order of a cancel and a LockRelease
handover on the same word within 24 cycles of each other, and settles the order from the
head waiter's answer. It keeps no such choice for a quarantine, and the tests keep
quarantines away from executions on the words they touch.

The tests are in ``dv/tb/tests_sync.cpp`` and run in the lhn36 suite, except the two
release error cases of ``dv/tb/tests_directed.cpp``, which lhn128 runs as well. Each compares
every register with the register model at its quiet points and reads back every line it
touched at the end.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and checks
   * - ``sync_lock_rows``
     - Every LockAcquire and LockRelease row on a lock word: acquire of a free lock,
       two waiters woken in park order by releases, a release by a non-holder and of a
       free lock (release errors), a release without waiters, and the holder's own
       LockAcquire, which parks until a cancel answers it.
   * - ``sync_store_frees_lock``
     - A plain store frees a lock with two waiters, which stay parked. The next
       LockAcquire hands the lock to the head waiter and parks. After a second store a
       LockRelease from a non-holder hands it on with a release error.
   * - ``sync_barrier_rows``
     - N zero, a completion with two waiters answered in park order with counts 0 and
       1, an arrival that parks on count 0 of the next generation, a plain store that
       sets the count above N (status error, the waiter stays), and a second completion.
   * - ``sync_table_full``
     - 64 waiters fill the table. A LockAcquire and two BarrierArrives are answered
       not queued, and the barrier count still moves. A handover frees an entry that a
       later park takes. ``SYNC_OCCUPANCY`` is checked full, after the handover and after
       a write, and a cancel of every word answers every waiter.
   * - ``sync_cancel_words``
     - A cancel of one word answers its two waiters only. A request that parks after
       it stays parked, and a cancel of every word answers the waiters of two other
       words. The holder's releases then find no waiters.
   * - ``sync_reset_waiters``
     - Reset with two waiters parked, a BarrierArrive in the first cycle after reset,
       then a LockAcquire and LockRelease that find no waiter. An answer to a request
       from before the reset fails the test.
   * - ``sync_registers``
     - ``SYNC_ERR_LOG`` with a release error and then a barrier error (the second
       replaces the first and sets overflow), its bit 31 and bit 0 writes, the
       occupancy's high-water mark after a cancel and after a write, and the counters
       cleared by writes.
   * - ``sync_malformed_requests``
     - ``amo_op`` 3 to 15, posted, 32-bit and misaligned Sync requests on a lock with a
       waiter get status error and result zero, are not logged, and leave the word and
       the waiter as they were.
   * - ``sy1_parked_head_dirty_line``
     - Review case SY-1. A LockAcquire heads a line whose other beat is dirty in
       another agent, recalls it with the line cache full of 16 lines, and parks. A read
       of the line right after must return the recalled bytes.
   * - ``sy2_back_to_back_parks``
     - Review case SY-2. With 63 entries taken, two LockAcquires on two words are
       issued in the same cycle. Exactly one parks and the other is not queued.
   * - ``sy2_cancel_around_handover``
     - Review case SY-2. A cancel of a lock word is written 0 to 23 cycles after the
       holder's LockRelease is issued, so it lands on each side of the handover. The
       second waiter is always cancelled, the head waiter is handed the lock or
       cancelled, and the lock ends free.
   * - ``sy3_poisoned_word``
     - Review case SY-3. A lock and a barrier word, each with two waiters, are written
       back poisoned by a plain store. The release and the final arrival get status
       error, and all four waiters get status poisoned.
   * - ``sy3_malformed_word``
     - Review case SY-3. The same with reserved bits set by plain stores.
   * - ``sy4_holder_quarantined``
     - Review case SY-4. The holder of a lock with two waiters is quarantined over
       another line. Both waiters get status poisoned, a later LockAcquire gets status
       poisoned, the agent's own request gets Comp with status error, and a release from
       another agent frees the lock.
   * - ``sy4_new_holder_quarantined``
     - Review case SY-4. The new holder, handed the lock by a release, is quarantined,
       and the waiter left behind it gets status poisoned.
   * - ``sy4_chained_requester``
     - Review case SY-4. A LockAcquire waits behind a read whose CompAck is withheld,
       its agent is quarantined, and it gets status error when it executes. The holder
       then releases.
   * - ``sync_release_error_keeps_word``
     - A LockRelease of a free lock without waiters on a cached line, with a fetch-or
       of the same word 1 to 4 cycles behind it. The release gets status error, and the
       fetch-or returns 0 and leaves the word 0 in the cache and in memory.
   * - ``sync_release_error_then_handover``
     - A lock held by one agent with a waiter parked. A non-holder's LockRelease gets
       status error, and the holder's release 1 to 5 cycles later gets done with the
       word it held and hands the lock to the waiter, which then releases it.

The SY-4 case of a new holder whose answer is still in the wake queue when it is
quarantined needs the response channel held at that moment, which these tests do not
do. The poisoned words of SY-3 come from poisoned memory, not from a lost line or a line
cache RAM error.

Victim engine and broadcast sets
--------------------------------

In these tests a set is filled with 16 lines before the miss that needs a victim. To
make a chosen line the only possible victim, every other line of the set is given a
tracker that stays active, a forward whose owner holds its answer until the test
releases it. The victim buffer is filled the same way, with one miss in each of eight
full sets whose owners hold every answer. Uncorrectable directory entries are made by
flipping two bits of an entry in one read of its row, through the RAM models' flip
hook.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it shows
   * - ``dr03_evict_with_request_behind``
     - DR-03. A dirty owned line is evicted while a ReadShared, ReadUnique, ReadNoSnp
       or WriteNoSnp for it follows the evicting miss by one to four cycles. The
       request waits for the victim entry, the owner is recalled once, and the
       request gets the owner's data.
   * - ``test_model_victim_behind_eviction``
     - The same with a shared victim and CleanUnique or ReadShared behind it, so the
       sharers are invalidated and a sharer's CleanUnique is served with data.
   * - ``test_model_victim_bypass_chain``
     - Three lookups of one set in consecutive cycles (a miss, then two lines that are
       its only possible victims). Whichever was evicted waits for its victim entry.
   * - ``dr06_victim_buffer_full``
     - DR-06. With the buffer full of slow recalls, misses in two other full sets
       replay. One freed entry goes to the older replay, and the younger completes
       only after a second entry frees.
   * - ``test_model_full_victim_replay``
     - A full-buffer replay completes when the first victim entry frees, with no
       other traffic.
   * - ``test_model_replay_free_in_flight``
     - A busy-way replay whose trackers retire zero to nine cycles after it is
       accepted still looks up again and completes.
   * - ``test_model_reservation_released``
     - The entry held for the older full-buffer replay is not needed by it, because an
       Evict left an invalid way in its set, and goes to the younger replay.
   * - ``victim_dirty_owner_writeback_in_flight``
     - The owner of a dirty line sends a full or partial writeback from two cycles
       before to five after the miss that evicts the line. Either order is correct,
       and at least one round must have the recall meet the writeback.
   * - ``victim_buffer_full_same_set_stream``
     - 24 misses to one full set while the buffer is full of slow recalls, then every
       line of the set read back.
   * - ``victim_keeps_poison``
     - The evicted line is held dirty with one beat poisoned. The victim's memory
       write carries ``WUSER`` on that beat, and a later read gets poison on that beat
       only.
   * - ``victim_quarantined_owner``
     - Three victims meet a quarantined agent. An O line whose owner was quarantined
       before the miss is lost: no recall, one memory write of the whole line with
       ``WUSER`` on both beats, ``LOST_LINE_COUNT`` up by one and a lost-line entry in
       ``RECOVERY_LOG`` under a victim home ID. An O line whose owner loses all four
       attempts of the victim's recall is written the same way, no earlier than the
       last timeout, and counts one quarantine and no lost line. An S line invalidates
       only its sharers that are not quarantined and writes nothing. The other ways
       are held by reads that keep their CompAck back, so no snoop but the victim's
       can time out. Both O lines read back poisoned, the S line clean.
   * - ``victim_evicts_waiting_atomic``
     - An atomic on a dirty line follows the miss that evicts the line by one to four
       cycles. It must complete with AtomicResult and status OK. Its old value is
       checked by the home model once the model executes atomics.
   * - ``atomic_victim_replay_first_read_error``,
       ``atomic_victim_replay_second_read_error``
     - A fetch-add on a dirty line follows, by two cycles, the miss that evicts the
       line, and the owner answers the victim's recall 200 cycles late. The atomic reads
       memory as it heads its line, its lookup finds the line in the victim buffer, and
       it reads the line again once the victim entry has written it back. One of the two
       reads is answered ``SLVERR`` (first round) or ``DECERR`` (second round) on both
       beats. The line must be read exactly twice, the second read must leave after the
       first has ended, and only the second read counts. When the first read fails the
       atomic returns the old word with status OK and the line is installed, so a later
       ReadNoSnp and memory hold it without poison. When the second read fails the
       atomic completes with status error and result 0, and the line is written back
       with ``WUSER`` on both beats and reads back poisoned.
   * - ``atomic_victim_replay_slow_first_read_error``,
       ``atomic_victim_replay_slow_second_read_error``
     - The same with a memory latency of 700 cycles for the atomic's first read, which
       then outlasts the victim entry. The second read must wait until the first has
       ended, and the outcome is the same as above.
   * - ``r4_broadcast_includes_requester``
     - R-4. Every entry of a set is made uncorrectable. A writeback, a ReadNoSnp of
       the requester's own dirty line and a WriteNoSnp each recall their requester,
       the writeback completes without DBID, and memory gets the dirty data.
   * - ``r4_broadcast_atomic_own_dirty``
     - R-4 for atomics. Every entry of a set is made uncorrectable, and a fetch-add by
       the line's dirty owner recalls the owner itself. The old value and a later
       ReadNoSnp are checked by the home model, so the add must run on the dirty bytes.
   * - ``dir_two_bit_flip_with_traffic``
     - Random traffic on 24 lines of one set while one entry of its row becomes
       uncorrectable. The set must broadcast afterwards, and nothing is lost.
   * - ``dir_uncorrectable_in_flight``
     - Three entries become uncorrectable while forwards, recalls, invalidations and
       a writeback crossing a forward are in flight in the set. Every transaction
       completes correctly, and every line reads back right.
   * - ``global_broadcast_mode``
     - Nine sets with an uncorrectable entry. The first eight fill the broadcast-set
       table, the ninth sets ``BCAST_MODE``, and a miss in a clean set broadcasts.
       After a flush, software clears the table and the mode, clean sets stop
       broadcasting, and the ninth set, which never entered the table, broadcasts
       again.
   * - ``random_victim``, ``random_victim_backpressure``, ``random_victim_errors``
     - Random traffic on 12 sets of 20 to 36 lines beside 24 sets of 8, so victims
       run under forwards, writebacks, Evicts and non-coherent writes, with withheld
       credits and AXI stalls, and with memory errors. Each run must make more than
       100 victims.

Registers, timeouts and recovery
--------------------------------

The RAS tests set ``SNOOP_TIMEOUT`` to 100 to 300 cycles so that resends come
quickly, and compare every register with the register model at the end of each step.

A test keeps a CompAck back by giving its agent an answer delay that only the test
ends. The home model releases every CompAck wait of an agent when it is quarantined,
and a wait that starts later is released at once. It recovers a wait by the watchdog
when no CompAck has come two periods and 16 cycles after the data or Comp left, or
earlier when a message of the next request of the line, or the reuse of the home ID,
shows that the design has recovered it, but never before one period less 64 cycles.
A CompAck that arrives between those bounds cannot be judged, and the model reports
it as a testbench error.

A job lost to a quarantine must also end soon after it. The home model starts a settle
bound of 46 cycles at the nominal expiry of the timeout that quarantined the agent, or
later at the end of a memory read, write data or another agent's answer that the job
still waited for, and reports the job's data, Comp, atomic answer or memory write when
it comes after the bound. This holds for every job that waited on the agent when it was
quarantined: forwards, recalls, reads and CleanUniques behind an invalidation,
WriteNoSnp, atomics, victim entries, and the writebacks and WriteNoSnps whose writer
was quarantined. The bound is the one of the interface specification's Quarantine
section. The check assumes that the output channels have credits and that the memory port
accepts, which holds in every test that quarantines an agent. On the current RTL the
lost jobs of the quarantine tests end 5 to 12 cycles into the bound. The memory write
of an atomic whose recall was lost is the exception, at 27 cycles, because the line
goes to memory through the atomic line cache's scratch row after the answer.

A deliberate test bug on a copy of the tree shows that the check fires: the snoop
unit's done report of a job marked lost was held back 64 cycles. All five quarantine
tests run on the copy failed (``victim_quarantined_owner``, ``ras_quarantine_waiters``,
``dr08_quarantine_lost_line``, ``ras_recall_lost_by_other_job`` and
``ras_write_nosnp_recall_lost_partial``), each with data-out, Comp or memory write
reported 24 to 29 cycles past the settle bound.

The line-buffer and line-cache tests flip chosen bits through the RAM wrappers' hook
and compute the syndrome they expect from the extended Hamming code. Data bit i takes
the i-th codeword position from 3 that is not a power of two, and the syndrome holds
the XOR of the flipped positions in bits 6:0 and the overall parity mismatch in bit 7.
A flip of data bit 37, at position 44, gives 0xAC. The harness takes RAM bits 63:0 of
a line-cache word, and of the first word of a line-buffer beat, as data bits 63:0.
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
       quarantined agent. For CompAck waits it accepts a watchdog recovery shown by the
       next request or reached at the deadline, with its count and log, and a release
       by a quarantine that makes the line lost, and it reports a next request before
       the period, one while the wait holds with the watchdog off, and a lost line
       returned without poison. For a WriteNoSnp that meets a lost line it accepts a
       memory write with all strobes and ``WUSER`` on each beat not written in full or
       sent poisoned, and reports a write with only the WriteNoSnp's strobes, a short
       beat without ``WUSER``, ``WUSER`` or other bytes on a beat written in full, and
       a Comp with status poisoned. For a WriteNoSnp whose recall is lost it accepts a
       Comp with status poisoned after the last timeout and a memory write with all
       strobes and ``WUSER`` on both beats, whatever its bytes, and reports a Comp with
       status OK, a Comp or memory write before the last timeout, a write with only the
       WriteNoSnp's strobes, and a write made by the lost-line rule. For a ReadNoSnp's
       recall and a ReadShared's forward that lose every attempt, and for a forward lost
       when another job's last timeout quarantines its owner, it accepts poisoned data
       and a poisoned write of the whole line after that timeout, and reports home data
       or a memory write before it. For an atomic whose recall is lost it accepts
       status poisoned with result zero and a poisoned write of the whole line after
       the last timeout, and status error for the atomic queued behind it, and reports
       status OK or error for the head, an answer before the last timeout, a write
       without poison and a missing write. It accepts the data and write of a lost
       recall exactly at the settle bound, and a lost forward's data at the bound after
       a memory read made after the quarantine, and reports each of them, and the
       atomic's answer and write, one cycle later. Runs without the RAS unit.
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
   * - ``lb3_quarantine_releases_block``, ``lb3_quarantine_releases_tracker``
     - Review case LB-3 with ``WATCHDOG`` at 0. A requester keeps back the CompAck of a
       ReadShared, whose data carries a line block's home ID, or a tracker's when reads
       from agents 16 to 31 hold all 16 line blocks with their own CompAcks. The
       requester is then quarantined by an invalidation it never answers on another
       line. ``QUARANTINE_RELEASE_COUNT`` must rise by one in each round, and the next
       request of the line must complete: a line granted E is a lost line and returns
       poison, and a line held in S is invalidated at its other sharers and served from
       memory. The withheld CompAck is dropped as a message from a quarantined agent
       in the first round and counted as unexpected after the release in the second.
   * - ``lb3_quarantine_releases_block_watchdog``,
       ``lb3_quarantine_releases_tracker_watchdog``
     - The same with ``WATCHDOG`` at 1,000. The next request must complete less than
       one period after the withheld CompAck's data, and after two periods
       ``WATCHDOG_COUNT`` must still read 0, because the released wait is not
       recovered again.
   * - ``lb6_watchdog_recovers_block``, ``lb6_watchdog_recovers_tracker``
     - Review case LB-6 with ``WATCHDOG`` at 600. A requester that is not quarantined
       keeps back the CompAck of a ReadShared on a shared line, in a line block or in
       its tracker as above. The next ReadShared of the line must not complete within
       the first period less 150 cycles, and must complete within the watchdog's window
       of one to two periods and 16 cycles after the data. ``WATCHDOG_COUNT`` then
       reads 1, ``RECOVERY_LOG`` holds cause CompAck overdue
       with the requester and the home ID its data carried, and the watchdog status
       bit is set. The CompAck sent afterwards is counted as unexpected.
   * - ``ras_scrub_single_flip``, ``ras_scrub_double_flip``
     - The patrol scrubber finds a one-bit flip in set 100 and corrects it, or a
       two-bit flip and logs it uncorrectable, with set, counters and status.
   * - ``scrub_full_pass``
     - The scrubber runs with ``SCRUB_INTERVAL`` at 1, which acts as 16. It reports
       no full pass before 2,048 scrubs could have been made and no more than one set
       per 16 cycles, then reports the pass within twice that time with the next set
       back near 0. The bit stays set with the scrubber stopped, the registers match
       the register model, and the owned lines are read back through their owners.
   * - ``ras_counters_quiet``
     - Reads, forwards, writebacks, Evicts, non-coherent requests, atomics and 12,000
       cycles of random traffic without an injected error. Every counter except
       ``RETRY_COUNT`` reads 0, every log is invalid, ``IRQ_STATUS`` is clear and
       irq is low.
   * - ``linebuf_correctable_exact``
     - Six one-bit flips in line-buffer beats, each in the only read of its beat
       (the data of a ReadNoSnp from memory, or writeback data on its way to
       memory), with other trackers held so the home IDs differ. ``LB_CE_COUNT``
       reads 6, and ``LB_ERR_LOG`` holds the first flip's syndrome and home ID with
       overflow set.
   * - ``review_late_answer_after_resend``
     - Review case R-5. An invalidation ack is late, so attempt 1 is sent, and its
       answer to attempt 1 arrives after the job ended and its home ID was reused. It
       is dropped and counted as unexpected.
   * - ``dr08_quarantine_lost_line``
     - DR-08. A quarantined agent's dirty and clean owned lines return poison and are
       written with poison when touched, and its writeback whose second beat never
       came is written with poison.
   * - ``ras_forward_lost_by_other_job``, ``ras_recall_lost_by_other_job``
     - An agent owns one line dirty, shares another with agent 20, and answers no snoop
       of either (``SNOOP_TIMEOUT`` 120). Agent 7's ReadUnique of the shared line starts
       first, and a ReadShared (forward) or ReadNoSnp (recall) of the owned line follows
       60 cycles later in the first round and 180 in the second. The invalidation's last
       timeout quarantines the agent while the other job is still at attempt 2 or 3, and
       in the first round its attempt 3 leaves after the harness has dropped the agent
       and before the home quarantines it. Both requesters get the line poisoned, the
       owned line is written whole with ``WUSER`` on both beats and reads back poisoned,
       and the home model checks that neither the data nor the write comes before the
       quarantine. One quarantine is counted, and the resends and timeouts of both jobs
       match the register model. The agent is released at the end of each round.
   * - ``snoop_queue_settled_resend``
     - Agent 4 shares two lines and answers no snoop of either (``SNOOP_TIMEOUT``
       600). A CleanUnique of the second line starts 1,050 cycles after the first
       line's invalidation, so its resend of attempt 2 falls due about 140 cycles
       before the first job's last timeout quarantines agent 4. From 200 cycles before
       that timeout the snoop credits are withheld, a CleanUnique that invalidates 14
       sharers takes every credit and leaves six snoops waiting ahead of the resend,
       and slow reads and writebacks fill the tracker table, so two CleanUniques of
       lines shared by six agents are retried. The quarantine settles both jobs while
       the resend waits, and the two freed trackers go to the retried requests, one of
       them with the settled job's home ID. Once the credits come back, every sharer
       must get one invalidation per attempt, the requests must complete within 1,000
       cycles, the settled CleanUnique gets status poisoned, the duplicate and
       unexpected answer counters stay at 0, and every register matches the register
       model. The hold is kept shorter than a timeout, so no snoop waits for a credit
       past its own timeout.
   * - ``snoop_queue_settled_many``
     - The same with four settled jobs and five retried requests. The fillers are
       forwards, so that every read-class tracker has a snoop waiting while the credits
       are withheld.
   * - ``snoop_queue_forward_quarantined``
     - The same with one settled ReadShared forwarded to agent 4 as the dirty owner,
       and forwards of dirty lines as the retried requests. The settled requester gets
       the line from memory poisoned, the line is written whole with poison, and each
       owner of a retried request gets one forward.
   * - ``snoop_queue_resend_at_output``
     - As ``snoop_queue_settled_resend`` with nine invalidations in the sink, so that
       only one snoop waits ahead of the resend and the resend itself can be waiting for
       a credit when the job settles. Such a resend may still leave, to the quarantined
       agent, once the credits come back, and the home model accepts it when it leaves
       within eight cycles of the credits' return.
   * - ``ras_lost_line_evict``, ``ras_lost_line_writeback``,
       ``ras_lost_line_clean_unique``
     - Agent 4 owns one line dirty and one clean and is quarantined by an
       invalidation it never answers on a third line. Agent 9 then sends an Evict
       (it is not in the presence set), a WriteBackFull (it is not the owner) or a
       CleanUnique of each owned line, and agent 11 reads it with ReadShared. The
       lookup takes the entry as I, so the Evict and the writeback get a plain Comp
       and the CleanUnique gets poisoned data in E. Each of them must write the whole
       line with poison, because none makes the memory copy good, so the ReadShared
       returns poison (forwarded by agent 9 after the CleanUnique).
       ``LOST_LINE_COUNT`` rises by one per line, and ``RECOVERY_LOG`` holds cause
       lost line with agent 4, with overflow set by the second line.
   * - ``ras_lost_line_write_nosnp_partial``
     - The same quarantine, then agent 33 writes bytes of beat 0 only (mask 0x00ff0ff0)
       of each owned line with WriteNoSnp, and agent 11 reads the line with ReadShared.
       The WriteNoSnp gets its DBID and Comp with status OK. Its memory write must have
       all 64 strobes and ``WUSER`` on both beats, because neither beat was written in
       full, so the ReadShared returns poison in both. ``LOST_LINE_COUNT`` and
       ``RECOVERY_LOG`` follow as above.
   * - ``ras_lost_line_write_nosnp_first_beat``
     - The same with all of beat 0 and half of beat 1 written (masks 0xffffffff and
       0x0000ffff). Only beat 1 carries ``WUSER``, and the ReadShared returns beat 0
       with the bytes written and beat 1 poisoned.
   * - ``ras_lost_line_write_nosnp_second_beat``
     - The same with two bytes of beat 0 and all of beat 1 written. Beat 0 is poisoned,
       and beat 1 reads back as written.
   * - ``ras_lost_line_write_nosnp_full``
     - The same with the whole line written. The memory write carries no ``WUSER``, and
       the ReadShared returns the line as written without poison.
   * - ``ras_lost_line_write_nosnp_poisoned_beat``
     - The same with the whole line written and a payload parity error on beat 1. Beat 1
       is poisoned in memory and in the ReadShared, and beat 0 reads back as written.
   * - ``ras_write_nosnp_recall_lost_partial``
     - Agent 4 owns a line dirty, and in a second pass agent 5 owns another line clean.
       Agent 33 writes bytes of beat 0 only (mask 0x00ff0ff0) with WriteNoSnp, and the
       owner loses every attempt of the recall, so this job quarantines it. The
       WriteNoSnp gets Comp with status poisoned, no earlier than four timeouts after
       it was accepted. Its memory write must have all 64 strobes and ``WUSER`` on both
       beats, and agent 11's ReadShared that follows returns both beats poisoned.
       ``QUARANTINE0`` holds the owner, ``QUARANTINE_COUNT`` rises by one per pass with
       three resends and four snoop timeouts, and ``REQ_ERR_LOG`` holds cause agent
       quarantined with agent 4, with overflow set by the second pass.
       ``LOST_LINE_COUNT`` stays 0, because the lookup found the owner live. The owner
       is released at the end of each pass.
   * - ``ras_write_nosnp_recall_lost_full``
     - The same with the whole line written. Unlike a WriteNoSnp that meets a lost
       line, the memory write still carries ``WUSER`` on both beats, and the ReadShared
       returns the line poisoned.
   * - ``ras_atomic_recall_quarantined_int``, ``ras_atomic_recall_quarantined_fp64``,
       ``ras_atomic_recall_quarantined_cas``
     - Agent 4, and agent 5 in a second pass with posted atomics, holds a line dirty
       with a known word at byte 16 and loses every attempt of the recall that agent
       12's atomic on that word sends it (a 32-bit add, an FP64 add, or a
       compare-and-swap whose compare value is the owner's word). Agent 13's atomic
       waits behind it. The head atomic waits on the quarantined owner, so it gets
       status poisoned with result zero no earlier than four timeouts after it was
       accepted, executes nothing and is not installed, and the whole line is written
       with ``WUSER`` on both beats. The queued atomic then finds the line poisoned in
       memory and gets status error. Agent 34's ReadNoSnp returns both beats poisoned,
       memory holds them poisoned, and a third atomic gets status error. The quarantine
       counts as in the WriteNoSnp tests above, with no lost line. After the release a
       WriteNoSnp of the whole line makes the line good and an atomic on it succeeds.
   * - ``dr09_resent_forward_no_double_data``
     - DR-09. The owner serves attempt 0 of a forward but answers late, the resent
       forward finds it in S or I, and the requester receives the line once.
   * - ``test_model_forward_resend_nocopy_first``, ``test_model_recall_resend_nocopy``,
       ``test_model_forward_repeat_shared``, ``test_model_late_answer_owner_reuse``
     - The message-model counterexamples that need a resend, as the protocol models
       document gives them.
   * - ``snoop_data_beat_lost_fwd_shared_beat0``, ``snoop_data_beat_lost_fwd_unique_beat0``,
       ``snoop_data_beat_lost_recall_beat0``
     - Agent 5 holds a line in M with a word stored at byte 0, and agent 6 sends
       ReadShared, ReadUnique or ReadNoSnp (``SNOOP_TIMEOUT`` 60). Beat 0 of agent 5's
       snoop data has a header parity error, so the home drops it and takes the answer
       at beat 1 with the snoop marked lost. The ReadNoSnp gets both beats poisoned. A
       forward's requester keeps the owner's line, and its CompAck is in before the
       snoop data, so the home sends it nothing. The line is written whole with
       ``WUSER`` on both beats, and agent 32's ReadNoSnp returns it poisoned, never
       with memory's stale word as good. ``DIN_HEADER_PARITY_COUNT`` rises by one,
       ``ANSWER_ERR_LOG`` holds cause data-in header parity with agent 5 and attempt
       0, and no timeout is counted.
   * - ``snoop_data_beat_lost_fwd_shared_beat1``, ``snoop_data_beat_lost_fwd_unique_beat1``,
       ``snoop_data_beat_lost_recall_beat1``
     - The same with the word at byte 40 and beat 1 dropped. The answer never counts,
       agent 5 answers the resend with NoCopy, which is held, and the job ends at the
       timeout of attempt 3 with the snoop marked lost. One resend and four timeouts
       are counted, and the line reaches memory and agent 32 poisoned as above.
   * - ``snoop_data_beat_lost_atomic_beat0``
     - A value-returning 64-bit add of agent 6 on byte 0 recalls agent 5, whose beat 0
       is dropped. The atomic gets status poisoned with result zero, is not installed,
       and the line is written whole with poison.
   * - ``forward_done_lost_one_line_shared``, ``forward_done_lost_one_line_unique``
     - Agent 5 holds a line in E, and agent 6's ReadShared or ReadUnique is forwarded
       to it (``SNOOP_TIMEOUT`` 50). The FwdDone has a parity error and is dropped,
       and agent 6 sends its CompAck as soon as the line arrives. The resend finds
       agent 5 without the line, and its NoCopy is held until the timeout of attempt
       3. Agent 6 must get exactly one line (the agent model and the home model both
       report a second one), the line is written whole with poison, and agent 32
       reads it back poisoned. ``SRSP_PARITY_COUNT`` rises by one with one resend and
       four timeouts.
   * - ``forward_done_lost_store_no_stale_line``
     - The ReadUnique case with a store by agent 6 right after its line arrives. No
       stale line may arrive over the store, agent 6 keeps the line in M with its
       word, and agent 32's ReadNoSnp recalls it and gets both beats poisoned, because
       the stored word covers only part of a poisoned beat.

Random tests and measurements
-----------------------------

``random_mix`` runs 32 requesters on a mixed footprint with sharing on four fixed
seeds, and ``random_hot`` concentrates the traffic on a few lines. ``random_backpressure`` adds withheld credits and AXI stalls, and
``random_errors`` adds injected memory errors and poisoned data. Their footprints keep
at most 16 lines per set, and the ``random_victim`` tests above overfill sets.

``random_throughput`` measures the requests that receive a line of data from the home
(data-out), completed per cycle over a 20,000-cycle window with the 40-cycle memory
model and no backpressure, against the target of 0.45. CleanUnique and reads served by
a forward move no data through the home and are not counted. Each of the 32 coherent
agents works on its own line in each of 64 sets, so every set holds 32 lines for 16
ways and misses keep the victim engine and memory reads busy. The test prints the
home's data-out lines per cycle beside the figure. ``random_flips`` runs the same
traffic and flips one stored bit per 1,000 RAM reads through the RAM wrappers' hook,
and reports the throughput against the same run without flips.
``random_throughput_uniform`` counts the same figure on random traffic: each coherent
agent has 160 lines of its own and shares a pool of 256, drawn uniformly over all
2,048 sets, with an L2 model of 48 lines, so Evicts and writebacks run, and a fifth of
the actions go to the shared lines so forwards and invalidations occur. It checks that
every kind of request appears in its window and that the window has at most 5 Retry
responses per 100 completed requests. It prints the data-from-home figure without
checking it, the completed requests of every kind per cycle and the retries per 100
completed requests. Both throughput tests print a profile of
the read-class trackers' lifetime, phase by phase, which is informative only.
``random_mix_atomic``, ``random_backpressure_atomic``, ``random_errors_atomic`` and
``random_hot_atomic`` run the same shapes with a quarter of the actions turned into
atomics on the hot lines, some of them reserved or misaligned. The earlier seeds
stay as they are.

Lock and barrier workloads
--------------------------

The workloads in ``tests_sync_load.cpp`` send Sync requests from the agents and check
every answer against the outcome rows of the Sync operations section. The request port
gives the line order, so the harness keeps the cycle in which the port took each
request (for a retried request, its resend) and applies the rows in that order after
the run. That order alone decides the word each request finds, which acquires park,
the waiter each release hands the lock to and the generation of each arrival. Every
sync word starts at zero through a swap of zero from a non-coherent agent, which also
puts its line in the atomic line cache.

In every workload each answer must be an AtomicResult with the status and result that
the rows give, and a parked waiter's answer must carry home ID 0. A lock grant must
reach the response port after the request port took the release that ended the tenure
before it, so at most one agent holds the lock as seen at the ports, and the grants
come in the order the rows make them, which is park order for every handover. No
waiter leaves a barrier generation before its last arrival was taken, the waiters of a
generation are answered in park order, and no answer of a generation comes before the
last arrival of the one before. Every non-coherent read or ReadUnique of a sync line,
and a non-coherent read at the end, must return the word the rows give at its place in
the line order.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - What it shows
   * - ``sync_lock_handover_time``
     - Agent 0 holds a lock whose line is in the atomic line cache, and 31 acquires
       park, one per cycle. Each holder releases as soon as its grant arrives and
       acquires again once its release is answered, eight tenures per agent, with
       response credits returned a cycle after use. The handover time of each release
       that finds waiters is measured.
   * - ``sync_barrier_32_time``
     - 32 agents send BarrierArrive with N of 32 in the same cycle, for eight
       generations, each once every answer of the last one is in. The time from the
       last arrival to the last answer of each generation is measured.
   * - ``sync_lock_counter_32``
     - 32 agents take one lock four times each. Each critical section reads a counter
       line with ReadUnique (or keeps it from its own last section), adds one through
       its L2 and gives the line up by a writeback before the release or to the next
       holder's forward. Each section must read the number of sections before it, and
       a non-coherent read at the end must find 128.
   * - ``sync_barrier_phases_32``
     - 32 agents pass 12 generations of a barrier, each arriving again 0 to 30 cycles
       after its answer, so arrivals of a generation meet answers of the last one. The
       word must end with count 0 and the generation it started with.
   * - ``sync_lock_counter_mixed``, ``sync_barrier_phases_mixed`` (seeds 1 and 2)
     - The same workloads beside random traffic of all 36 agents on other lines, with
       a third of it atomics on 24 lines, more than the atomic line cache holds, so the
       sync line is evicted. The barrier runs 24 generations, and two of its 32
       participants are non-coherent agents. While sync requests wait, agents that have
       no request on the sync line read it non-coherently (a flush from the line cache),
       write its other words non-coherently, and take it with ReadUnique into an L2,
       which stores to another word in most cases and then gives the line up by Evict,
       writeback or the next request's recall. Each test prints how many of each it
       made and fails when no read, write or ReadUnique was made.

The mixed lock workload spends most of its time waiting in the lock line's order, not
in the line cache. We measured it with ``+profile``, which makes the lock counter
workloads print the parts of every critical section that followed a handover. A section
runs from the LockRelease that handed the lock over (request port) to the holder's own
LockRelease. The figures below are in cycles over the 127 handover sections of each run::

    build/tb/obj/Vlhn_top +test=sync_lock_counter_mixed.1 +profile

.. list-table::
   :header-rows: 1

   * - Part of a section
     - ``sync_lock_counter_32``
     - ``sync_lock_counter_mixed.1``
     - ``sync_lock_counter_mixed.2``
   * - release to the next holder's answer (handover)
     - 7 / 8.0 / 8
     - 89 / 394.3 / 1,089
     - 129 / 385.9 / 990
   * - answer to the counter data at the holder
     - 12 / 51.5 / 99
     - 12 / 38.4 / 72
     - 12 / 41.2 / 73
   * - counter data to the holder's release
     - 3 / 11.7 / 31
     - 3 / 105.8 / 1,103
     - 3 / 129.5 / 907
   * - whole section
     - 23 / 71.1 / 123
     - 137 / 538.4 / 2,260
     - 180 / 556.6 / 1,734

Each cell gives min / mean / max. In the mixed runs a release found on average 5.5 plain
requests of the disturber (at most 21) ahead of it on the lock line, and the lock line
left the line cache and was installed again 0.6 times per handover (173 times in each
run, with 245 and 231 snoops of the line). Handovers in which the line never left the
cache took 380.6 and 411.8 cycles on average, against 404.8 and 362.7 for the others,
so the re-installs are a small part and the queue of plain requests ahead of the
release is most of it.
The release was never retried and waited at most 4 cycles at the request port. The
long tail of the time from the counter data to the release is harness think time: the
holder may be picked by the disturber for a ReadUnique of the lock line, and it sends
its release only once that request is done. No design fault stands out, because the
flush of a cached line by every plain request is the specified behaviour.

The wait limit of the mixed workload is 5,000 cycles per section plus 20,000, over
twice the worst section of either seed. It is a hang watchdog, not a target.

The targets of the barrier and queue-lock unit are checked by these tests, which print
their figures under their own name:

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Test
     - Measurement
     - Target
   * - ``sync_lock_handover_time``
     - from the cycle the request port takes a LockRelease to the cycle the next
       holder's AtomicResult is on the response port, line in the atomic line cache,
       response credits available, over every handover of 256 tenures
     - at most 8 cycles
   * - ``sync_barrier_32_time``
     - from the cycle the request port takes the last of 32 arrivals to the cycle the
       last of the 32 answers is on the response port, over eight generations
     - at most 40 cycles

A test here that fails on a known design issue is listed in
``dv/tb/known_failures.txt`` with its reason.

The harness cannot see when a request executes, only when the port took it. A full
waiter table is therefore predicted only where no answer is on its way, and a
workload that leaves the outcome open stops with a testbench error. The lock rows for
a quarantined holder, a poisoned or malformed word and a plain store that frees a lock
are not exercised by these workloads, and neither are cancels.

Reduction workloads and review cases
------------------------------------

The tests in ``tests_reduce_load.cpp`` and ``tests_reduce_rd.cpp`` send ReduceLine
requests from the agents, each with its operand line and byte masks as write data after
the DBID. Every test keeps a ledger of the reductions it sent, with the cycle in which
the request port last took each one (a retried request counts from its resend). That
cycle gives the line order, so the expected line follows from the operands alone,
applied element by element with the scalar rules of ``amo_ref``. FP sums are applied in
the same order, so an FP64 or FP32 sum is compared bit for bit. Each test reads its lines
back with plain loads and compares them with its ledger, beside the home model's own
checks of every answer and memory write. A line starts from a WriteNoSnp of the whole
line, and is put in the line cache by a reduction that ORs zero into every element.

The reduction registers are read directly. ``REDUCE_COUNT`` and ``REDUCE_ERROR_COUNT``
are cleared by a write at the start of a test that checks them, and ``REDUCE_ERR_LOG``
must hold the cause, agent and transaction ID of the first error after a clear, with its
line address, and overflow when a second error followed.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and checks
   * - ``reduce_mixed`` (seeds 1 and 2)
     - Every agent reduces into 24 lines, more than the line cache holds, at random,
       beside random traffic of all agents with atomics on other lines. Each line has its
       own operation and size (integer add, xor, or, unsigned max, signed min, FP64 and
       FP32 add), and a fifth of the reductions select random elements. Non-coherent
       reads of the reduction lines flush them now and then, and each must return exactly
       the reductions taken before it.
   * - ``reduce_all_reduce``
     - All 36 agents add a vector of four lines (64-bit and 32-bit integers, FP64 and
       FP32) into shared lines, meet at a BarrierArrive with N of 36, read every line
       with ReadShared (non-coherent agents with ReadNoSnp) and meet again, for four
       rounds. Every read must equal the sum of every vector so far in line order, and
       the barrier answers are checked by the lock and barrier workloads' reference.
   * - ``reduce_rd1_victim_w_held``
     - Review case RD-1. Sixteen lines that reductions left in the line cache fill it,
       and a head reduction on a line owned dirty elsewhere must evict one. In four of
       six rounds AXI W is held from the request on. The memory port has taken a write
       once both beats are in its W buffer (see Memory port), so the DBID may leave while
       W is held. The operand is then sent at once, and W stays held until it has landed
       and 12 to 250 cycles more. Exactly one filled line is written, once, with every
       strobe, no poison and the data its own reductions left. A beat that waits on W
       must not change until memory takes it. The head reduction's line is not written,
       and it reads back with the operand applied to the selected elements only, so
       masks left from the merge would show.
   * - ``reduce_rd2_pinned_double_flip``
     - Review case RD-2. A two-bit flip in one word of a cached line is read by a scalar
       add while a reduction 1 to 5 cycles behind it decides its DBID, or by a reduction
       held back by its operand while an add and a pinned reduction wait behind it. The
       adds on the broken beat complete with status error, every reduction with Comp
       status poisoned (with or without its DBID), the line is written with that beat
       poisoned and the other as it was, not before the pinned operand came, and reads
       back so. ``REDUCE_ERR_LOG`` holds cause 3. In a last round a reduction finds the
       error while a second one pins the line, and a third comes while the line is held
       poisoned. The third gets no DBID and completes poisoned after the drop. It reads
       the line from memory after the drop and writes it whole with the beat poisoned,
       and a ReadNoSnp then returns the poisoned beat without a flush. A fourth
       reduction on the dropped line does the same.
   * - ``reduce_rd3_scalar_then_reduce_int``, ``_fp64``, ``_fp32``,
       ``reduce_rd3_reduce_then_scalar_int``, ``_fp64``, ``_fp32``
     - Review case RD-3. A value-returning scalar atomic and a reduction of the same
       operation and size on one word of a cached line, 1 to 5 cycles apart in either
       order, and a second reduction right behind. The scalar must return the word as
       the order leaves it, and the line must read back with all three applied.
   * - ``reduce_rd3_sync_after_reduce``
     - Review case RD-3 for sync words. A reduction raises a barrier count to N - 1 and a
       BarrierArrive 1 to 4 cycles behind it completes the barrier. A reduction makes
       agent 3 the holder of a free lock, and a LockAcquire right behind parks until
       agent 3 releases. A reduction moves a held lock to agent 4, whose LockRelease right
       behind succeeds. A reduction right behind a LockRelease leaves the lock free.
   * - ``reduce_rd4_after_victim_choice``
     - Review case RD-4. Fifteen cached lines are pinned by reductions whose operands
       come 400 cycles after their DBIDs, so a head reduction on a new line must evict
       the sixteenth. A reduction on that line is sent 0 to 14 cycles after the head's
       memory read ends. It must complete, the line must be evicted, as it was before or
       after the reduction, and every line reads back as its ledger gives it.
   * - ``reduce_rd5_after_flush``
     - Review case RD-5, see below.
   * - ``reduce_directory_eviction``
     - A head reduction follows, by one to four cycles, the miss that evicts its line
       from the directory, with every other way held busy. It waits for the victim entry,
       looks up again and adds into the owner's dirty data.
   * - ``reduce_flush_while_waiting``
     - A plain read (ReadNoSnp or ReadShared) behind a pinned reduction must get its data
       after the operand and with the reduction applied, and a reduction behind the read
       installs the line again and invalidates the reader. A reduction one to four cycles
       behind a flush waits for it and installs the line again.
   * - ``reduce_all_slots_pinned``
     - Every slot of the line cache is pinned by a reduction whose operand comes 300
       cycles or more after its DBID, and a head reduction and a head atomic (posted in
       the second round) on two new lines follow. The reduction's DBID must come after
       the first pinning operand. The atomic finds no line it could evict, so it is not
       installed. It must be answered before the first pinning operand, with the old word
       when it returns one, and its line must be written once, whole, without poison and
       with the add applied. A later ReadNoSnp must return that line without a flush.
       Only one cached line is written, for the head reduction's install, and only after
       its own pinning operand, and every pinned reduction completes with status OK.
   * - ``reduce_requester_quarantined_in_chain``
     - Agent 4 loses the operand of a reduction and is quarantined on another line. The
       reduction ends with Comp status error after the quarantine and within the settle
       bound of 46 cycles from its timeout, a reduction behind it executes, and
       ``REDUCE_ERR_LOG`` holds cause 4.
   * - ``reduce_owner_quarantined_head``
     - A head reduction recalls a line whose dirty owner loses every attempt. It gets Comp
       status poisoned without a DBID, no earlier than four timeouts, and the line is
       written once, whole and poisoned, and reads back poisoned (cause 3).
   * - ``reduce_watchdog_in_chain``
     - With ``WATCHDOG`` at 1,000 the operand of a reduction never comes. It ends with
       Comp status error one to two periods after its DBID, counted once in
       ``WATCHDOG_COUNT`` with a write-data recovery and once as a failed reduction of
       cause 4, and the reduction behind it executes.
   * - ``reduce_ram_flips``
     - One-bit flips in the line cache's word RAMs, one about every 40 cycles, while 16
       agents reduce into four cached lines. Every reduction completes with status OK,
       every line reads back as the ledger gives it, ``ALC_CE_COUNT`` rises by at least
       the number of flips, and ``ALC_UE_COUNT`` stays.

The reduction targets are checked by these tests, which print their figures under their
own name:

.. list-table::
   :header-rows: 1
   :widths: 25 45 30

   * - Test
     - Measurement
     - Target
   * - ``reduce_hot_int``
     - 32 requesters on one line in the line cache with 64-bit integer add, each sending
       its next reduction as soon as the last is answered. Cycles per Comp over 1,000
       Comps after a 600-cycle warm-up
     - at most 3 cycles per reduction
   * - ``reduce_hot_fp64``, ``reduce_hot_fp32``
     - the same with FP64 and FP32 adds
     - at most 4 cycles per reduction
   * - ``reduce_home_time``
     - FP64 add reductions on a line owned dirty elsewhere, the line cache emptied by a
       read after each round so that a slot is free, the recall answered before and after
       the memory data
     - at most 28 cycles
   * - ``reduce_rd5_after_flush``
     - 32 reductions, one from each agent, right behind a plain load that flushes their
       line. The figure is the time from the first acceptance to the last Comp and from
       the first DBID to the last
     - consecutive DBIDs at most four cycles apart at the response port

Home time is measured from port timestamps. It runs from the cycle the request port
takes the reduction to the cycle its Comp is on the response port. From this we take
away the cycles covered by the recall (from the snoop on the snoop port to the owner's
last answer beat on the data-in port) or by the memory read (from AR taken to the last R
beat), each cycle once, and the operand's DBID round trip (from the DBID on the response
port to the last operand beat taken on the data-in port). For example, a reduction taken
at cycle 0 whose recall runs from 3 to 20 and whose memory read runs from 2 to 44, with
its DBID at 51, its last operand beat at 56 and its Comp at 66, has a home time of
66 - 42 - 5 = 19 cycles. The four-cycle limit of ``reduce_rd5_after_flush`` is one turn of
the round robin over the four sources of the response channel, since the DBIDs of the
chain are decided one per cycle. Their order at the port is free, so the gaps are taken
between the DBIDs sorted by the cycle they left.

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
     - Sixteen coarse lines fill a set, and a seventeenth line needs a victim. Every
       snoop of the set's lines after the miss must be an invalidation from a victim
       entry, exactly one line is evicted, and its entry invalidates exactly the
       agents of its set groups.
   * - ``lhn128_sync_table_full``
     - Agent 0 holds a first lock and agent 1 a second. Agents 1 to 127, one per cycle,
       park on the first and agent 0 on the second, 128 waiters from 120 L2 agents and 8
       non-coherent ones, so agents 0 and 1 each hold a lock and wait on the other.
       ``SYNC_OCCUPANCY`` must read 128. The next LockAcquire is answered at once with
       status OK, done clear and the holder's word, and a BarrierArrive with N of 2
       that would park gets done clear and count 0 but still writes count 1. Every
       holder then releases as soon as it is granted, and the locks pass through every
       waiter in park order. One more arrival completes the barrier alone, because the
       arrival that was not queued is not a waiter, and ``SYNC_OCCUPANCY`` reads 0.
   * - ``lhn128_sync_barrier_128``
     - All 128 agents arrive at a barrier with N of 128, for two generations, with the
       checks of the barrier workloads. The time from the last arrival to the last
       answer is printed and has no target.
   * - ``lhn128_reduce_coarse``
     - A head reduction on a coarse entry of five groups, from a non-coherent agent and
       from an agent inside a set group, invalidates every agent of the set groups, and
       the line reads back as memory plus the operand.
   * - ``lhn128_reduce_all_agents``, ``lhn128_reduce_upper_agents``
     - All 128 agents, or agents 36 to 119, send one reduction each into one line in the
       same cycle, for three or four rounds, with every other round selecting half of the
       elements. Most are retried and resent with their credit, and the line must read
       back as the ledger gives it after every round.
   * - ``lhn128_sync_release_error_keeps_word``,
       ``lhn128_sync_release_error_then_handover``,
       ``lhn128_snoop_stray_answer_unexpected``, ``lhn128_review_slow_ack_not_reused``
     - The lhn36 cases of the same names with every agent ID moved up by 64.
   * - ``lhn128_quarantine_in_group``
     - An agent inside a coarse group, which holds no copy, loses every attempt of
       the invalidation and is quarantined with a 200-cycle ``SNOOP_TIMEOUT``. The
       ReadUnique that waited on it gets poisoned data after four timeouts, the
       quarantine register and the quarantine, resend and timeout counters match the
       register model, a later snoop of its group leaves it out, and the release
       clears its bit.
   * - ``lhn128_snoop_data_beat_lost_*``, ``lhn128_forward_done_lost_*``
     - The lhn36 snoop recovery tests of a dropped snoop-data beat or FwdDone, run on
       the lhn128 build with the same agents.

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

The lhn36 sync workloads park up to 31 waiters, more than the 16 entries of the layout
build's waiter table, so the layout suite runs the same workloads at its own sizes.
``layout_sync_table_full`` is ``lhn128_sync_table_full`` with agents 1 to 16 parked on
the first lock. ``layout_sync_lock_handover`` is ``sync_lock_handover_time`` with 16
agents, against the same 8-cycle target, and ``layout_sync_lock_counter_16`` and
``layout_sync_barrier_phases_16`` are ``sync_lock_counter_32`` and
``sync_barrier_phases_32`` with 16 agents.

Six reduction tests that keep within the eight read-class trackers rerun under the
``layout_`` prefix: ``reduce_rd1_victim_w_held``, ``reduce_rd2_pinned_double_flip``,
``reduce_rd3_scalar_then_reduce_int``, ``reduce_rd3_reduce_then_scalar_fp64``,
``reduce_rd3_sync_after_reduce`` and ``reduce_flush_while_waiting``. Tests that pin 15
or more lines, and the targets, need more trackers. ``layout_reduce_retried`` sends 16
reductions into one line at once, so most are retried and resent with their credit, and
``layout_reduce_all_reduce_16`` is ``reduce_all_reduce`` with 16 agents, which fits the
waiter table of 16.
``random_errors`` ends by reading every register and comparing it with the register
model, which has counted the memory errors and retries the run caused.

Netlist simulation
------------------

The testbench in ``dv/netlist`` runs the layout build's gate netlists in four-state
simulation, with the platform's cell models and our RAM macro models
(``make netlist-sim`` on the synthesized netlist, ``make netlist-sim-routed`` on the
routed one). ``make netlist-sim-rtl`` runs it on the RTL of the same build, as a
check of the bench. It is written in SystemVerilog and shares no code with the C++
harness. The message layouts in ``lhn_netlist_pkg.sv`` are taken from the
specification's tables rather than from ``lhn_pkg``, and every expected value comes
from the specification.

Nothing starts with a value: the design, the macros and the cells start at x, and
only the bench's own inputs are driven from time 0. The bench drives its inputs one
time unit after the rising clock edge and samples the outputs one unit before the
next one, so the gates that switch at the edge never race with it. The first cycle
after reset is the one after the second clock edge that sees ``rst_n`` high. From
that cycle on, every valid, every ready, ``PREADY``, ``PSLVERR`` and ``irq`` must be
0 or 1 in every cycle, and a message must have no unknown bit while its valid is
high. The bench counts the fabric credits from reset and returns each one in the
cycle after its message.

.. list-table::
   :header-rows: 1

   * - Part
     - What it checks
   * - ``reset``
     - Reset from x and the directory initialization. In the first cycle after reset
       the three readys, the output valids and the AXI valids are low, ``PREADY`` is
       high and ``irq`` low. A register read starts in that cycle, and every mapped
       register is then read back at its reset value, with ``PSLVERR`` low, and one
       unmapped offset with ``PSLVERR`` high. The readys must rise together within
       SETS/4 + 32 cycles (96 here) and stay high.
   * - ``traffic``
     - The same reset, then one request at a time with every answer checked: a
       ReadShared on I (data, E), a ReadShared on a line owned dirty (forward-shared,
       the snoop-forward data written home), a ReadShared on S (data with the forwarded
       bytes, S), a WriteNoSnp on I (DBID, then Comp from the same tracker), a
       ReadUnique, WriteBackFull and ReadShared on one line, a ReadNoSnp on a line
       owned dirty (recall, dirty bytes merged over memory, grant none), an atomic add
       on a line owned dirty (recall, AtomicResult with the owner's value), three
       atomics on the line in the atomic line cache (add, 32-bit swap, posted or), a
       ReadNoSnp that flushes the line, ReadNoSnps of the written lines, and register
       reads and a write. No event may be counted and ``irq`` stays low.

For every expected message the bench checks its type, agent, transaction ID,
status, grant, result and data, and that a home ID is a tracker, or a tracker or a
line block for data that needs a CompAck. A snoop must have attempt 0, a tracker as
its owner and, for a forward, the requester's agent and transaction ID. After each
step the bench waits and fails on any message that no check claimed. The AXI memory
in the bench answers in order, checks that every burst is one aligned line, applies
strobes and poison as the specification gives, and counts the reads and writes of
each line, which must match the request table at the end. Parity of every message
from the home is checked, and a data-out line must come as two beats in consecutive
cycles with two credits held at its start.

We ran two planted faults by hand, on copies. Reading one bit of ``RDATA`` in place of
its neighbour in the synthesized netlist fails six data checks of ``traffic``, and
driving ``rst_n`` to x instead of 1 fails ``reset`` on unknown ``BREADY`` and
``RREADY``.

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
       random lookups against the model, single and double bit flips, a patrol scrub
       one to four cycles behind lookups that change its set
       (``dir_scrub_behind_lookup``), reset
   * - ``test-ingress``
     - random traffic, saturation, the reserve rule and DR-07, the limit on unused
       read-class grants, parity errors, quarantine, reset
   * - ``test-hazard``
     - directed chains, random same-line traffic with random retire order, reset
   * - ``test-amo-alu``
     - every operation at both widths and in both halves, compare-and-swap hit and
       miss, FP min and max, FP32 and FP64 add against softfloatpy (zeros, subnormals,
       infinities, NaNs, ties, cancellation, overflow and random pairs), forwarding
       from each history depth and just past it, one operation per cycle, poison in
       and forwarded, opcodes 13 to 15, reset with results in flight
   * - ``test-sync``
     - the barrier and queue-lock unit alone, against a reference model of the waiter
       table written from the specification, in lhn36 and the layout build: lock
       handover in park order (``sync_lock``), barrier completion and the next
       generation (``sync_barrier``), a full table and back-to-back parks on two words
       with one free entry (``sync_full``), cancel of one word and of all and a cancel
       in each cycle around a handover (``sync_cancel``), quarantine of a waiter, a
       holder, a new holder with its answer queued and a request on its way
       (``sync_quarantine``), poisoned and malformed words and plain stores
       (``sync_poison``), reset with waiters parked and a request in the first cycle
       after it (``sync_reset``), 3,000 random requests with egress backpressure,
       cancels, quarantines and stores (``sync_random``), and the same with requests
       that may execute in the cycle after their lookup (``sync_random_fast``). Like
       the ALU, the bench hands the unit the outcome word of the last three cycles on
       the same word whether or not it was written, and it checks the word of every
       outcome, so an outcome that writes nothing must carry the old word. A release
       error, on a free lock without waiters and on a lock held by another agent with
       a waiter, is followed 1 to 4 cycles later by a request on the same word, which
       must find the word unchanged (``sync_release_forward``). The
       rate tests execute one request per cycle, each in the cycle after its lookup: a
       barrier of 32 (17 in the layout build) whose waiters must leave one per cycle
       from the cycle after the completing arrival, eight releases in a row each
       handing the lock on, whose answers must be taken in the cycle after each
       release, and a park into the entry that egress freed the cycle before, with a
       park on another word right behind it finding the table full (``sync_rate``). A
       cancel of the word, and a quarantine of the second waiter's agent, take effect
       in each cycle from three before to four after the first of two handovers in a
       row (``sync_window``). The ``sync_model_`` tests run a second bench, described
       below.

The second sync bench (``dv/unit/sync/tb_sync_model.sv``) was written from the Sync
operations section of the specification and the unit's port list alone, without the
unit's RTL, its first bench, its checker or its proof. Its model
(``sync_ref_pkg.sv``) predicts the outcome of every executed request (answer, status,
result and the word written), every wake answer with the waiter it belongs to, the error
log events in order, and the event counts, occupancy and high-water mark. The counts
are compared at quiet points, after every ready answer has left, because the
specification fixes only when a wake is counted. The bench runs in the same builds and
tools as the first one.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
   * - ``sync_model_lock``
     - every lock row, the holder's own acquire, plain stores that free a lock with
       waiters, the highest agent, handovers on two words with egress held off
   * - ``sync_model_barrier``
     - the N = 3 example of the specification and the next generation, an arrival
       after a completion whose answers still wait, N zero, counts at and above N,
       N of one, two barriers interleaved, the largest count
   * - ``sync_model_full``
     - a full table (not queued, with the barrier count still written), a handover
       followed by not queued, a take that frees its entry for the next cycle's
       request and not for the same cycle's, back-to-back parks on two words and on
       one word with one free entry, and on two words with two
   * - ``sync_model_cancel``
     - cancel of one word, of every word and of nothing, a handed-over waiter and a
       woken barrier waiter left alone, a park after the cancel, and a cancel in each
       cycle from three before to three after a handover
   * - ``sync_model_quarantine``
     - a waiter skipped by the handovers, a holder with two waiters then acquires and
       a release by another agent, a new holder with its answer queued, every request
       type from a quarantined agent, a barrier waiter, a request quarantined on its
       way followed by the holder's release
   * - ``sync_model_poison``
     - a release with three waiters and a final barrier arrival on poisoned words,
       reserved bits, holders past the last agent and the highest valid holder set by
       plain stores, a barrier word read by a lock request
   * - ``sync_model_reset``
     - reset with waiters parked and a done answer queued, a request looked up in the
       first cycle after reset, barrier counts kept in memory across reset
   * - ``sync_model_mixed``
     - lock and barrier requests on one word: a handover to a lock waiter ahead of a
       barrier waiter, a barrier completion that wakes a lock waiter, a release that
       hands the lock to a barrier waiter
   * - ``sync_model_random1``, ``sync_model_random2``
     - 4,000 random requests on two lock and two barrier words (seeds 1 and 2), with
       plain stores (free, held, poisoned, reserved bits), cancels, quarantines and
       releases, a lookup-to-execute gap of up to 30 cycles, and egress ready 60% of
       the cycles with bursts of up to 40 cycles low
   * - ``sync_model_random_full``
     - 3,000 random requests (seed 3), most of them on a barrier of table size plus 8
       participants, with egress ready 25% of the cycles, so the table stays full

Where the specification leaves a choice open, the bench accepts every outcome it
allows and checks nothing beyond it:

* A cancel or quarantine within two cycles of an execution on the same word. The
  random streams keep every execution at least three cycles away from a cancel's
  handshake and a change of the quarantine mask. The cancel test forks the model in
  two, one with the cancel ahead of the handover and one after it, keeps the one the
  unit agrees with, and fails when the cancel was three cycles away and the unit took
  the other order. The handshake cycle is taken as the cancel's cycle.
* When a waiter's answer is first offered. The specification counts the execution's
  own cycle as the one that makes it ready, and the first bench checks that exactly.
  This bench still lets a waiter woken by an execution first be offered one or two
  cycles later, and a cancel or quarantine answer one to three cycles after the
  handshake or the mask change. The order check applies to the answers made ready
  before both readings allow.
* How soon an idle wake queue offers a ready answer. The bench fails when an answer
  stays ready for 16 cycles with nothing offered.
* A quarantined agent that waits on a lock it holds itself would get both a quarantine
  removal and a holder's poison. The random streams do not quarantine such an agent.
* A row that leaves the word unchanged passes with no write or with a write of the old
  word. The rows that write nothing (quarantined requester, poisoned or malformed
  word) must not write.
* The wake answer's ``credit_class`` and ``grant`` are taken as 0 (read class, no
  grant), and its ``home_id`` as 0.

The bench was tried on planted faults in copies of the unit, in lhn36 on the
simulator. Of 82 one-token mutants of the unit's RTL (a comparison, a logic operator or
a one-bit constant swapped), 79 failed at least one ``sync_model_`` test and 3 passed
all of them. The first bench's ``sync_random`` fails one of those three, and the other
two were not looked into. Five faults placed at the unit's ports also failed: a wake
answer stack that sends the newest answer first, a poison input held low, participant
counts one too high, the every-word flag of a cancel held low, and a flipped bit in the
result of every OK wake answer.

Formal proofs
-------------

Exclusive ownership in the directory, one active tracker per line, a retirement
bound for every tracker and the sync unit's waiter table are checked with SymbiYosys
by ``make formal``. The proof
build, the assumptions and the run times are in `Formal proofs <formal.rst>`_.

