Layout
======

We take the layout build (lhn36 with 256 directory sets and 16 trackers,
``rtl/lhn_layout.f``) through the OpenROAD flow on the ASAP7 platform at
360 MHz, one clock of 2,777.8 ps. The RAM wrappers map every array over 4,096
bits to the platform's fakeram7 and fakeregfile macros, and the rest is
standard cells of the RVT library. Setup and hold are both signed off at the
slow corner (WC) and at the fast corner (BC). The tools behind each step are
listed in `tools/README.rst <../tools/README.rst>`_.

Running the flow
----------------

``make pnr`` synthesizes the layout build with the RAM macros, then runs the
stock flow from floorplan to GDS and prints the figures of the routed design.
It needs ``FLOW_HOME`` and the tools on the path, and takes ``NUM_CORES``
(4 by default). ``make eqcheck`` proves the synthesized netlist equal to its
RTL. Both start from the same netlist, which is rebuilt only when a source,
the constraints or the synthesis script change. Neither runs in CI.

Everything is written below ``build/pnr``:

========================= =================================================
Folder                    Contents
========================= =================================================
``synth``                 gate netlist, synthesis reports and the stages
                          that guide the equivalence check
``flow``                  the flow's ``logs``, ``reports``, ``results`` and
                          ``objects``, the flow log and ``summary.txt``
``eq``                    the two equivalence jobs (``block`` and ``sync``),
                          each with its reference of the RTL, job file, log
                          and report, and for ``block`` the boxed netlist
                          and its findings
``routed``, ``eq_routed`` the routed netlist and its two equivalence jobs
                          (``make eqcheck-routed``)
========================= =================================================

The routed design is ``flow/results/asap7/lhn_layout/base/6_final.gds``, with
``6_final.def``, ``6_final.v`` and ``6_final.spef`` beside it. The fakeram and
fakeregfile macros have no layout in the platform, so they are empty cells in
the GDS (``GDS_ALLOW_EMPTY``).

Settings
--------

The flow settings are in ``syn/config.mk``:

========================= ===================================================
Variable                  Value
========================= ===================================================
``CORNERS``               ``WC BC``, each with its cell libraries and the
                          macro libraries, which exist at one corner only
``CORE_UTILIZATION``      40%, on a square core
``PLACE_DENSITY``         0.60
``MACRO_PLACE_HALO``      2 um on each side
``OPENROAD_HIERARCHICAL`` 1, so modules that synthesis kept stay modules
``POST_FLOORPLAN_TCL``    ``syn/time_resets.tcl``
``POST_FINAL_REPORT_TCL`` ``syn/final_checks.tcl``
========================= ===================================================

``make pnr`` adds one hook of the router's own after the synth step, which
keeps new ports off kept modules (see ``tools/README.rst``).

The constraints in ``syn/lhn_layout.sdc`` have the clock, the input and output
delays and the ``rst_n`` exception of ``syn/lhn36.sdc``, which ``make synth``
uses. Every data port gets the same delays:

=================== ============================================================
Constraint          Value
=================== ============================================================
clock period        2,777.8 ps (360 MHz), written as ``1.0e6 / 360.0``
input delay, max    30% of the period (833.3 ps)
input delay, min    32 ps
output delay, max   30% of the period (833.3 ps)
output delay, min   -2% of the period (-55.6 ps)
=================== ============================================================

The minimum input delay is the fastest clock-to-output of the platform's
DFFHQNx1 at the fast corner (CLK to QN falling, 32.2 ps at the smallest slew
and load), because a flop in the fabric cannot change an input any sooner
after the edge. A larger figure would time the input hold paths optimistically.

The layout constraints add one exception. The synchronized reset reaches over
10,000 flops on a single net, which synthesis leaves unbuffered, so its
recovery and removal checks would fail by tens of nanoseconds until placement
buffers it. The constraints therefore cut the
paths to the flops' asynchronous pins, so that the floorplan's timing repair
works on data paths alone, and ``time_resets.tcl`` takes the cut back at the
end of the floorplan. From macro placement on, every stage times the reset
pins.

Reading the results
-------------------

``syn/layout_summary.py`` reads the flow's reports and prints the figures
below, then ``targets met`` or the list of targets missed. It exits 1, and
``make pnr`` fails, when setup or hold slack is negative at either corner,
when the router leaves a DRC violation or an open net, when a stage result, a
report or a section of one is missing, or when a line it needs cannot be read.
The slacks come from ``final_checks.tcl``, which runs after the final report
on the extracted parasitics of the routed design and writes, for setup and
for hold at each corner, the worst path of every group and every failing
endpoint. Power is the flow's estimate at its default switching activity.

========================================== ====================================
Figure                                     Source
========================================== ====================================
setup worst and total negative slack, WC   ``6_setup_WC_worst.rpt``,
                                           ``6_setup_WC_failing.rpt``
setup worst and total negative slack, BC   ``6_setup_BC_worst.rpt``,
                                           ``6_setup_BC_failing.rpt``
hold worst and total negative slack, WC    ``6_hold_WC_worst.rpt``,
                                           ``6_hold_WC_failing.rpt``
