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

## Features

- Ingress with parity checks, retry and round-robin credit grants with the writeback
  reserve, per-line wait chains with steering of atomics to the atomic line cache.
- The 64-entry tracker table with every flow of the request table, atomics included, and
  16 line blocks that wait for CompAcks in place of retiring trackers and keep their line
  blocked until then.
- The four-bank directory pipeline with bypass, SECDED and pLRU, victim choice, the
  eight-entry victim buffer and engine, and the broadcast-set table with its clear path.
- The snoop fan-out and collector with programmable timeouts, up to three resends and
  quarantine.
- Line buffers with byte-rank merge and SECDED per 64 bits, the AXI4 port with
  per-line ordering, and credit-based egress.
- The atomic ALU (integer, FP min and max in one stage, FP32 and FP64 add in three)
  and the 16-line atomic line cache. A head atomic reads memory as soon as it heads its
  line and executes from an operand taken from the recall and memory beats as they
  arrive, and its line is installed afterwards.
- The RAS unit: APB4 registers, saturating counters per cause, first-error logs,
  interrupt, tracker watchdog and patrol scrubber. The register header is
  [sw/lhn_regs.h](sw/lhn_regs.h).

## Building and testing

| command | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on lhn36, lhn128 and the layout build |
| `make elab` | elaboration check for latches, loops, undriven and multiply driven nets |
| `make test` | unit tests, the lhn36 and lhn128 top-level suites on their coverage builds, a rerun of a short lhn36 selection from two more random start states, the layout build's suite, the FP check and the coverage check per unit; ends with `N passed, N failed` |
| `make coverage` | line and branch coverage of the RTL over the unit benches and the lhn36 and lhn128 suites, with a table per unit ([dv/coverage](dv/coverage)) |
| `make mutants` | the planted faults of the units listed in `dv/mutants/units.txt`, every unit today |
| `make formal` | SymbiYosys proofs on a reduced build ([doc/formal.rst](doc/formal.rst)) |
| `make model` | Murphi models of the message protocol and the directory pipeline |
| `make synth` | synthesis of lhn36 at full size at 360 MHz, slow corner |
| `make pnr` | the layout build through synthesis and the OpenROAD flow on ASAP7 ([doc/layout.rst](doc/layout.rst)) |
| `make eqcheck` | equivalence of the layout build's synthesized netlist with its RTL |

The test command used by CI is `make test`, and `.ci/run` runs lint, elaboration,
mutants and tests on a clean clone. `make formal`, `make model`, `make synth`, `make pnr`
and `make eqcheck` run outside CI. The tools behind each step and their versions are
listed in [tools/README.rst](tools/README.rst).

## Measured results

