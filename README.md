# latacunga-hn

latacunga-hn is the home node of one of 16 address-interleaved slices of a 32-core
server die. It orders every coherent request for its lines, keeps a 32,768-entry
inclusive snoop-filter directory (2,048 sets of 16 ways, SECDED), runs 64 trackers for
36 requester agents (128 in the lhn128 build), and reaches memory over AXI4. The
interface is specified in [doc/interface.rst](doc/interface.rst).

```
             request      snoop resp    data in                 APB4
                |             |            |                      |
           +----v----+        |            |                 +----v----+
           | ingress |        |            |                 |   RAS   |  (not built)
           | credits |        |            |                 +---------+
           +----+----+        |            |
                |             |            |
           +----v----+   +----v-----+      |
           | hazard  |   |  snoop   |<-----+
           | chains  |   | fan-out  |      |
           +----+----+   +-^----+---+      |
                |          |    |          |
           +----v----------+-+  |     +----v-----+      +-----------+
           |  tracker table  |--+---->|   line   |<---->| AXI4 port |<--> memory
           |  64 entries     |  |     | buffers  |      +-----^-----+
           +--+----------^---+  |     +----+-----+            |
              |          |      |          |                  |
           +--v----------+--+   |          |                  |
           |   directory    |   |          |                  |
           |  D0..D4, SECDED|---+          |                  |
           +----------------+              |                  |
                                           |                  |
           +-------------------------------v------------------+
           |  egress: response, snoop, data out (credits)     |
           +--------------------------------------------------+
```

## Features

The request path and the data and lookup path are built: ingress with parity checks,
retry and round-robin credit grants with the writeback reserve, per-line wait chains,
the 64-entry tracker table with every non-atomic flow of the protocol table, the
four-bank directory pipeline with bypass, SECDED and pLRU, the snoop fan-out and
collector, the line buffers with byte-rank merge and SECDED per 64 bits, the AXI4 port
with per-line ordering, and credit-based egress.

Not built yet:

- directory victim engine (victim buffer, back-invalidation, broadcast-set table)
- atomic ALU and atomic line cache (an atomic completes with status error)
- RAS unit (registers read 0, no snoop timeouts, resend or quarantine, no interrupt)

## Building and testing

| command | what it does |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on lhn36, lhn128 and the layout build |
| `make elab` | elaboration check for latches, loops, undriven and multiply driven nets |
| `make test` | unit and top-level tests; ends with `N passed, N failed` |
| `make model` | Murphi models of the message protocol and the directory pipeline |
| `make synth` | synthesis of lhn36 at full size at 360 MHz, slow corner |

The test command used by CI is `make test`, and `.ci/run` runs lint, elaboration,
mutants and tests on a clean clone. The tools behind each step and their versions are
listed in [tools/README.rst](tools/README.rst).

## Measured results

Each figure was measured by the make target named beside it, on lhn36.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| random traffic, 32 requesters, 40-cycle memory | at least 0.45 line requests per cycle | 0.600 line requests per cycle | `make test` (`random_throughput`) |
| single-bit RAM flips, one per 1,000 reads | no mismatch, under 5% throughput loss | no mismatch, 0.604 with flips against 0.593 without (no loss) | `make test` (`random_flips`) |
| same-set burst of directory hits | one lookup per cycle | 1.000 lookups per cycle | `make test` (`dir_same_set_burst` in `test-dir`) |
| clock | 360 MHz at the slow corner | worst setup slack -85.6 ps before layout (238,182 cells, 50 RAM macros), with the earlier FIFO head select (see Known issues) | `make synth` |
| protocol models | each run under five minutes | message model 200 s, pipeline model 44 s, all runs pass | `make model` |
| mutants of the units with their own tests | every mutant killed | 13 of 13 killed (directory, ingress, hazard and memory port) | `make mutants` |

Not measured yet: the hot-line atomic rates and the atomic home time (the atomic units
are not built), line and branch coverage against the 90% target (`make coverage-top`
exists but is not part of CI yet), and layout (`make pnr` is not written).

## Known issues

| issue | reason |
| --- | --- |
| Victim engine not built | A miss in a set with no invalid way replays until an Evict, writeback or non-coherent request frees a way. Tests keep at most 16 lines per set. DR-03, DR-06 and R-4 have no top-level test. |
| Atomic ALU and atomic line cache not built | An atomic completes with status error. The hot-line and atomic home-time targets are not measured. DR-01, DR-02, DR-12, DR-13 and R-6 have no test. |
| RAS unit not built | Registers read 0 and ignore writes, and the interrupt stays low. Error events are raised inside the block but not logged or counted. There are no snoop timeouts, resends or quarantine, so a lost answer or lost write data hangs its tracker. DR-08, DR-09 and R-5 have no test. |
| lhn128 and the layout build are not tested at the top level | Both are linted and elaborated. The directory testbench runs all three builds on the simulator, which covers the lhn128 presence format (R-3) at unit level only. |
| A lost line's memory write is not poisoned | The memory write request carries no poison flag. It only matters once quarantine exists. |
| Secondary error events can be dropped | A unit with two events in one cycle keeps the more severe one. |
| A credited request with a header parity error leaks its held tracker | The header cannot be trusted, so the held tracker is not released. |
| Two-line message model checks ReadShared, WriteBack and Evict only | The full model at three agents and two lines runs past five minutes, so recall, the other requests and resends are checked on one line. |
| Timing is not met at the last synthesis | The last `make synth` missed by 85.6 ps on the snoop job queue head (read pointer to `work_last_q`), with a FIFO head that selected over every entry, and by 18.4 ps on the directory initialization path into the RAM write data. The FIFO head is now a bounded index, which was timed on its own and in the snoop unit only, and the full-size run has not been repeated. The worst path varies by about 100 ps between synthesis runs, and layout has not been run. |
| Mutants of the tracker, snoop unit, line buffers and egress are not in CI | Rows 13 to 30 of `dv/mutants/mutants.tsv` were run once, with a full top-level build per mutant. Every tracker and egress row was killed, and every snoop and line buffer row but two. Row 18 (the snoop send load as an OR) survives because no test in its list holds the snoop channel back while a fan-out is under way, and row 24 (correctable words reported without an error) survives because line buffer error events go only to the RAS unit, which is not built. `dv/mutants/units.txt` lists the directory, ingress, hazard and memory port units. Rows 27 and 28 left the table when the memory port's read check was rewritten, so the port has one row. |
| Some model counterexamples have no top-level test | The tests that need a resend or a victim entry wait for the RAS unit and the victim engine. |
| Coverage is not in CI, formal proofs and layout not run | `make coverage-top` measured 92.9% of lines and 98.0% of branches, but it is not part of CI yet and has no exclusion list. SymbiYosys proofs and `make pnr` are not written. |
