BNN block sign-off
==================

This page gives the sign-off figures of the BNN block, with the make target
that measured each one and the commit it ran on. The current RTL is that of
release 1.0.1 (commit ``acb0162``) with one change, in the register port
during a soft reset drain. The targets and the results that a user of the
block needs stand in the README.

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
                                  excluded with reasons, 131 of 131 plan
                                  points hit and 1 listed as unreachable,
                                  on commit ``9d1e864``
Proofs                            no layer reads a bank being written and the    ``make formal
                                  event queue never overwrites a valid entry,    BLOCK=bnn``
                                  both without a depth bound; clean job start
                                  (depth 48) and event order (depth 30)
                                  bounded only
Mutants, 31 one-line faults       30 killed, 1 proved equivalent (m26), none     ``make mutants
                                  waived, on commit ``9d1e864``                  BLOCK=bnn``
Synthesized netlist from X        control outputs known after reset; two         ``make gate BLOCK=bnn``
                                  register and job-ring tests and a three-layer
                                  network (24x16 frame) pass against the model,
                                  on the current RTL (commit ``088a598``)
================================  =============================================  ======================

The mutant table (``dv/mutants/mutants.tsv``) holds 31 rows. Row m12 left it
because a change to the scratchpad removed its line, and m31 was taken from a
second draw in its place, as the table's header records. Row m32 was written
by hand. It narrows the gather's signed tap coordinates from 13 to 9 bits,
which only a binary layer on a map over 256 pixels wide or tall shows, so it
runs against the map limit entry (``top_extent``), where the first case
(640x3, kernel 3) kills it.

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
``088a598``) gives 143,723 cells and 187,404 um2, with 34 macros of 2048x39,
33 of 64x256 and 7 register files of 64x64. Every unit meets 2,222 ps with
wires estimated from the area, with a worst slack of +138.4 ps, and +443.6 ps
without wires. Before layout, flops on paths from input ports miss hold by
up to 15.7 ps, which every unit's layout repairs.

Layout
------

The block is past 40,000 cells, so it is laid out unit by unit behind
flat-port wrappers (``syn/sqb_<unit>_flat.sv``), from one config
(``syn/pnr/config.mk``, with a floorplan per unit in ``syn/pnr/units``) and
one constraints file (``syn/sqb_top.sdc``). Until the clock tree is built,
unit ports are timed against a virtual clock with the core clock's ideal
latency, which stands for the registers of the neighbouring units. After the
clock tree step, ``syn/pnr/port_timing.tcl`` times every port against the
clock pin of the unit's register at the median insertion delay, and the
repair of that step runs then. At integration the neighbours' registers sit
on a tree balanced to the unit's own, so at each corner the ports see the
latency that the unit's registers see. Each side of a path between two units
may take 70 % of the period, so the two budgets do not add up, and the paths
between units are timed whole only by ``make synth``, without a clock tree.

=================  ========  ======  ==========  ================  ================  ===========
Unit               Cells     Macros  Nets        Slow setup /      Fast setup /      Routed
                                     routed      hold (ps)         hold (ps)         netlist
=================  ========  ======  ==========  ================  ================  ===========
host port          28,830    2       24,919      +544.0 / +63.3    +690.6 / +15.1    proved, 8 s
sequencer          13,562    0       13,317      +630.2 / +71.6    +739.2 / +17.1    proved, 3 s
DMA                13,950    0       14,394      +656.5 / +70.8    +748.6 / +17.1    proved, 2 s
weight buffer      51,378    32      39,744      +701.9 / +61.0    +769.5 / +11.8    proved, 6 s
scratchpad         93,098    34      74,227      +199.5 / +42.6    +963.7 / +13.5    proved, 19 s
array              71,995    0       78,278      +667.5 / +67.8    +774.5 / +15.4    proved, 21 s
post-processing    33,358    6       29,720      +331.3 / +53.5    +713.3 / +14.9    proved, 7 s
=================  ========  ======  ==========  ================  ================  ===========

Every unit was laid out again on commit ``2f06fe4`` or ``088a598``, whose
RTL is the same, with the port timing above. Every layout routes every net
with no router DRC violation and meets setup and hold at both corners. The
figures come from ``make pnr PNR_UNIT=<unit>`` and the proofs from
``make equiv PNR_UNIT=<unit>``, which prove each routed netlist equal to its
RTL with x values free. ``tools/logs/pnr_<unit>.txt`` keeps an excerpt of
each run with the commit it ran on, and the registers' clock insertion delay
at each corner.