Each figure was measured by the make target named beside it, on lhn36 unless the row
says otherwise, on the final tree.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| random traffic, 32 requesters, 40-cycle memory, each agent's lines in the same 64 sets (conflict stress) | at least 0.45 line requests per cycle | 0.472 line requests per cycle, 5,297 victims | `make test` (`random_throughput`) |
| random traffic, 32 requesters, 40-cycle memory, lines uniform over all 2,048 sets | at least 0.45 line requests per cycle | 0.486 line requests per cycle, 2.5 retries per 100 allocated requests in the measurement window | `make test` (`random_throughput_uniform`) |
| single-bit RAM flips, one per 1,000 reads | no mismatch, under 5% throughput loss | no mismatch, 0.480 with flips against 0.473 without | `make test` (`random_flips`) |
| same-set burst of directory hits | one lookup per cycle | 1.000 lookups per cycle | `make test` (`dir_same_set_burst` in `test-dir`) |
| 32 requesters on one fetch-add line, integer | an atomic every two cycles | 1.000 atomics per cycle | `make test` (`atomic_hot_int`) |
| 32 requesters on one fetch-add line, FP64 add | an FP64 add every four cycles | 0.463 atomics per cycle | `make test` (`atomic_hot_fp64`) |
| 32 atomics on one cached line | first to last completion within 62 cycles | 31 cycles | `make test` (`dr12_hot_line_chain`) |
| atomic on a line owned dirty elsewhere | at most 14 cycles of home time | 14 cycles for FP32 and FP64 add, 12 for integer add, signed min and compare-and-swap, at most 14 over 104 atomics | `make test` (`atomic_home_time`, `dr13_home_time`) |
| clock, full lhn36 | 360 MHz at the slow corner | worst setup slack -239.5 ps before layout, +19.9 ps by the layout estimate (549,709 cells, 52 RAM macros) (missed) | `make synth` |
| layout build after detailed route (256 sets, 16 trackers) | setup met at WC, hold met at BC, no DRC | setup +409.6 ps at WC, hold +9.5 ps at BC, 0 DRCs, 347,897 instances and 38 macros, 42% utilization, 87 mW at WC | `make pnr` |
| equivalence of the layout build's netlist with its RTL | proved (exit 0) | not proved: exit 2 (no answer) in 822 s, because the control rule finds no partner for the netlist's reset synchronizer flop (missed) | `make eqcheck` |
| line and branch coverage | 90% of lines and of branches, for the design and every unit | design 99.2% of lines (1,458 of 1,470) and 99.2% of branches (1,323 of 1,334); lowest unit amo with 94.1% of lines, tracker 97.9% of lines; 36 line and 2 branch points excluded with reasons | `make coverage` (checked in `make test`) |
| formal proofs on a reduced build | every proof passes | exclusive ownership and bounded retirement proved, one head per line undecided after 30 minutes (fails) | `make formal` |
| protocol models | each run under five minutes | one of nine runs passed in time, the others ran past the limit on a shared machine; four of them, rerun without the limit, found no error in 36 to 57 minutes | `make model` |
| mutants of every unit | every mutant killed, at most two waived | 46 of 48 rows killed or proved equivalent (one, row 54, proved equivalent), rows 35 and 36 survive and are waived | `make mutants` |

## Known issues

