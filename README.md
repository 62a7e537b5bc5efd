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
- The 64-entry tracker table with every flow of the request table, atomics included.
- The four-bank directory pipeline with bypass, SECDED and pLRU, victim choice, the
  eight-entry victim buffer and engine, and the broadcast-set table with its clear path.
- The snoop fan-out and collector with programmable timeouts, up to three resends and
  quarantine.
- Line buffers with byte-rank merge and SECDED per 64 bits, the AXI4 port with
  per-line ordering, and credit-based egress.
- The atomic ALU (integer, FP min and max in one stage, FP32 and FP64 add in three)
  and the 16-line atomic line cache.
- The RAS unit: APB4 registers, saturating counters per cause, first-error logs,
  interrupt, tracker watchdog and patrol scrubber. The register header is
  [sw/lhn_regs.h](sw/lhn_regs.h).

## Building and testing

| command | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on lhn36, lhn128 and the layout build |
| `make elab` | elaboration check for latches, loops, undriven and multiply driven nets |
| `make test` | unit tests, top-level tests of lhn36, lhn128 and the layout build, and the FP check; ends with `N passed, N failed` |
| `make mutants` | the planted faults of the units listed in `dv/mutants/units.txt` |
| `make model` | Murphi models of the message protocol and the directory pipeline |
| `make synth` | synthesis of lhn36 at full size at 360 MHz, slow corner |

The test command used by CI is `make test`, and `.ci/run` runs lint, elaboration,
mutants and tests on a clean clone. The tools behind each step and their versions are
listed in [tools/README.rst](tools/README.rst).

## Measured results

Each figure was measured by the make target named beside it, on lhn36.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| random traffic, 32 requesters, 40-cycle memory, requests that get their line from the home | at least 0.45 line requests per cycle | 0.429 line requests per cycle, 0.429 data-out lines per cycle, 4,963 victims (missed) | `make test` (`random_throughput`) |
| single-bit RAM flips, one per 1,000 reads | no mismatch, under 5% throughput loss | no mismatch, 0.421 with flips against 0.423 without | `make test` (`random_flips`) |
| same-set burst of directory hits | one lookup per cycle | 1.000 lookups per cycle | `make test` (`dir_same_set_burst` in `test-dir`) |
| 32 requesters on one fetch-add line, integer | an atomic every two cycles | 1.000 atomics per cycle | `make test` (`atomic_hot_int`) |
| 32 requesters on one fetch-add line, FP64 add | an FP64 add every four cycles | 0.463 atomics per cycle | `make test` (`atomic_hot_fp64`) |
| atomic on a line owned dirty elsewhere | at most 14 cycles of home time | 28 to 32 cycles (missed) | `make test` (`atomic_home_time`, `dr13_home_time`) |
| clock | 360 MHz at the slow corner | worst setup slack -355.4 ps before layout, +16.2 ps by the layout estimate (524,797 cells, 52 RAM macros) (missed) | `make synth` |
| clock, atomic ALU alone | 360 MHz at the slow corner | worst setup slack -61.3 ps before layout, +22.7 ps by the layout estimate (9,145 cells) (missed) | `make synth SYN_NAME=amo_alu SYN_TOP=lhn_amo_alu SYN_FILE_LIST=rtl/lhn36.f SYN_SDC=syn/lhn36.sdc` |
| protocol models | each run under five minutes | message model 200 s, pipeline model 44 s, all runs pass (not rerun since the victim engine, atomics and RAS unit were built) | `make model` |
| mutants of the units in CI | every mutant killed | 11 of 11 killed | `make mutants` |

Not measured: line and branch coverage against the 90% target (`make coverage-top`
exists but is not part of CI), and layout (`make pnr` is not written).

## Known issues