hold worst and total negative slack, BC    ``6_hold_BC_worst.rpt``,
                                           ``6_hold_BC_failing.rpt``
instances and macros                       cell usage in ``6_report.log``
core area                                  floorplan log
instance area and utilization              design area in ``6_report.log``
routing DRC violations                     last count in ``5_2_route.log``
power at WC and BC                         ``6_finish.rpt``
========================================== ====================================

Results
-------

The figures below are from ``make pnr`` on the final tree, with the
constraints above and four cores (``NUM_CORES=4``). It met every target after
detailed route.

=================================== ===================== =================
Figure                              Target                ``make pnr``
=================================== ===================== =================
setup worst slack, WC               0 ps or more          +238.8 ps
setup total negative slack, WC      0 ps                  0 ps
setup worst slack, BC               0 ps or more          +981.4 ps
setup total negative slack, BC      0 ps                  0 ps
hold worst slack, WC                0 ps or more          +58.4 ps
hold total negative slack, WC       0 ps                  0 ps
hold worst slack, BC                0 ps or more          +10.4 ps
hold total negative slack, BC       0 ps                  0 ps
routing DRC violations              0                     0
route warnings of open nets         0                     0
instances without fill cells                              474,191 (17,565 taps)
RAM macros                                                38
core area                                                 219,825 um2
instance area and utilization                             94,335 um2, 43%
power (default activity)                                  97 mW at WC,
                                                          122 mW at BC
run time of the flow (NUM_CORES=4)                        662 s
=================================== ===================== =================

The netlist had 391,418 cells and 74,719 registers before layout, with a worst setup
slack of +64.6 ps by the synthesis timer and +44.6 ps by its layout estimate. The count
of open nets comes from the router's warnings, and no separate connectivity check
was run. The reset synchronizer is kept in a module of its own through synthesis
and layout (see Equivalence below).

Equivalence
-----------

``make eqcheck`` proves the synthesized netlist equal to the RTL, flattened to
word-level cells, with the 38 macros compared at their pins, and passes only on
exit 0 of every job. ``make eqcheck-routed`` does the same for the routed
netlist of the last ``make pnr``.

The reset synchronizer is checked apart from the block it resets. Its output
flop (``u_reset_sync.sync_q``) drives every asynchronous reset, and the check of
clocks and clears finds no partner of its own for that flop in the RTL, so a
single job over the whole design ends with no answer. Two jobs run instead:

=========== ================================================================
Job         What is proved
=========== ================================================================
``block``   ``lhn_top`` with the synchronizer as a box on both sides. The
            box's output is a free input, so the block is proved for any
            reset sequence it can see.
``sync``    ``lhn_reset_sync`` alone, the two flops and their reset.
=========== ================================================================

Synthesis keeps ``lhn_reset_sync`` in a module of its own, and the flow keeps
it through layout in its hierarchical mode, with the module's ports barred to
buffers, clock tree and tie cells. Both netlists therefore hold the module and
its instance ``u_reset_sync`` by name. In the ``block`` job the synthesis tool
writes both sides, the RTL and the netlist, with that module as a black box,
and the ``sync`` job reads the netlist as it is, with the module as its top.
No script of ours edits the netlist. The clock and the reset reach the box
at the instance's pins, and the two flops share the module's clock port. The
output flop drives the complement of its state, and the inverter behind it
stays inside the module, as do the tie cells of the two flops.

=================================== =========== ====== ==========
Netlist                             Job         Exit   Time
=================================== =========== ====== ==========
routed (``eqcheck-routed``)         ``block``   0      259 s
routed (``eqcheck-routed``)         ``sync``    0      3 s
=================================== =========== ====== ==========

These runs are on the layout of the Results above. ``make eqcheck`` on the
synthesized netlist was not run on the final tree. The ``sync`` job reads the
whole netlist to find its module, which takes most of its few seconds.

The block's job reads no stage of the synthesis as a hint, because the stages
hold the synchronizer flat, and finds the proof without them.

Netlist simulation
------------------

``make netlist-sim`` runs the synthesized netlist in four-state simulation from x,
with the platform's cell models and the RAM macro models of ``dv/macros``, and
``make netlist-sim-routed`` does the same for the routed netlist of the last
``make pnr``. The bench and its two parts are described in the test plan under
Netlist simulation. ``make netlist-sim-rtl`` runs the same bench on the RTL. Logs
are written to ``build/netlist``.

========================== =========== ====== ============ =========
Design                     Part        Result Cycles       Time
========================== =========== ====== ============ =========
routed netlist             ``reset``   pass   149          3 s
routed netlist             ``traffic`` pass   890          4 s
========================== =========== ====== ============ =========

The rows are from ``make netlist-sim-routed`` on the layout of the Results above.
The times are wall-clock seconds of each run, the build of the simulation
included. ``make netlist-sim`` and ``make netlist-sim-rtl`` were not run on the
final tree.

The runs have zero delay, so they check function and reset, not timing, which
the sign-off above covers. The routed netlist holds the clock tree's buffers and
inverters, and its run passes with the clock reaching every flop through them in
zero time.
