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

Each figure was measured by the make target named beside it, on lhn36.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| random traffic, 32 requesters, 40-cycle memory, requests that get their line from the home | at least 0.45 line requests per cycle | 0.446 line requests per cycle, 0.446 data-out lines per cycle, 5,046 victims (missed; 0.444 before line blocks) | `make test` (`random_throughput`) |
| single-bit RAM flips, one per 1,000 reads | no mismatch, under 5% throughput loss | no mismatch, 0.449 with flips against 0.448 without | `make test` (`random_flips`) |
| same-set burst of directory hits | one lookup per cycle | 1.000 lookups per cycle | `make test` (`dir_same_set_burst` in `test-dir`) |
| 32 requesters on one fetch-add line, integer | an atomic every two cycles | 1.000 atomics per cycle | `make test` (`atomic_hot_int`) |
| 32 requesters on one fetch-add line, FP64 add | an FP64 add every four cycles | 0.463 atomics per cycle | `make test` (`atomic_hot_fp64`) |
| 32 atomics on one cached line | first to last completion within 62 cycles | 31 cycles | `make test` (`dr12_hot_line_chain`) |
| atomic on a line owned dirty elsewhere | at most 14 cycles of home time | 14 cycles for FP32 and FP64 add, 12 for integer add, signed min and compare-and-swap, at most 14 over 104 atomics | `make test` (`atomic_home_time`, `dr13_home_time`) |
| clock | 360 MHz at the slow corner | worst setup slack -205.3 ps before layout, +13.9 ps by the layout estimate (525,324 cells, 52 RAM macros) (missed) | `make synth` |
| clock, atomic ALU alone | 360 MHz at the slow corner | worst setup slack -61.3 ps before layout, +22.7 ps by the layout estimate (9,145 cells) (missed) | `make synth SYN_NAME=amo_alu SYN_TOP=lhn_amo_alu SYN_FILE_LIST=rtl/lhn36.f SYN_SDC=syn/lhn36.sdc` |
| protocol models | each run under five minutes | message model 200 s, pipeline model 44 s, all runs pass (not rerun since the victim engine, atomics and RAS unit were built) | `make model` |
| mutants of every unit | every mutant killed | 34 of 36 rows killed, rows 35 and 36 survived and are waived | `make mutants` |

Not measured: line and branch coverage against the 90% target (`make coverage-top`
exists but is not part of CI), and layout (`make pnr` is not written).

## Known issues

| issue | reason |
| --- | --- |
| Timing is not met for the complete design | `make synth` gives -205.3 ps before layout and +13.9 ps by the layout estimate on this tree. Six synthesis runs with RTL changes between them moved the worst path several times. The request register no longer reaches the line cache (a new request that finds its line cached is checked again from its registered line), the APB write address is decoded in the setup phase, the FP adders are rebalanced over their three stages with carry-tree adders, the snoop unit finds each owner's silent agent ahead of its expiry grant, and the head atomic's operation fields are registered with its operand. The worst paths now run from the tracker's taken-set register into its lookup register (-205.3 ps) and from the directory's initialization flag into its RAM macro enables (-164.2 ps). Earlier runs also showed the head candidate's fire decision, a pick over 64 trackers, into the FP64 adder's first-stage enables (-355.4 ps on the tree before the last line cache change), and the hazard unit's line cache pick into the operation queue (-20.0 ps after three changes). Two runs on trees that differed by one shortened path gave -93.5 ps and -355.4 ps, so the figure moves by well over 100 ps between runs, and most of the loss before layout is on nets with a fan-out above 50. Layout has not been run. |
| Random throughput below target | `random_throughput` measures 0.446 line requests with data from the home per cycle against 0.45, on a footprint that overfills its directory sets. The test prints a tracker-lifetime profile (`dv/tb/tracker_profile.cpp`). Before line blocks a read-class tracker lived 117.8 cycles on average (p99 217): 22.3 from its lookup to its memory read issue (p99 48) and 77.7 from issue to the last memory beat (p99 175), 85% of tracker occupancy between them, and 11.9 from its data send to its release, of which only the last few cycles are the CompAck alone because the tracker already waits for its line to leave the line buffer. Line blocks (interface specification, Line blocks) took that wait off 5,702 of 9,130 trackers (send to release 8.4 cycles) and gave 0.446. The trackers now spend 24.8 cycles waiting for a read slot and 77.4 in memory: 32 reads are outstanding most of the time, yet the read data channel carries only about 0.89 beats per cycle, which points at R beats held back when a data-in beat holds their line-buffer bank (not measured). With four entries, the ingress queue of retries and grants toward the response channel was full in about 10% of cycles and refused the request port (0.429). With eight it stays open, and the read-class trackers are then all busy. The line-buffer read port (sends stalled in 4% of cycles), the victim buffer (full in 2% of cycles), replays (0.02 per cycle) and memory IDs (no read waited on a write) were measured on a profiling build and are not limits, and a 30-cycle memory model gave no gain. |
| The atomic back end runs longer than its budget | The home time of 14 cycles is met, but the result leaves 4 cycles after the last memory beat for integer operations and 6 for FP adds, and 5 and 7 after the last recall answer, against the architecture's 3 and 5. The operation starts from the candidate register one or two cycles after the beat, when the tracker hears that its line is complete, and the early memory read (7 cycles after acceptance instead of 9) makes up the difference. Feeding the ALU from the beat registers themselves would save the cycle but puts a word select in front of the ALU's adder. |
| Two mutant rows are waived | Victim rows 35 and 36 survive their tests and are waived in `dv/mutants/waivers.tsv` with their reasons, because their faults change only orders that the specification leaves free (victim writes against tracker writes at the memory write port, and the retire order of victim entries that finish in the same cycle). Rows 2, 7, 10, 11, 12, 20, 27 and 28 left the table because their lines are gone. The hazard unit got two new rows (43 and 44), both killed. |
| lhn128 and the layout build run shorter suites | lhn128 runs 18 tests (its row, presence-format with R-3, random, atomic, victim and quarantine tests), and the layout build 15, on Verilator only. |
| CI takes about half an hour | `.ci/run` took 1,799 s on a clean clone with an empty HOME (lint, elaboration, 34 mutants killed and 2 waived, then `make test` with 322 passed and 1 failed, the listed `random_throughput`). `make test` alone builds three top-level testbenches and takes most of it, against the ten minutes first aimed at. The mutant run builds each top-level mutant from the unmutated lhn36 testbench, which `make test` then reuses, and recompiles only the generated files that change. |
| Two-line message model checks ReadShared, WriteBack and Evict only | The full model at three agents and two lines runs past five minutes, so recall, the other requests and resends are checked on one line. |
| Coverage is not in CI, formal proofs and layout not run | `make coverage-top` was started on this tree but stopped before it finished, so no figure is given, and it has no exclusion list. SymbiYosys proofs and `make pnr` are not written. The simulator's verilate build (`make test-top-sim`) ran the lhn36 suite once, on the tree before the last atomic, victim and timing changes: 94 passed and 22 failed. Four were the failures listed then, with the same figures as on Verilator. The other 18 are random tests that the runner stopped at its 600 s wall-clock limit on a loaded machine, none with a failed check. Four of them (`random_mix.1`, `random_hot.1`, `random_backpressure.1`, `random_errors.3`), rerun with a 2,700 s limit, passed in about 15 minutes. The simulator builds of lhn128 and the layout build were not run. |
