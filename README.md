# latacunga-hn

latacunga-hn is the home node of one of 16 address-interleaved slices of a 32-core
server die. It orders every coherent request for its lines, keeps a 32,768-entry
inclusive snoop-filter directory (2,048 sets of 16 ways, SECDED), runs 64 trackers for
36 requester agents (128 in the lhn128 build), executes far atomics at home in an
atomic line cache, and reaches memory over AXI4. The interface is specified in
[doc/interface.rst](doc/interface.rst).

```
             request      snoop resp    data in                 APB4
                |             |            |                      |
           +----v----+        |            |                 +----v----+
           | ingress |        |            |                 |   RAS   |--> irq
           | credits |        |            |                 |  logs   |
           +----+----+        |            |                 +---------+
                |             |            |
           +----v----+   +----v-----+      |      +---------+   +---------+
           | hazard  |   |  snoop   |<-----+      | atomic  |<->|   ALU   |
           | chains  |<->| fan-out, |      |      |  line   |   +---------+
           +----+----+   | timeouts |      |      |  cache  |
                |        +-^----+---+      |      +----^----+
           +----v----------+-+  |     +----v-----+     |    +-----------+
           |  tracker table  |--+---->|   line   |<----+--->| AXI4 port |<--> memory
           |  64 entries     |  |     | buffers  |          +-----^-----+
           +--+----------^---+  |     +----+-----+                |
              |          |      |          |                      |
           +--v----------+--+   |   +------+-----+                |
           |   directory    |---+-->|   victim   |----------------+
           |  D0..D4, SECDED|       |   engine   |
           +----------------+       +------------+
                                           |
           +-------------------------------v----------------------+
           |  egress: response, snoop, data out (credits)         |
           +------------------------------------------------------+
```

## Release 1.0

This release holds every unit of the requirements, built whole and run together at the
top level of lhn36, lhn128 and the layout build. The targets it misses and the issues
it still has are listed below with their reasons, and each figure names the make target
that measured it.

## Features

- Ingress with parity checks, retry only when no tracker can take the request, and
  round-robin credit grants with the writeback reserve. Read-class grants wait while one
  grant per eight trackers is still unused, so trackers held for grants cannot starve
  new requests.
- Per-line wait chains with steering of atomics to the atomic line cache, for any power
  of two of trackers from 4.
- The 64-entry tracker table with every flow of the request table, atomics included, and
  16 line blocks that wait for CompAcks in place of retiring trackers and keep their line
  blocked until then. A quarantine releases every CompAck wait of the agent and counts
  it in `QUARANTINE_RELEASE_COUNT`.
- The four-bank directory pipeline with bypass, SECDED and pLRU, victim choice, the
  eight-entry victim buffer and engine, and the broadcast-set table with its clear path.
- The snoop fan-out and collector with programmable timeouts, up to three resends and
  quarantine. Every home ID has one send flag, picked round robin into a registered
  head, so a waiting send can never be lost or made twice, and a job that settles
  sends nothing more. A job keeps its home ID until every attempt is answered or the
  timeout of attempt 3 expires, and an answer that the home could not take whole (a
  snoop-data beat dropped for header parity, or an attempt unanswered behind a held
  no-data answer) leaves the line poisoned toward the requester and memory.
- Line buffers with byte-rank merge and SECDED per 64 bits, a memory-beat skid register
  per bank so that AXI R beats never wait for data-in, the AXI4 port with per-line
  ordering, and credit-based egress.
- The atomic ALU (integer, FP min and max in one stage, FP32 and FP64 add in three)
  and the 16-line atomic line cache. A head atomic reads memory as soon as it heads its
  line and executes from an operand taken from the recall and memory beats as they
  arrive, and its line is installed afterwards.
- The RAS unit: APB4 registers, 28 saturating counters per cause, first-error logs,
  interrupt, tracker watchdog and patrol scrubber. The register header is
  [sw/lhn_regs.h](sw/lhn_regs.h).
- The barrier and queue-lock unit (`rtl/sync`), the first piece of later work: a waiter
  table with one FIFO per sync word, lock handover in park order, barrier generations,
  cancel and quarantine. Sync requests (opcode 9) take the line order and the line
  cache path of an atomic, the unit decides their outcome beside the ALU, and its wake
  queue is a fourth source of the response channel. The RAS unit holds its cancel
  command, occupancy, counters and error log. It is specified in the "Sync operations"
  section of the interface specification and runs at the top level of the three
  builds, with its own unit benches, a proof and two Murphi model runs.
