Design review
=============

The architecture was reviewed before design work by reviewers who saw only the
requirements and the plan. They worked concrete cases through it and reported faults
they could show. A second review of the plan added the cases marked R. The line
blocks, which took the CompAck wait out of the trackers after the first release was
built, were reviewed the same way against the requirements and the specification, and
their cases are marked LB. The barrier and queue-lock unit, later work after the
first release, was reviewed in the same way, and its cases are marked SY. A review of
the snoop unit after the release reported the case marked SN. Line reductions, the
second piece of later work, were reviewed against the requirements and the plan with
their new section, and their cases are marked RD. Faults that the
top-level tests found later in the built design are listed the same way and marked V.
Each fault below was fixed in the plan, the specification or the design, or its row
says why it was not. The last column names the test or run that covers it, or says plainly that
there is none. Every test named there passes in
``make test`` on this tree unless its row says otherwise. The protocol models are the
ones of ``make model``, whose runs all pass within their limit on the final
specification (see the protocol models document).

.. list-table::
   :header-rows: 1
   :widths: 6 36 8 30 20

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - DR-01
     - A posted atomic completed at acceptance, before the invalidation acks of a
       flag line, so a consumer could read its stale copy after seeing the next flag.
       A posted atomic on a poisoned word also reported OK.
     - high
     - A posted atomic completes after its last ack and its execution, with status.
     - ``dr01_posted_after_acks`` and ``atomic_descriptor_handoff``
   * - DR-02
     - A ReadShared woken behind an installing atomic was only checked against the
       atomic line cache on arrival, so it read stale memory and got E while the
       cache held the line.
     - high
     - The cache check is made on arrival and on every wake-up.
     - ``dr02_read_behind_install``
   * - DR-03
     - A lookup one cycle behind a same-set miss that evicted its line missed both
       the victim buffer check and the bypassed row, and allocated the line again
       while the recall was in flight.
     - high
     - The bypassed row carries the victim's tag and state.
     - directory pipeline model; ``dr03_evict_with_request_behind`` and
       ``test_model_victim_bypass_chain``
   * - DR-04
     - A forward that crossed the owner's Evict was answered with no copy and
       nothing read memory, so the line hung.
     - high
     - A no-copy answer to a forward makes the home read memory and send the data.
     - message model; ``dr04_evict_crosses_forward``
   * - DR-05
     - Two writes to one line on different AXI IDs could land out of order.
     - medium
     - A write to a line with a write in flight reuses its AXI ID, and a read
       goes to AR only once no write to its line is held or in flight.
     - ``dr05_write_after_write``, ``dr05_read_after_write`` and
       ``dr05_read_behind_two_writes``
   * - DR-06
     - A replay for a full victim buffer waited for its own set, which never
       freed.
     - high
     - The replay records its cause, and a full-buffer replay wakes on any victim
       entry freeing, the entry held for the oldest such replay.
     - directory pipeline model; ``dr06_victim_buffer_full`` and
       ``test_model_reservation_released``
   * - DR-07
     - Credit grants handed every freed writeback tracker to owed reads until
       writebacks were retried.
     - medium
     - Held trackers count as taken, and a freed tracker goes to owed writebacks
       first.
     - ``ingress_dr07`` in the ingress testbench, ``dr07_reserve`` at the top level,
       and the ingress checker's reserve assertion
   * - DR-08
     - A quarantined owner's dirty line was later returned from memory as good, and
       a writeback whose data never came hung its tracker.
     - high
     - A line owned by a quarantined agent is a lost line, returned and written with
       poison. A tracker waiting for a quarantined agent's data writes poison and
       retires.
     - ``dr08_quarantine_lost_line``, ``ras_quarantine_waiters``, the
       ``ras_lost_line_*`` tests, among them five WriteNoSnp cases,
       ``ras_write_nosnp_recall_lost_partial`` and ``_full``, and
       ``ras_forward_lost_by_other_job`` and ``ras_recall_lost_by_other_job``
   * - DR-09
     - A forward resent as a recall let the owner's late forward and the home both
       send the line.
     - high
     - Attempt numbers on snoops and answers, a forward resent as a forward, and a
       late no-copy answer held until earlier attempts settle.
     - message model; ``dr09_resent_forward_no_double_data``
   * - DR-10
     - The write slot halved same-set bursts and capped random issue near 0.67 per
       cycle.
     - high
     - Four banks, a same-set read skip with the bypassed row, and a D0 arbiter that
       offers only free banks.
     - ``dir_same_set_burst`` (1.000 lookups per cycle) and ``dr10_same_set_burst``.
       ``random_throughput`` meets its target of 0.45 line requests per cycle with
       0.472 (see the README)
   * - DR-11
     - The compare stage held the bypass mux, tag compares, state update and the
       entry encode in series.
     - high
     - The encode moves to D4 and the bypass select comes from flops.
     - ``make synth`` at 360 MHz on the slow corner. The D3 and D4 paths of the
       directory meet on the final tree, where the one-ahead bypass row is loaded
       straight into the D3 registers and every bank has its own encoders. The whole
       design meets the clock before layout on the final tree (+65.1 ps). The snoop
       unit's expiry pick, which missed by 28.8 ps on a tree that differed in one
       line, is registered (see the README's known issues)
   * - DR-12
     - Hot-line atomics serialized on the wait chain.
     - high
     - Queued operations count as retired from the chain.
     - ``dr12_hot_line_chain``, ``atomic_hot_int`` and ``atomic_hot_fp64``
   * - DR-13
     - The atomic's result came 8 cycles after its last beat against a budget of 5.
     - high
     - The operand register loads from the beat registers, and the first snoop goes
       from D4 to the snoop unit.
     - ``dr13_home_time`` and ``atomic_home_time``
   * - DR-14
     - A partial recall beat after memory data needed a read-modify-write with no
       read port free.
     - medium
     - Merge reads take priority in their bank and data-in has a skid buffer.
     - ``dr14_partial_recall_merge``
   * - R-1
     - An owner's writeback waited behind a ReadUnique. The owner answered the
       forward with no copy, the home served memory data, and the stale writeback
       then discarded the only dirty copy.
     - high
     - An agent answers every snoop with its dirty data until its writeback
       completes. No-copy is allowed only without dirty data.
     - message model (the unfixed rule fails); ``review_writeback_crosses_forward``
   * - R-2
     - The requester's CompAck arrived before the owner's dirty copy and settled the
       forward, so the copy was dropped as a duplicate and memory kept old data.
     - high
     - Only the owner's answer settles a forward. The tracker waits for both.
     - message model (the unfixed rule fails); ``review_compack_before_dirty_copy``
   * - R-3
     - In lhn128 a coarse group bit made a requester whose copy had been invalidated
       look like a sharer, so its CleanUnique got ownership without data.
     - high
     - CleanUnique on a coarse entry is served as ReadUnique, and an Evict leaves the
       group bit set.
     - ``dir_table`` in the directory testbench checks coarse CleanUnique and Evict
       at unit level, and ``r3_clean_unique_coarse`` and ``coarse_evict`` in the
       lhn128 top-level suite
   * - R-4
     - In a broadcast set the requester's own dirty line was left out of the
       broadcast, so its writeback was treated as stale and an atomic ran on stale
       memory.
     - high
     - Writebacks, atomics and non-coherent requests include the requester in the
       broadcast and merge its dirty data.
     - ``r4_broadcast_includes_requester`` for writebacks and non-coherent requests,
       ``r4_broadcast_atomic_own_dirty`` for atomics
   * - R-5
     - After a resend, a late answer to a retired tracker's snoop was counted by the
       next user of the same home ID.
     - high
     - A home ID that resent a snoop is not reused until every attempt is answered
       or the last timeout expires. An expiry that finds nobody silent but an attempt
       unanswered waits for that answer as for a held one.
     - ``review_late_answer_after_resend``, and ``review_slow_ack_not_reused`` in the
       lhn36 and lhn128 suites for an InvAck slower than two timeouts
   * - R-6
     - A failed atomic on a poisoned line dropped the recalled dirty data, so a later
       read returned old memory data as good.
     - high
     - A line with a poisoned beat is never installed, and its merged bytes are
       written to memory with their poison before the tracker retires.
     - ``r6_poisoned_line_not_installed``
   * - LB-1
     - An unsupported atomic queued behind a line block was answered as soon as the
       tracker ahead of it retired, so the ReadUnique behind the atomic could forward
       to the first requester before that requester's CompAck.
     - high
     - A request that neither looks up nor touches the line also waits for the line
       block. The hazard chain already linked it behind the block, and the
       specification now says so.
     - ``line_block_holds_line``
   * - LB-2
     - A tracker that retires while its line still waits for data-out credits frees
       its line buffer, so another request's data could be sent in its place.
     - high
     - None needed in the design, because the line is read into the data-out queue
       before the tracker counts it as handed over. The specification now states it.
     - ``random_throughput``, ``random_throughput_uniform`` and ``fabric_backpressure``
       run line blocks with data-out credits withheld and checked by the home model
   * - LB-3
     - A requester quarantined while its line block waits never sends its CompAck, so
       the line stays blocked until the watchdog, or for good with the watchdog off.
     - medium
     - A quarantine releases every CompAck wait of the agent, line blocks and
       trackers alike, as the specification's Quarantine section now gives it.
     - ``lb3_quarantine_releases_block`` and ``lb3_quarantine_releases_tracker`` with
       the watchdog off, and their ``_watchdog`` forms with a 1,000-cycle period.
   * - LB-4
     - After a watchdog recovery and a release of the requester, a stale CompAck can
       free the same line block when it has been taken again for the same agent.
     - low
     - None. Tracker home IDs have the same exposure, and the agent protocol forbids
       the stale CompAck. Listed in the README's known issues.
     - none
   * - LB-5
     - The watchdog's bound of 2 x ``WATCHDOG`` + 16 cycles cannot hold when more
       waits are overdue at one boundary than it recovers in 16 cycles.
     - low
     - The specification gives the bound for up to 16 overdue waits and one more cycle
       for each further one.
     - none: no test has more than 16 waits overdue at one boundary
   * - LB-6
     - ``WATCHDOG_COUNT`` did not say whether a line block's recovery counts.
     - low
     - It counts one per recovery of a tracker or a line block.
     - ``lb6_watchdog_recovers_block`` and ``lb6_watchdog_recovers_tracker``, against
       the home model's prediction of the recovery.
   * - SN-1
     - The snoop job queue held owner IDs, one entry per owner plus the head register,
       and a popped entry sent from the owner's current state. When a quarantine
       settled a job whose resend was queued and the home ID took a new job at once,
       the stale entry sent the new job's snoops and the new job's own entry sent them
       again, so agents saw a second snoop and their second answers were counted as
       duplicates. Two such owners at once used up the spare entry, and the next push
       was dropped, so that job never sent and its tracker waited for the watchdog.
     - high
     - One live send per owner, and a settle voids it: the queue is replaced by one
       send flag per home ID. The specification now says that a settled job sends
       nothing more, except a snoop that already waits for snoop credit.
     - ``snoop_queue_settled_resend``, ``snoop_queue_settled_many``,
       ``snoop_queue_forward_quarantined`` and ``snoop_queue_resend_at_output``, where
       the resend already waits for credit. The snoop checkers assert one live send
       per home ID and no send from a dropped one in every top-level test
   * - SY-1
     - A LockAcquire that heads a line not in the atomic line cache recalls a dirty
       owner of another word of the line and parks. Its tracker retired when it
       executed, the line buffer freed unwritten, and the next request read stale
       memory, so the owner's bytes were lost.
     - high
     - A parked request's tracker retires where an answered one would, so a head
       request waits for the install or the line's memory write (specification,
       Sync operations, Waiter table).
     - ``sy1_parked_head_dirty_line`` at the top level: a parked head LockAcquire on
       a line with dirty bytes of another word and a full atomic line cache, then a
       read of those bytes
   * - SY-2
     - With one free entry, a LockAcquire on X parked in it and a LockAcquire on Y
       that had looked up a cycle earlier parked in the same entry and overwrote it.
       A cancel could also answer the head waiter while a LockRelease that had found
       it as head handed it the lock.
     - high
     - Every table write (park, wake, free, cancel, quarantine removal) is made in
       the execute stage. A lookup slot keeps its compare and every park rewrites
       its entry's bit in every slot, so the compare stays exact until the request
       executes. Each word's head flag, and the free entry, account for every table
       write up to the cycle before, and the cancel and quarantine removals are
       found a cycle before they are made, so the execute stage never meets a
       removal that its head does not know of.
     - ``sync_full`` (back-to-back parks on two words with one free entry),
       ``sync_cancel`` (a cancel taking effect in each cycle from three before to
       three after a handover), ``sync_rate`` (a park into the entry freed the cycle
       before, with a park on another word behind it), ``sync_window`` and
       ``sync_model_lookup_barrier`` (two barrier arrivals with N = 2, both looked
       up before the first parks) in the unit testbench, the proof ``sync_table``
       (``lookup_matches_table``,
       ``head_is_first_of_word``, ``not_queued_only_when_full``) and
       ``lhn_sync_chk``, and at the top level ``sy2_back_to_back_parks`` and
       ``sy2_cancel_around_handover``
   * - SY-3
     - A LockRelease with three waiters found its word poisoned, answered with an
       error and woke nothing, and no later request could wake the waiters.
     - high
     - A sync request that finds its word poisoned or malformed answers every waiter
       of the word with status poisoned.
     - ``sync_poison`` in the unit testbench: a release and a final barrier arrival
       on a poisoned word, and a release and a final barrier arrival on words with
       reserved bits set by a plain store. At the top level ``sy3_poisoned_word``
       (memory written back poisoned) and ``sy3_malformed_word``. A lost line or a
       line cache RAM error under a sync word is not tested at the top level
   * - SY-4
     - A holder H of lock L with two waiters was quarantined over another line, and
       nobody could release L because every contender was parked. The same held when
       H had just handed L to a waiter whose answer was still queued and that waiter
       was quarantined, and when a quarantined requester's request was still chained
       behind a slow head.
     - high
     - The quarantine mask is checked where the request executes. The table records
       each lock waiter's holder, a holder's quarantine answers that lock's waiters
       with status poisoned, later acquirers get status poisoned and any agent can
       release the lock.
     - ``sync_quarantine`` in the unit testbench: the holder and the new holder with
       its answer queued, each followed by a release from another agent, and a
       request whose agent is quarantined while it is on its way, followed by the
       holder's release. ``sync_model_holder_quarantine`` (a waiter behind a
       quarantined holder is answered poisoned) and
       ``sync_model_quarantine_same_cycle`` (a LockAcquire on the holder's lock and
       the agent's own BarrierArrive, each executing in every cycle from three
       before to three after the quarantine) in the unit testbench.
       ``no_done_to_quarantined`` in the proof and the checker. At the top level
       ``sy4_holder_quarantined``, ``sy4_new_holder_quarantined`` (after the new
       holder's answer has left, not while it is queued) and
       ``sy4_chained_requester``. A LockRelease by another agent that executes in
       the cycle after the holder's quarantine reaches the unit frees the lock and
       hands it to the head waiter, and the quarantine poisons only the waiters left.
       The specification allows this mixed order within the quarantine window, and
       no test drives it
   * - SY-5
     - The lhn128 lookup compared 128 entries of 45-bit addresses and reduced them to
       a head waiter, flags and a free entry in one cycle at 360 MHz, beside an ALU path
       that already misses at full size.
     - medium
     - The compare is registered in the line cache's staging cycle and kept in a
       lookup slot. A head request can execute in the cycle after its candidate
       load, so there is no cycle for the reduce between the two, and the head is
       kept as a flag per word instead. Every entry's first and second place among
       its word's waiters that stay after the next removals is registered with the
       few outcome bits of the execute stage, and the flags are resolved from them
       early in the next cycle. The execute stage only selects its word's head, head
       agent and waiter flags, which each lookup slot reduces from flops, by
       tracker. The free entry comes from the lowest and highest free entry,
       registered and corrected for the previous cycle's park and pop. The wake
       queue registers its oldest ready answer and the executing word's head as
       one-hot candidates, and the late outcome only picks between them, so a
       handed-over lock's answer is offered in the cycle after the release.
     - ``make synth-sync`` on the unit alone with every port at 30% of the cycle,
       slow corner: lhn36 (64 entries) +273.1 ps before layout and +28.5 ps by the
       layout estimate, lhn128 (128 entries) +81.7 ps and +31.1 ps. ``sync_rate``
       and ``sync_window`` in the unit testbench. The lhn128 build with the unit
       connected has not been synthesized
   * - V-1
     - The owner of a line held it dirty and never answered a head atomic's recall,
       so it was quarantined. The atomic then executed on stale memory data with
       status OK and installed the line, an atomic behind it ran on the cached line,
       and no poisoned write was made, so the owner's lost bytes were dropped as good
       data.
     - high
     - The atomic flow takes the lost flag of its recall as the read and write flows
       do. The atomic executes nothing, is answered with status poisoned, and its line
       goes to the scratch row, which writes it whole and poisoned. The tracker
       checker asserts that such an atomic asks for a poisoned install.
     - ``ras_atomic_recall_quarantined_int``, ``_fp64`` and ``_cas``
   * - RD-1
     - Head reduction R merges line X in its buffer, the install evicts V through the
       same buffer, X is then in the line cache so R sends its DBID, AXI W is held, and
       R's operand beats overwrite V before its memory write has left. The buffer's
       masks and poison still hold X's merge.
     - high
     - The DBID leaves only once the install is done and the memory port has taken
       the victim's write, and the buffer's masks and poison are cleared with the DBID.
     - ``reduce_rd1_victim_w_held`` and the message model's reduction runs
   * - RD-2
     - Scalar atomic A1 is queued on X, reduction R2 behind it has its DBID and pins
       X, A1 finds an uncorrectable word, X is written out poisoned and dropped, and
       R2's data then queues for a line that is gone (hang) or runs on the slot's next
       line.
     - high
     - A pinned line stays in its slot marked poisoned until its last pin ends, every
       operation on it completes as on a poisoned word and writes nothing, and only
       then is it written out and dropped.
     - ``reduce_rd2_pinned_double_flip``, the model's poisoned-line run, and the line
       cache checker's ``held_line_flushed_when_unpinned`` and ``row_counts_drain``
   * - RD-3
     - Word 0 holds 5, a scalar add of 1 is followed by a reduction adding 1 to every
       element, and the reduction reads the line before the scalar result is written,
       so it writes 6 instead of 7. The reverse order loses the reduction under a
       scalar op or a LockRelease.
     - high
     - An operation that reads a word that the other kind is still computing takes it
       forwarded or waits until it is written.
     - ``reduce_rd3_scalar_then_reduce_int``, ``_fp64`` and ``_fp32``,
       ``reduce_rd3_reduce_then_scalar_int``, ``_fp64`` and ``_fp32``, and
       ``reduce_rd3_sync_after_reduce``
   * - RD-4
     - An install picks X as its victim in cycle t, and in t+1 a reduction on X hits
       the still-valid tag with nothing ahead, gets its DBID, and pins a line that is
       leaving.
     - high
     - The pin is set in the cycle the DBID is decided, the victim choice sees pins
       of the same cycle, and a line chosen as a victim, flushing or dropped counts as
       not in the cache.
     - ``reduce_rd4_after_victim_choice``, the model's variant that counts a victim as
       present, and the line cache checker's ``pinned_slot_not_evicted`` and
       ``pinned_slot_not_dropped``
   * - RD-5
     - After a plain load flushes the result line, 32 reductions chain on it, and each
       gets its DBID only when the one ahead joins the operation queue, so the line runs
       at one reduction per DBID round trip for 31 round trips.
     - medium
     - The DBID rule is applied at acceptance, at every wake-up and at install, so the
       reductions chained behind an install get their DBIDs one per cycle in chain
       order.
     - ``reduce_rd5_after_flush``, which prints the figure for the first 32 reductions
       after a flush and fails when two DBIDs of the chain leave more than four cycles
       apart

The 28-cycle home time of a reduction was recomputed at about 27 cycles with a free
line-cache slot: 9 to the recall, about 7 from the last recall beat to the DBID, and
about 11 from the first operand beat to the Comp. The target states the free slot.
