BNN block sign-off
==================

This page gives the sign-off figures of the BNN block on the RTL of its
newest release (1.0.1, commit ``acb0162``), with the make target that
measured each one. The targets
and the results that a user of the block needs stand in the README.

Checks
------

================================  =============================================  ======================
Check                             Result                                         Measured by
================================  =============================================  ======================
Lint                              clean on all five builds                       ``make lint BLOCK=bnn``
Elaboration                       no latch, loop, undriven or multiply driven    ``make elab BLOCK=bnn``
                                  net in the default build
Line and branch coverage          100.0 % of lines (2,607 of 2,607), 99.97 %     ``make coverage
                                  of branches (3,151 of 3,152), 13 points        BLOCK=bnn``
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
                                  network (24x16 frame) pass against the model,
                                  on the RTL of release 1.0. Not run again on
                                  1.0.1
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

Synthesis of the default build (``make synth BLOCK=bnn``, commit
``debf4cd``) gives 142,972 cells and 187,347 um2, with 34 macros of 2048x39,
33 of 64x256 and 7 register files of 64x64. Every unit meets 2,222 ps with
wires estimated from the area, with a worst slack of +138.9 ps, and +443.6 ps
without wires. Before layout, flops on paths from input ports miss hold by
up to 15.7 ps, which every unit's layout repairs.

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
host port          31,961    2       27,971      +471.2 / +60.7    +663.9 / +12.5    proved, 52 s
sequencer          13,895    0       13,650      +643.8 / +29.2    +752.8 / +9.9     proved, 9 s
DMA                14,344    0       14,788      +652.1 / +36.9    +747.9 / +7.9     proved, 8 s
weight buffer      54,508    32      42,874      +115.7 / +75.0    +534.4 / +13.1    proved, 28 s
scratchpad         107,056   34      88,288      +166.4 / +29.8    +775.2 / +13.4    proved, 40 s
array              80,392    0       86,675      +681.0 / +70.7    +781.2 / +15.1    proved, 102 s
post-processing    36,441    6       32,803      +228.4 / +46.9    +668.1 / +13.8    proved, 64 s
=================  ========  ======  ==========  ================  ================  ===========

The host port and the scratchpad were laid out again on the RTL of 1.0.1,
and the other units keep their layouts of 1.0, because their sources did not
change. Every layout routes every net with no router DRC violation. The figures come
from ``make pnr PNR_UNIT=<unit>`` and the proofs from
``make equiv PNR_UNIT=<unit>``, which prove each routed netlist equal to its
RTL with x values free. ``tools/logs/pnr_<unit>.txt`` keeps an excerpt of
each run with the commit it ran on.
