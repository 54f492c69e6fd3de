BNN block sign-off
==================

This page gives the sign-off figures of the BNN block on the RTL of its
newest release, with the make target that measured each one. The targets
and the results that a user of the block needs stand in the README.

Checks
------

================================  =============================================  ======================
Check                             Result                                         Measured by
================================  =============================================  ======================
Lint                              clean on all five builds                       ``make lint BLOCK=bnn``
Elaboration                       no latch, loop, undriven or multiply driven    ``make elab BLOCK=bnn``
                                  net in the default build
Line and branch coverage          100.0 % of lines (2,601 of 2,601), 99.97 %     ``make coverage
                                  of branches (3,145 of 3,146), 13 points        BLOCK=bnn``
                                  excluded with reasons, 126 of 126 plan
                                  points hit and 1 listed as unreachable
Proofs                            no layer reads a bank being written and the    ``make formal
                                  event queue never overwrites a valid entry,    BLOCK=bnn``
                                  both without a depth bound; clean job start
                                  (depth 48) and event order (depth 30)
                                  bounded only
Mutants, 30 one-line faults       29 killed, 1 proved equivalent (m26), none     ``make mutants
                                  waived                                         BLOCK=bnn``
Synthesized netlist from X        control outputs known after reset; two         ``make gate BLOCK=bnn``
                                  register and job-ring tests and a three-layer
                                  network (24x16 frame) pass against the model
================================  =============================================  ======================

The mutant table (``dv/mutants/mutants.tsv``) holds 30 rows. Row m12 left it
because a change to the scratchpad removed its line, and m31 was taken from a
second draw in its place, as the table's header records.

The frame pyramid entry (``reference_detector_frame``, ``make test-all``)
posts all 22 scales on the job ring at once and measures from the first
job's start to the last event write, so it includes the time between jobs.
It then runs each scale alone, where the jobs' ``PERF_TOTAL`` counters add
up to 3,057,377 cycles, and checks every layer's map through the debug
window, the score maps, events and candidate records against the model. It
runs on Verilator in about 40 minutes on an idle machine, because the
default simulator cannot finish it within the test's two-hour limit.

Synthesis
---------

Synthesis of the default build (``make synth BLOCK=bnn``) gives 144,837
cells and 187,491 um2, with 34 macros of 2048x39, 33 of 64x256 and 7
register files of 64x64. Before layout, flops on paths from input ports miss
hold by up to 15.7 ps, which every unit's layout repairs.

Layout
------

The block is past 40,000 cells, so it is laid out unit by unit behind
flat-port wrappers (``syn/sqb_<unit>_flat.sv``), from one config
(``syn/pnr/config.mk``, with a floorplan per unit in ``syn/pnr/units``) and
one constraints file (``syn/sqb_top.sdc``). Unit ports are timed against a
virtual clock that stands for the registers of the neighbouring units. Its
latency is 100 ps, the least insertion delay of the small units, and 320 ps
for the scratchpad, whose clock tree is far deeper, set in its floorplan
file. The scratchpad's floorplan file also repairs hold once more after
detailed routing (``ROUTED_HOLD_MARGIN``, 10 ps, run by
``syn/pnr/routed_hold.tcl``) on extracted wires, because routing leaves its
registers' tree at the fast corner shallower than the repair after global
routing saw.

=================  ========  ======  ==========  ================  ================  ===========
Unit               Cells     Macros  Nets        Slow setup /      Fast setup /      Routed
                                     routed      hold (ps)         hold (ps)         netlist
=================  ========  ======  ==========  ================  ================  ===========
host port          29,841    2       26,201      +483.2 / +28.6    +678.0 / +14.2    proved, 8 s
sequencer          13,895    0       13,650      +643.8 / +29.2    +752.8 / +9.9     proved, 9 s
DMA                14,344    0       14,788      +652.1 / +36.9    +747.9 / +7.9     proved, 8 s
weight buffer      54,508    32      42,874      +115.7 / +75.0    +534.4 / +13.1    proved, 28 s
scratchpad         105,187   34      86,636      +272.8 / +59.7    +776.2 / +16.1    proved, 307 s
array              80,392    0       86,675      +681.0 / +70.7    +781.2 / +15.1    proved, 102 s
post-processing    36,441    6       32,803      +228.4 / +46.9    +668.1 / +13.8    proved, 64 s
=================  ========  ======  ==========  ================  ================  ===========

Every layout routes every net with no router DRC violation. The figures come
from ``make pnr PNR_UNIT=<unit>`` and the proofs from
``make equiv PNR_UNIT=<unit>``, which prove each routed netlist equal to its
RTL with x values free. ``tools/logs/pnr_<unit>.txt`` keeps an excerpt of
each run with the commit it ran on.