- Line reductions at home, the second piece of later work. A ReduceLine request
  (opcode 10) adds, ands, ors, xors, or takes the signed, unsigned or FP minimum or
  maximum, or the FP sum, of a whole 64-byte operand line into a line at home, in 8
  64-bit or 16 32-bit elements selected by the operand's byte mask. It takes the line
  order, recall and line cache path of an atomic. The hazard unit decides a
  reduction's DBID once everything ahead of it on its cached line is an atomic, a sync
  request or a reduction with its DBID, one per cycle down the chain, and the reduction
  pins its slot until it executes. A reduction whose line is not cached first brings
  the line in without executing. Its operand lands in the tracker's own line buffer, and
  the line cache's reduction engine runs it through four 64-bit lanes (`lhn_amo_lanes`,
  built on the scalar ALU's lane modules) and writes the line back whole. The RAS unit
  holds `REDUCE_ERR_LOG`, its address registers and counters 35 and 36. It is specified
  in the "Line reductions" section of the interface specification, model-checked by the
  `reduce_lines` run of `make model`, and runs at the top level of the three builds.

## Building and testing

| command | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on lhn36, lhn128 and the layout build, one job per build and tool, and on the sync unit and the reduction lanes alone |
| `make elab` | elaboration check for latches, loops, undriven and multiply driven nets, on the three builds and on the sync unit and the reduction lanes alone |
| `make test` | unit tests (the sync unit's two benches among them), the lhn36 and lhn128 top-level suites on their coverage builds, a rerun of a short lhn36 selection from two more random start states on the same build, the layout build's suite, the FP check and the coverage check per unit, as one parallel run over `nproc` in which each testbench model is built once (`dv/run_tests.sh -j N` sets the job count); ends with `N passed, N failed` |
| `make coverage` | line and branch coverage of the RTL over the unit benches and the lhn36 and lhn128 suites, with a table per unit ([dv/coverage](dv/coverage)) |
| `make mutants` | the planted faults of the units listed in `dv/mutants/units.txt`, every unit today |
| `make formal` | SymbiYosys proofs on reduced builds ([doc/formal.rst](doc/formal.rst)) |
| `make model` | Murphi models of the message protocol, the directory pipeline and the barrier and queue-lock unit, each run checked once with its covers and once without them for liveness ([doc/protocol_models.rst](doc/protocol_models.rst)) |
| `make synth` | synthesis of lhn36 at full size at 360 MHz, slow corner |
| `make synth-sync` | synthesis of the sync unit alone at the lhn36 and lhn128 sizes, at 360 MHz, slow corner |
| `make synth-lanes`, `make synth-hazard` | synthesis of the reduction lanes or of the hazard unit alone, at the lhn36 size, at 360 MHz, slow corner, with every port given 30% of the cycle |
| `make pnr` | the layout build through synthesis and the OpenROAD flow on ASAP7 ([doc/layout.rst](doc/layout.rst)) |
| `make eqcheck` | equivalence of the layout build's synthesized netlist with its RTL, as two proofs: the block with the reset synchronizer's module as a box, and that module alone; `make eqcheck-routed` does the same for the routed netlist |
| `make netlist-sim` | the layout build's synthesized netlist in the four-state simulator with the platform's cell models and our RAM macro models: reset from x with every control output checked, then one top-level test checked against the specification ([dv/netlist](dv/netlist)); `make netlist-sim-routed` runs the routed netlist, and `make netlist-sim-rtl` the RTL, the same way |

The test command used by CI is `make test`. `.ci/run` installs what the checks use and
runs lint, elaboration, the mutants, the formal proofs and the tests on a clean clone.
`make model`, `make synth`, `make pnr`, `make eqcheck` and `make netlist-sim` run
outside CI, because they need the synthesis and layout tools and take from a minute
to an hour. The tools behind each step and their versions are
listed in [tools/README.rst](tools/README.rst).

## Measured results

Each figure was measured by the make target named beside it, on lhn36 unless the row
says otherwise, on the final tree.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| random traffic, 32 requesters, 40-cycle memory, each agent's lines in the same 64 sets (conflict stress) | at least 0.45 line requests per cycle | 0.472 line requests per cycle | `make test` (`random_throughput`) |
| random traffic, 32 requesters, 40-cycle memory, lines uniform over all 2,048 sets | at least 0.45 line requests per cycle, and our own limit of at most 5 Retry responses per 100 completed requests | 0.486 line requests per cycle with data from the home, and 2.61 Retry responses per 100 completed requests in the measurement window, with 0.974 completed requests per cycle (Evict 0.374) | `make test` (`random_throughput_uniform`) |
| single-bit RAM flips, one per 1,000 reads | no mismatch, under 5% throughput loss | no mismatch, 0.480 with flips against 0.473 without | `make test` (`random_flips`) |
| same-set burst of directory hits | one lookup per cycle | 1.000 lookups per cycle | `make test` (`dir_same_set_burst` in `test-dir`) |
| 32 requesters on one fetch-add line, integer | an atomic every two cycles | 1.000 atomics per cycle | `make test` (`atomic_hot_int`) |
| 32 requesters on one fetch-add line, FP64 add | an FP64 add every four cycles | 0.463 atomics per cycle | `make test` (`atomic_hot_fp64`) |
| 32 atomics on one cached line | first to last completion within 62 cycles | 31 cycles | `make test` (`dr12_hot_line_chain`) |
| atomic on a line owned dirty elsewhere | at most 14 cycles of home time | 14 cycles for FP32 and FP64 add, 12 for integer add, signed min, compare-and-swap and FP64 max, at most 14 over 104 atomics | `make test` (`atomic_home_time`, `dr13_home_time`) |
| lock handover, line in the line cache, response credits available | at most 8 cycles from the LockRelease at the request port to the next holder's AtomicResult | 7 cycles on each of 255 handovers in lhn36, 8 in the layout build | `make test` (`sync_lock_handover_time`, `layout_sync_lock_handover`) |
| barrier of 32 requesters arriving together | at most 40 cycles from the last arrival to the last of the 32 answers | 40 cycles in the first generation and 38 in the seven later ones. The install reads the line buffer with its request and places a clean line in a free slot as its read arrives | `make test` (`sync_barrier_32_time`) |
| 32 requesters on one queue lock, each critical section a coherent read-modify-write of a shared counter line | no lost update, and queued waiters get the lock in park order | no lost update and park order kept, alone and mixed with random traffic that flushes, evicts and owns the lock line elsewhere while waiters are parked | `make test` (`sync_lock_counter_32`, `sync_lock_counter_mixed`) |
| 32 requesters reducing into one cached line, 64-bit integer add | at least one reduction every 3 cycles | one every 2.00 cycles | `make test` (`reduce_hot_int`) |
| the same with FP64 add, and with FP32 add | one reduction every 4 cycles | FP64 one every 3.00 cycles, FP32 one every 4.00 | `make test` (`reduce_hot_fp64`, `reduce_hot_fp32`) |
| FP64 add reduction on a line owned dirty elsewhere, with a free line cache slot | at most 28 cycles of home time | 28 cycles at most over 8 rounds (27 when the owner answers at once): 9 to the recall, 8 from the last memory beat to the DBID at the port, 12 from the last operand beat to the Comp | `make test` (`reduce_home_time`) |
| first 32 reductions on a line just flushed by a plain load | DBIDs one per cycle in chain order (design review RD-5) | 32 reductions in 246 cycles, their DBIDs within 54 cycles and at most 3 cycles apart at the port | `make test` (`reduce_rd5_after_flush`) |
| clock, full lhn36 | 360 MHz at the slow corner | met: +1.3 ps before layout and +20.2 ps by the layout estimate (758,930 cells, 129,530 registers), worst at the ALU's result register from its result valid and at the line cache's install row from its slot lines. A tree that differed from this one in one line of the snoop unit gave -110.6 ps, at the tracker's lookup register from an entry's state (see the known issues) | `make synth` |
| layout build after detailed route (256 sets, 16 trackers, 16 waiters), 360 MHz | no negative setup or hold slack at WC and at BC, every net routed, no router DRC violation | setup +238.8 ps at WC and +981.4 ps at BC, hold +58.4 ps at WC and +10.4 ps at BC, no total negative slack, 0 DRCs, 0 open-net warnings, 474,191 instances (17,565 of them taps) and 38 macros, 43% utilization, 97 mW at WC and 122 mW at BC, after a synthesis of 391,418 cells at +64.6 ps before layout and +44.6 ps by the layout estimate; the flow took 662 s on 4 cores | `make pnr` |
| equivalence of the layout build's netlists with its RTL | proved (exit 0) | routed netlist proved, exit 0 for both jobs: the block with the reset synchronizer's module as a box in 259 s, the module alone in 3 s. The synthesized netlist of this tree was not checked on its own | `make eqcheck-routed` (`make eqcheck` not run on this tree) |
| the layout build's netlists in the four-state simulator | reset from x with every control output known, and one top-level test passing | both parts pass on the routed netlist: reset (149 cycles) and traffic (890 cycles), 3 and 4 s. The synthesized netlist of this tree was not run on its own | `make netlist-sim-routed` |
| the barrier and queue-lock unit on its own | every unit test passes | 78 passed, 0 failed, on the simulator in lhn36 and the layout build and on Verilator in lhn36 | `make test-sync` (in `make test`) |
| the barrier and queue-lock unit alone, lhn36 and lhn128 sizes | 360 MHz at the slow corner | worst setup slack +273.1 ps before layout and +28.5 ps by the layout estimate at lhn36 (79,259 cells, 16,126 registers), +81.7 ps and +31.1 ps at lhn128 (282,843 cells, 48,451 registers), with every port given 30% of the cycle | `make synth-sync` |
| line and branch coverage | 90% of lines and of branches, for the design and every unit | design 99.6% of lines (2,166 of 2,175) and 99.5% of branches (1,805 of 1,814), with the sync unit at 100% of its 259 lines and 82 branches; lowest unit amo with 96.6% of lines and ras with 97.0% of branches; 39 line and 2 branch points excluded with reasons, in the `.ci/run` of the final tree | `make coverage` (its table is `make coverage-check`, in `make test`) |
| formal proofs on reduced builds | every proof passes | exclusive ownership (k-induction, depth 2), one head per line (k-induction, depth 1, at 4 trackers), bounded retirement (PDR), the waiter table's answers, park order and head flags (k-induction, depth 3, at 4 entries), and the reduction grant order of the hazard unit (k-induction, at 4 trackers) proved, in 5, 62, 149, 5 and 17 s on the tracker branch of this work, and again in CI | `make formal` |
| protocol models | every run ends with no error within 60 minutes | 19 runs. The 14 runs of the message model, which now drops snoop answers and data beats for parity and sends stray answers, each pass both the cover pass and the liveness pass (0.2 to 1.5 million states, the longest `msg_lines_clean` in 101 s and 255 s, on 2 checker threads at a load average of 6 to 10; `msg_resend_acked` again on the final model file in 23 s and 121 s). The pipeline, sync and reduction runs were not run again, because their model files have not changed since they passed in an earlier whole `make model`. The whole `make model` was not run on this tree. The message variants fail as recorded, `unbounded_forward_line` among them (second response in flight, 13,058 states) | `make model`, `make model-variants` |
| mutants of every unit | every mutant killed or proved equivalent, at most two waived | 120 rows: 112 killed, 6 proved equivalent (rows 54, 59, 65, 101, 107 and 117), rows 35 and 36 survive and are waived; 118 passed, 0 failed, in the eight-core `.ci/run` of the final tree (shared model of 86 top-level rows in 240 s, rows 443 s on 8 jobs, beside the other steps). No rows were drawn for the lines that the snoop repairs changed. The top-level rows that are not proved equivalent run on one shared model, each fault behind a run-time choice ([dv/mutants/README.rst](dv/mutants/README.rst)) | `make mutants` |
| the three top-level suites in the simulator | run on the final tree, with pass and fail counts | not run on this tree. On Verilator the final RTL and testbench give lhn36 247 passed, 0 failed, and lhn128 37 passed, 0 failed (`make test-top`, `make test-top-lhn128`); the layout build's suite runs in `make test`. The tree before the snoop repairs gave 233, 23 and 27 passed, 0 failed, in the simulator | `make test-top`, `make test-top-lhn128`, `make test-top-layout`; in the simulator `make test-top-sim` and its lhn128 and layout forms |
| CI time | under 35 minutes on this machine, and under 120 on two cores | eight cores, clean clone of the final tree before its last README rows (env -i, empty HOME): about 1,590 s (26.5 min), with no failed step. Lint, elaboration and the five proofs passed, `make test` 656 passed and 0 failed (coverage per unit passed), the mutants 118 passed and 0 failed. Two cores were not measured on this tree; the tree before reductions took 4,938 s | `bash .ci/run` on a clean clone |

The ten worst endpoints of `make synth` on the final tree are below. Depth counts the
cells of the path, its launching register included, and no path of the snoop unit is
among the 200 worst endpoints.

| slack (ps) | depth | start | end |
| --- | --- | --- | --- |
| +1.3 | 29 | `u_amo_alu.alu_alc_result_valid` | `u_amo_alu.result_q[105]` |
| +2.1 | 47 | `u_alc.u_slots.slot_line_q[10][29]` | `u_alc.u_install.install_row_q[0]` |
| +4.7 | 45 | `u_alc.u_slots.slot_line_q[7][30]` | `u_alc.u_slots.flush_pending_q[12]` |
| +4.7 | 45 | `u_alc.u_slots.slot_line_q[7][30]` | `u_alc.u_slots.slot_flushing_q[12]` |
| +8.9 | 29 | `u_amo_alu.alu_alc_result_valid` | `u_amo_alu.result_q[115]` |
| +9.9 | 29 | `u_amo_alu.alu_alc_result_valid` | `u_amo_alu.result_q[112]` |
| +15.4 | 29 | `u_amo_alu.alu_alc_result_valid` | `u_amo_alu.result_q[117]` |
| +16.6 | 44 | `u_alc.u_slots.slot_line_q[7][30]` | `u_alc.u_writeback.job_trk_q[5]` |
| +16.6 | 44 | `u_alc.u_slots.slot_line_q[7][30]` | `u_alc.u_writeback.job_trk_q[1]` |
| +16.6 | 44 | `u_alc.u_slots.slot_line_q[7][30]` | `u_alc.u_writeback.job_trk_q[2]` |

The CI times are measured on a clean clone of the final tree, with an empty `HOME` and
the system's search path only:

```
env -i PATH=/usr/local/sbin:/usr/local/bin:/usr/sbin:/usr/bin:/sbin:/bin HOME=$(mktemp -d) bash .ci/run
taskset -c 0,1 env -i PATH=/usr/local/sbin:/usr/local/bin:/usr/sbin:/usr/bin:/sbin:/bin HOME=$(mktemp -d) bash .ci/run
```

With four cores or more `.ci/run` starts the mutants at once and runs lint and
elaboration, the proofs and `make test` beside them; with fewer it runs the steps one
after another. The two-core run above was of this tree before a comment of
`dv/mutants/run.sh` moved, `schemata.py` learned to build alone a row whose choice would
sit inside another row's, and this README changed; the eight-core run had the moved
comment. For this table `schemata.py` writes the same copy with and without that
check. The two-core run ran on cores 2 and 3, beside the
end of two other runs in its first five minutes and, later, a 17-minute run of rows 30
and 54 of the mutants on two other cores (row 54 taken out of the equivalent list on a
copy, to run the path of a row built alone).
Its steps: installation 7 s, lint and elaboration 116 s, mutants 1,154 s (the shared
model of the 67 top-level rows in 303 s: verilation 76 s, compile 208 s and the rows'
first tests with no row chosen 19 s; then the 98 rows in 851 s on two jobs), formal
proofs 80 s and `make test` 3,581 s (`test-top-cov` 1,885 s, `test-top-cov-lhn128`
715 s, `test-sync` 451 s). `make test` is now 73% of the run, and its lhn36 and
lhn128 coverage builds about a quarter of that.

Before the shared model, a top-level row verilated the whole lhn36 model (about 75 s
of one core) and compiled the files that differed from the unmutated build, and a row
whose fault changed the model's header (12 rows of this table) compiled the whole model
again (about 400 s of one core). The two-core run of this tree in that form had passed
47 of the 98 rows after 70 minutes and was stopped. The release tree took 1,062 s on
eight cores and 3,972 s on two.

## Known issues

| issue | reason |
| --- | --- |
| The pre-layout slack moves with small changes of the text | `make synth` met 360 MHz on the release tree (+65.1 ps before layout, +50.2 ps by the layout estimate). The tracker's lookup now uses the shared round-robin arbiter, whose mask comes from the search's own prefix ORs, the line block takes are registered before they bind, the snoop unit keeps the head of its waiting sends as a registered one-hot owner and sends a job's first snoop through a port of its own, and the line cache registers the corrected RAM word before the ALU. The snoop unit's expiry pick, which missed by 28.8 ps on a copy of an earlier tree that differed in one line, is now registered before an owner's timer acts on it. An intermediate form of that change put the tracker's line block take registers, which it did not touch, at -55.1 ps, and with the final form they are not among the 200 worst endpoints (+131.0 ps or more). The synthesis tool draws the gates of a changed module anew, and on paths of 35 to 50 cells the draw alone moves the worst slack by 70 to 250 ps. Its fan-out limits, pin buffer trees, content-based names and repeated tries were measured against the same one-line change and none keeps the two runs within 30 ps (the table is in [tools/README.rst](tools/README.rst)), so the script sets none of them. On the final tree the full lhn36 meets the clock by +1.3 ps, and a tree that differed from it in one line of the snoop unit's lost mark, whose logic is not on that path, gave -110.6 ps at the tracker's lookup register, whose arbiter was drawn as a ripple chain. The margin is therefore smaller than the draw. The layout build meets 360 MHz after layout (`make pnr`). |
| The atomic back end runs longer than its budget | The home time of 14 cycles is met, but the result leaves 4 cycles after the last memory beat for integer operations and 6 for FP adds, against the architecture's 3 and 5. The operation starts one or two cycles after the beat, when the tracker hears that its line is complete, and the early memory read makes up the difference. An atomic that joins the line cache queue waits a cycle in the staging register, which it issues from when the queue is empty, and another for the registered RAM word that the clock needs. The hot-line rates are unchanged. |
| Dataless trackers are not short-lived | An Evict tracker lives 15.2 cycles in `random_throughput` and 19.6 in `random_throughput_uniform` (about 10 for its lookup and 8 from its Comp to its free), and a CleanUnique 32.4, against the few cycles aimed at. An attempt that sent the Evict's Comp beside its lookup failed `random_throughput` in the home model, which applies an Evict's update when its Comp appears, so an older same-set lookup could still recall the requester. A second attempt, which took the Evict out of the write flow and saved one or two cycles, was not merged, because an Evict that meets a lost line must write it poisoned through that flow. Both throughput targets are met without it. |
| Stale CompAck after a release | After a watchdog recovery and a release of the requester, a stale CompAck can free a line block that was taken again for the same agent (design review LB-4). The agent protocol forbids the stale CompAck, and tracker home IDs have the same exposure. |
| Equivalence is proved in two parts | No setting of the equivalence checker pairs the reset synchronizer's output flop with the RTL, so `make eqcheck` proves the block with the synchronizer's module as a box, whose output is then a free reset input, and the module alone. The module is kept through synthesis and layout (the flow's hierarchical mode, and a layout hook that bars new ports on kept modules). The block job reads the netlist through the synthesis tool's reference writer, which boxes the module, so that writer is part of what the proof trusts. A check of its findings stops the job on anything but name listings, and the job fails when the netlist holds no such module. Glitches on the synchronized reset net are covered only by the module's own proof and by timing. The layout was not run without the port hook, so it is not known whether the hierarchical mode alone keeps the module's ports. |
| One head per line is proved at four trackers only | `make formal` proves the one-head property by k-induction on a build of 4 trackers, 2 victim entries and 2 line blocks. At 16 trackers the same harness was undecided after 20 minutes. The property leaves out trackers accepted before a victim entry was made, the atomic line cache as the head of its line, and resets after the first cycle. The harness assumes that a retire which hands its line to a line block is the only retire of its cycle, and that a victim entry and a line block never hold one line, which the directory's busy ways and replays give and the bound checker tests in simulation. The same rules run as assertions in every top-level test. |
| Protocol models leave parts out | The message model has no quarantine or watchdog, so neither releases a CompAck wait in the models, and each run has at most one line block. Its two-line runs prove only that the system can always become idle. The liveness pass of every run asks that completion stays reachable, so starvation is not checked. The read-grant limit of ingress is not modelled. The line protocol runs let a request that does not fit wait at ingress instead of taking Retry, and Retry is checked in separate runs with fewer opcodes. CleanUnique, ReadNoSnp and WriteNoSnp meet Retry only at two agents, and ReadNoSnp and resends beyond ReadShared, ReadUnique, WriteBack and Evict are not checked at two lines. The sync model leaves out plain loads and stores, poisoned and malformed words, trackers, recalls and the line cache, reset, registers and result values other than the barrier generation. Its quarantine window is checked only in the `sync_window` run, at one waiter entry, because the full size did not finish. The message model's resend runs send at most two attempts (three in `msg_resend_wait`, which leaves out Retry and WriteNoSnp to stay under five minutes), and each drops at most one answer or sends at most one stray answer. Snoops, CompAcks, write data and the owner's line to the requester are never dropped, so no agent is silent at the last timeout there. The model marks a recall or forward lost whenever an attempt is still open at its last timeout, where the specification asks for a held answer as well, which is the same in every state the model reaches because it drops no snoop. |
| Coverage | Verilator counts lines only inside procedural blocks, so continuous assignments are not in the line figures. The atomic ALU's missed lines are in a function whose if-else arms end in `return`, which the tool does not count as taken. Counter saturation at 2^32 events, the saturation of the event merge's backlog and the ingress owed-credit saturation are reachable only after very long runs or with a protocol-breaking agent, and are neither excluded nor tested. Three more points are missed, and whether a stimulus can reach them has not been worked out, so they are neither excluded nor tested: the snoop fan-out clearing its send flag when its job settles part-way through the fan-out, the snoop owner's NoCopy flag set at a settle with answers still held, and the line cache's install waiting for the result port. The exclusion rows match source text, so an edit of an excluded line needs its row updated. |
| Mutants | Victim rows 35 and 36 survive and are waived in `dv/mutants/waivers.tsv`, because their faults change only orders that the specification leaves free. Rows 54, 59 and 65 are proved equivalent (`dv/mutants/equivalent.tsv`): 54 by a SymbiYosys miter, 59 and 65 by eqy. Row 23 left the table because the memory-beat skid registers replaced its line, and row 66 because its fault trips the hazard unit's elaboration check of the pick size and does not build. Rows 64 and 69 first survived; row 64 is killed by the new `dir_scrub_behind_lookup` directed test and row 69 by `atomic_cache_eviction`, which joined its row. Rows 78 to 80 were drawn for the lines of the lost-line WriteNoSnp write, and the new directed tests and `rows_noncoherent` kill them. Rows 81 to 95 were drawn for the changed tracker, line cache, ALU and snoop lines and for the sync unit. Row 87 left the table when the snoop unit's send flags replaced the victim queue turn it changed, and the count of 85 rows above was measured before that. Rows 33 and 57 left the table when the sync unit's connection changed their lines. Rows 97 to 112 were drawn for the changed snoop, sync, line cache, ALU, tracker and register lines. Rows 101 and 107 change reset values and survived their tests. They are proved equivalent by SymbiYosys miters (`dv/mutants/equiv/sync_unit.sby` at two entries and two lookup slots, with no execution in the cycle after a reset, and `tracker_gather.sby` on the head gather that the atomic and reduction flows share). Row 108 survived its first tests and is killed by `sync_malformed_requests`, which joined its row. Row 85 (the line cache's RAM error report) first survived its row's tests, and `alc_ram_correctable_logged`, which kills it, joined its row with `alc_ram_error_slot_logged`. |
| Weaknesses found by reasoning, without a failing test | An uncorrectable line-buffer RAM error in the cycle that merges a head atomic's last data-in beat is not seen by the atomic, whose operand comes from the beats, so its result is right but the line is written poisoned. The hazard unit's own testbench ties the line block ports off, so line blocks are tested at the top level only. The requested ReadUnique case of the poison merge tests cannot occur, because a ReadUnique of a line owned elsewhere is a forward and reads no memory, so those tests use ReadNoSnp. The harness quarantines an agent one timeout before the home does, so a late release is caught only by the watchdog forms of the release tests, and a quarantine that comes while the data is still queued is checked only in the home model's self-check. Random tests run with `WATCHDOG` at 0xFFFF and never recover a wait. The line cache eviction's claim cycle can fall back to placement when the writeback engine starts another job, and its progress is not proved. A tracker held for a credit grant idles until its requester resends, and the conflict test is now limited by replays for a full victim buffer (47 cycles on average) and by the R channel, which carries a beat in 96% of cycles. The home model predicts a head atomic whose recall is lost to a quarantine (status poisoned, nothing executed, one whole-line poisoned write), and checks that every job lost to a quarantine ends within the specification's 46-cycle settle bound. The bound check assumes that the output channels have credits and the memory port accepts, which holds in every test that quarantines an agent, and it does not cover requests that find a lost line at lookup after the quarantine. An atomic whose lost snoop was only an invalidation is reported by the model as not modelled, and no test runs one. In the snoop unit the earliest a new job can reach a settled home ID is held only by the owner's done handshake, which the checkers assert in every test but no proof covers. The home model measures a snoop's timeout from the port, where the specification starts it when the snoop is queued for the snoop channel, so the settled-resend tests keep their snoop credit holds shorter than a timeout. The sync model executes a parking request later than the design, so its `SYNC_OCCUPANCY` high-water mark can read low under overlapping traffic, and registers are compared only at quiet points. `layout_sync_barrier_phases_16` could take all 16 entries if a completer arrives again while the 15 old answers are still queued, and the workload then stops with a testbench error instead of guessing; its seed peaks at 15. At the sync unit's own ports a request that executes in the first cycle after a reset finds no free entry and is answered not queued, because the free-entry registers start empty. At the block's ports no request can execute then, since none is accepted before the directory's initialization ends, and that is the assumption of mutant row 101's proof. The line block checker's retire assertion fires on the random start state before the first reset in two tests (`atomic_hot_int`, `r4_broadcast_atomic_own_dirty`); the harness drops such messages by design, and the mutant runner no longer counts them in a passing test. The top-level mutant rows run on one shared model with each fault behind a run-time choice. That model keeps logic that a one-line mutant would fold away and draws its random start state over other variables, so a row's verdict could differ from its one-line mutant's where a test passes only from some start states; on this tree every row gave the same verdict in both forms. |
| Line reductions: limits found by reasoning | Every reduction test passes in the three builds, and the targets are met apart from the clock (next row). Found by reasoning, without a failing test: a head reduction whose merged line comes back poisoned from an uncorrectable line-buffer error between the tracker's check and the install's read takes the scratch row and is reported installed, so its DBID leaves for a line that is not cached, because the install has no answer for a line it did not cache. A head reduction starts its install in the cycle of its last answer or read done, which relies on two line-buffer timings that no checker asserts: the last memory beat's poison is in the line's flags by the read-done cycle, and a recall's data is written at least one cycle before its snoop done. The line buffer registers a reduction's operand-line clear and treats the line as cleared in the next cycle, which by reasoning matches an immediate clear and is not proved. The line cache's read-line pick assumes that a refused line-buffer read keeps its valid and line until taken, which the line cache checker asserts in simulation only. No test injects an uncorrectable line-buffer error into a reduction's operand read. The RD-1 test checks the victim's write at the W channel and cannot see inside the W buffer. The home model takes a Sync request as accepted after 32 open cycles of the response channel without a Retry, a figure the specification does not give. The line buffer's read registers now load in nearly every cycle, which costs power that was not measured. |
| Mutant rows of the reduction lines | Rows 113 to 129 were drawn for the new and changed reduction lines, and rows 130 to 138 for the line cache, tracker, line buffer and lanes lines that changed when the feature was finished. Rows 44, 108, 118 and 120 left the table because their lines are gone. Row 118 changed the state term of the install's result write, which never mattered because the head unit holds a result until after the install, so the term was removed. Row 120 changed the default of a line register select whose pointer never passed the end, and the select is now a one-hot OR. Row 117 is proved equivalent by a miter of the lane word (`dv/mutants/equiv/lanes_word.sby`), and row 107 now by a miter of the tracker's head gather, which the atomic and reduction flows share (`tracker_gather.sby`). Row 135 survived its first tests and is killed by the victim replay tests, which reach a stale memory read and joined its row. |
| Snoop recovery: limits found by reasoning | The home takes an answer still missing at the timeout of attempt 3 as lost, so the specification asks every snoop answer, and for a forward also the owner's line to the requester and the requester's CompAck, to arrive before that timeout. A later answer can be taken by the next job of its home ID, and a forward whose line and CompAck are slower is served a second time by the home with a poisoned line. The message model shows the second case in its variant `unbounded_forward_line` and checks the bounded protocol in `msg_resend_acked`. The snoop unit keeps one flag per home ID for a snoop-data beat 0 waiting for its beat 1, so two data answers of one job that interleave are marked lost even when both are whole, and a lost beat 1 of the second of them is missed when the job is an invalidation (which needs two dirty sharers, a case the agent protocol rules out). Each home ID keeps its job's target vector, 2,592 flops in lhn36 and 9,216 in lhn128. The home model does not accept a home line for a lost forward whose owner's line reached the requester before the loss and whose CompAck came after it, which the specification allows, so the lost-forward tests delay the owner's snoop data until the CompAck is in. The final form of `review_slow_ack_not_reused`, which holds only attempt 0 of agent 5's invalidations of the Y lines, was not run on the design before the repair. Its first form, which held every attempt, failed there in both builds. |
| lhn128 and the layout build run shorter suites | lhn128 runs 37 tests and the layout build 27. |
| Sync unit limits | A lock handover takes 7 cycles in lhn36 and 8 in the layout build. The mixed lock workloads spend most of a critical section (about 540 cycles on average) queued behind the disturbing traffic's plain requests on the lock line, which flush it from the line cache as specified (profile in the test plan, `+profile`), so their wait limit is 5,000 cycles a section, over twice the worst section of 2,260 cycles seen over both seeds. The releaser's AtomicResult and the new holder's answer reach egress in the same cycle and either may leave first, as the specification allows. A head sync request fires two cycles after it is ready, because it looks up its word first. A staged sync request that finds every lookup slot taken holds the hazard unit's line cache picks until one frees, and a waiting cancel holds lookups for a cycle. A cancel or quarantine removes its waiters two cycles after the unit takes the cancel or sees the mask change, and `SYNC_CANCEL` reads start until then. A LockRelease by another agent in the cycle after a holder's quarantine can hand the lock to the head waiter before the quarantine poisons the others, which the specification's quarantine window allows and no test drives. The unit's table holds about 16,100 flops in lhn36 and 48,500 in lhn128, most of them in the two park-order matrices. The lhn128 build with the unit connected has not been synthesized; the unit alone meets the clock at that size (`make synth-sync`). |