| issue | reason |
| --- | --- |
| Timing is not met for the complete design | `make synth` gives -239.5 ps before layout and +19.9 ps by the layout estimate on the final tree. The paths named before were cut: the tracker's bank mask is registered a cycle ahead of the lookup pick, every directory bank and way has its own copy of the initialization flag, the head candidate's readiness is picked from a one-hot register, the first-set searches and round-robin arbiters use a prefix-OR tree, and the FP adder's exponent subtract uses the carry-tree adder. With those alone the design reached -8.0 ps before layout (531,361 cells). The line blocks and the poison merge change then moved the worst paths. The ten worst endpoints, all at logic depth 36, run from a line cache tag (`u_alc.slot_line_q`) through the hazard unit's tag compare and line cache pick into the operation queue (`u_alc.u_issue.u_queue.storage_q`, -231.1 to -239.5 ps). The next groups are the ingress request register into the head atomic's operand word (`u_alc.u_head.word_q`), the line cache's eviction line into its writeback job, the memory port's read-done flag into the FP32 adder's first stage, and the directory's D3 source select into its D4 row (-110.5 ps). The layout build, which has the same units at smaller sizes, meets 360 MHz after layout (`make pnr`). |
| The atomic back end runs longer than its budget | The home time of 14 cycles is met, but the result leaves 4 cycles after the last memory beat for integer operations and 6 for FP adds, against the architecture's 3 and 5. The operation starts one or two cycles after the beat, when the tracker hears that its line is complete, and the early memory read makes up the difference. |
| A quarantined requester keeps its line blocked | A line block, or a tracker, that waits for the CompAck of an agent that is then quarantined waits for the watchdog, and with `WATCHDOG` at 0 the line stays blocked (design review LB-3). A stale CompAck after a watchdog recovery and a release can also free a line block that was taken again for the same agent (LB-4). Neither is fixed, and no test lets the watchdog recover a CompAck wait. |
| Equivalence not proved | `make eqcheck` ends with exit 2: the control rule, which checks for pulses on clocks and resets, finds no partner of its own in the RTL for the reset synchronizer's output flop (`u_reset_sync.sync_q`), which drives every asynchronous reset. Four runs ended this way, among them one that kept the synchronizer registers paired and one that allowed only plain clock and reset structures. A diagnostic run of the same job with the control rule off proved the netlist equal to the RTL in 215 s (exit 0, registers matched freely, 38 macros compared at their pins), so the logic is equal and only the reset structure is unproved. That run is not the make target, which stays failing. The routed netlist (`make eqcheck-routed`) was not checked. |
| Formal proof of one head per line undecided | `make formal` proves exclusive ownership (k-induction) and bounded retirement (PDR, at the delay bounds given in the formal page, without atomics or replays), but the hazard unit's one-head proof ran out of its 30 minutes by induction, so the target fails and stays out of CI. Victim entries are not counted in that property. The same rules run as assertions in every top-level test. |
| Protocol models past their time limit | On a shared machine with three checker threads, eight of the nine runs of `make model` went past five minutes. Four of them, rerun without the limit, checked 4 to 8 million states each with no error. The line-blocking rule is modelled with the tracker's home ID rather than a line block's own. CleanUnique, WriteNoSnp, silent drops and resends are not checked at two lines. |
| Coverage | Verilator counts lines only inside procedural blocks, so continuous assignments are not in the line figures. The atomic ALU's six missed lines are in a function whose if-else arms end in `return`, which the tool does not count as taken. Counter saturation at 2^32 events and the ingress owed-credit saturation are reachable only after very long runs or with a protocol-breaking agent, and are neither excluded nor tested. The exclusion rows match source text, so an edit of an excluded line needs its row updated. |
| Mutants | Victim rows 35 and 36 survive and are waived in `dv/mutants/waivers.tsv`, because their faults change only orders that the specification leaves free. Row 54 makes the single-beat response and snoop channels build the message lock of the data channel, which never engages for them, and a SymbiYosys miter proves it equivalent (`dv/mutants/equivalent.tsv`). Twelve rows were drawn for lines that changed since the table was drawn and for the units with fewer than three rows. Four of them first survived and got the test that kills them or the equivalence proof. The whole table was last run by `.ci/run` before that, and the tracker, memory port and RAS rows again after it (15 passed, 0 failed); egress was rerun with the proof (3 passed). |
| Simulator run of the lhn36 suite | The simulator's verilate build ran the whole lhn36 suite once with a wall-clock limit of 5,400 s per test: 129 passed and 2 failed, the two throughput tests above, in 1,370 s on three jobs. That build was made before the last checker update and the two newest directed tests (`line_block_taken`, `axi_w_stall_writes`) were added, on the same RTL. The simulator builds of lhn128 and the layout build were not run. |
| CI takes about an hour | On this tree `.ci/run` was run in parts: installation, lint, elaboration and the mutants took 2,054 s with other jobs on the machine, and `make test` took 1,644 s on a clean clone: 357 passed and 3 failed, the two listed throughput tests and the coverage check, whose exclusion rows still named the line cache file from before its split. With the rows corrected the coverage check passes (15 of 15), and the two directed tests added after that run (`line_block_taken`, `axi_w_stall_writes`) pass on their own. The whole `.ci/run` was not rerun after these last changes. That is about an hour against the half hour first aimed at. The lhn36 and lhn128 suites run on coverage builds, so `make test` counts coverage while it tests, and `make formal`, `make model`, `make synth`, `make pnr` and `make eqcheck` stay outside CI. |
| Weaknesses found by reasoning, without a failing test | An uncorrectable line-buffer RAM error in the cycle that merges a head atomic's last data-in beat is not seen by the atomic, whose operand comes from the beats, so its result is right but the line is written poisoned. The home model still accepts either status for an atomic, and skips the memory poison check of a ReadNoSnp's dirty bytes, when a failed memory read cannot be tied to one request. The hazard unit's own testbench ties the line block ports off, so line blocks are tested at the top level only. The requested ReadUnique case of the poison merge tests cannot occur, because a ReadUnique of a line owned elsewhere is a forward and reads no memory, so those tests use ReadNoSnp. |
| lhn128 and the layout build run shorter suites | lhn128 runs 18 tests and the layout build 15, on Verilator only. |
