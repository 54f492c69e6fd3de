HDR block sign-off
==================

This page gives the sign-off figures of the HDR and denoise block on the RTL
of its newest release (1.0.1, commit ``c355899``), with the make target that
measured each one. The
targets and the results that a user of the block needs stand in the README.

Checks
------

================================  =============================================  ======================
Check                             Result                                         Measured by
================================  =============================================  ======================
Lint                              clean on both builds                           ``make lint BLOCK=hdr``
Elaboration                       no latch, loop, undriven or multiply driven    ``make elab BLOCK=hdr``
                                  net in the default build
Line and branch coverage          100.0 % of lines (1,362 of 1,362) and of       ``make coverage
                                  branches (1,617 of 1,617), 12 points           BLOCK=hdr``
                                  excluded with reasons, 99 of 99 plan points
                                  hit and 2 listed as unreachable
Proofs                            frame ordering, write burst beats, histogram   ``make formal
                                  bins and curve banks in use, all without a     BLOCK=hdr``
                                  depth bound; the 64-bin sum to depth 7 only.
                                  17 of 17 runs pass (9 proofs, 1 bounded
                                  check, 7 cover runs)
Mutants, 30 one-line faults       27 killed, 3 proved equivalent (h20, h22,      ``make mutants
                                  h25), none waived                              BLOCK=hdr``
Synthesized netlist from X        control outputs known after reset; two 16x8    ``make gate BLOCK=hdr``
                                  frames (three exposures with the reference,
                                  then one exposure) pass against the model,
                                  on the RTL of release 1.0. Not run again on
                                  1.0.1
================================  =============================================  ======================

The gate-level run takes ``test_frames.test_smallest_frame`` on the
synthesized netlist of the whole block from ``make synth BLOCK=hdr``, with
zero-delay cell models, in about four minutes.

Synthesis
---------

Synthesis of the default build (``make synth BLOCK=hdr``, commit
``e34b71c``) gives 76,065 cells and 24,835 um2, with four 256x256 line
buffer macros and 11 register files of 64x64 for the stream and OUT buffers.
Worst setup slack is +198.8 ps with wires estimated from the area, and
+541.7 ps without wires. Before layout, flops on paths from input
ports miss hold by up to 15.7 ps, which layout repairs.

Layout
------

The block is past 40,000 cells, so it is laid out unit by unit from the
config (``syn/pnr/config.mk``) and constraints file (``syn/sqb_top.sdc``)
that the BNN block's units use. Each layout has a flat-port wrapper
(``syn/sqb_hdr_<unit>_flat.sv``) and a floorplan file
(``syn/pnr/units/hdr_<unit>.mk``). Six layouts cover the ten units. The
register block, the curves and frame control form ``hdr_host``, because
frame control is small and the three pass the queue, the status, the curve
table and the running frame among themselves. The tone curve, also small,
goes with the merge in ``hdr_merge``, and the read and write DMA share
``hdr_dma``, as their file list does. The window, the denoise and the
statistics are laid out alone. Ports are timed against a register of the
layout once its clock tree is built, as the BNN block sign-off describes
under Layout.

=============  ==========  ========  ======  ======  ==========  ================  ================  ===========
Layout         Die (um)    Cell      Cells   Macros  Nets        Slow setup /      Fast setup /      Routed
                           area                      routed      hold (ps)         hold (ps)         netlist
                           (um2)
=============  ==========  ========  ======  ======  ==========  ================  ================  ===========
hdr_host       130 x 130   5,722     49,088  0       47,257      +540.2 / +64.8    +691.5 / +8.3     proved, 15 s
hdr_merge      100 x 100   2,206     17,324  0       18,443      +558.0 / +64.4    +1,045.1 / +6.3   proved, 8 s
hdr_window     180 x 180   12,682    14,766  4       12,745      +665.7 / +77.0    +1,097.1 / +5.4   proved, 3 s
hdr_denoise    110 x 110   1,932     15,697  0       16,323      +601.0 / +70.4    +1,089.7 / +9.9   proved, 8 s
hdr_stats      90 x 90     1,767     14,731  0       13,707      +482.2 / +79.4    +993.2 / +18.5    proved, 3 s
hdr_dma        140 x 140   5,354     25,836  11      24,133      +483.7 / +69.1    +714.4 / +13.3    proved, 5 s
=============  ==========  ========  ======  ======  ==========  ================  ================  ===========

Each layout was run again on commit ``088a598`` or ``2f06fe4``, whose
HDR sources are those of release 1.0.1, with the port timing of the BNN
block sign-off. Every layout routes every net with no router DRC violation
and meets setup and hold at both corners. The figures come
from ``make pnr PNR_UNIT=hdr_<unit>`` and the proofs from
``make equiv PNR_UNIT=hdr_<unit>``, each against the RTL that
``tools/logs/pnr_hdr_<unit>.txt`` names. The proofs take x values of the
reference as free, and the reference holds none.