| issue | reason |
| --- | --- |
| Timing is not met for the complete design | `make synth` gives -355.4 ps before layout and +16.2 ps by the layout estimate. The request register no longer reaches the line cache, because a new request that finds its line cached is checked again from its registered line in the next cycle, and the register writes no longer reach the RAS counters, because the port decodes the write address in the setup phase. Each stage of the ALU's FP adders now holds one long operation (alignment, then the add, then normalization beside rounding), their adds are built as carry trees, the head operation's fields come from a register of the line cache, and the snoop unit finds every owner's lowest silent agent before the expiry grant. The adders' own paths and the snoop event record are therefore no longer among the 200 worst endpoints. The worst path now runs from the line cache's head candidate register through the head operation's fire decision, a pick over 64 trackers, into the enables of the FP64 adder's first stage, some 200 flops (-355.4 ps). The enables keep the valid because the ALU checker allows the stage to load only for an FP add. Next come the directory's pipeline registers into its row register and RAM enables (-142.4 ps) and the snoop unit's expiry grant into the owners' pending sets (-65.8 ps). The tracker's taken-set path and the hazard unit's line cache pick are not among the 200 worst endpoints of this run. One run earlier, with the head operation's fields still picked per tracker, the tree gave -93.5 ps before layout and +24.1 ps by the estimate, with that pick into the ALU's result register worst and the tracker path at -1.0 ps. The figures move by 100 ps to 260 ps from one run to the next, even after a small change. Layout has not been run. |
| Random throughput below target | `random_throughput` measures 0.429 line requests with data from the home per cycle against 0.45, on a footprint that overfills its directory sets. Read-class trackers and victim writes competing with sends for the line-buffer read port are the likely limits. |
| Atomic home time missed | An atomic on a line owned dirty elsewhere takes 28 to 32 cycles of home time against 14. The memory read leaves after the recall instead of with it, and the head atomic executes from the line cache after its install instead of from an operand register loaded from the beat registers, about 16 cycles after the last beat. |
| A line cache RAM error does not drop the line | An uncorrectable error in the line cache RAM poisons the beat and fails the operation, but the line is not written back and dropped as the specification requires. |
| A victim of a quarantined owner is not written with poison | The victim entry raises the lost-line event but makes no poisoned memory write. |
| Mutants of most units are not in CI | `dv/mutants/units.txt` lists the directory, ingress, hazard, atomic ALU and memory port units. The rows of the tracker, snoop unit, line buffers, egress, victim engine, line cache and RAS unit need a full top-level build per mutant. Their last runs, on the unit branches before the merge: tracker and egress all killed, snoop row 18 and line-buffer row 24 survived, victim rows 35 and 36 and line cache rows 37 and 39 survived, RAS row 42 was not run. Rows 2, 7, 10, 11, 12, 20, 27 and 28 left the table because their lines are gone, so the hazard unit has no row left. |
| Test `global_broadcast_mode` fails | After a ninth broadcast set, software clears the eight table entries and writes 1 to `BCAST_MODE` bit 0, but the bit still reads 1. The register write reaches the directory's broadcast-set table through the clear path, and why the mode stays set has not been traced. |
| lhn128 and the layout build run shorter suites | lhn128 runs its row, presence-format (R-3 included), random, atomic, victim and quarantine tests, and the layout build 15 tests, on Verilator only. `lhn128_victim_coarse` and `lhn128_quarantine_in_group` were written before the victim and RAS models were in the harness and fail on their own expectations. |
| CI takes longer than ten minutes | `.ci/run` took 1,122 s on a clean clone (310 passed, 6 failed, all listed), because `make test` builds three top-level testbenches and the mutant run builds one more. |
| Two-line message model checks ReadShared, WriteBack and Evict only | The full model at three agents and two lines runs past five minutes, so recall, the other requests and resends are checked on one line. |
| Coverage is not in CI, formal proofs and layout not run | `make coverage-top` was not run on this tree and has no exclusion list. SymbiYosys proofs and `make pnr` are not written. The simulator's verilate build of the top-level suites (`make test-top-sim`) was not run on this tree. |
