Encoder block sign-off
======================

This page gives the sign-off figures of the encoder block on its current
RTL, with the make target that measured each one, and describes how the
block is laid out. The targets and the results that a user of the block
needs stand in the README.

Checks
------

================================  =============================================  ======================
Check                             Result                                         Measured by
================================  =============================================  ======================
Lint                              clean on both builds                           ``make lint BLOCK=enc``
Elaboration                       no latch, loop, undriven or multiply driven    ``make elab BLOCK=enc``
                                  net in the default build
Line and branch coverage          97.8 % of lines (4,096 of 4,186), 98.2 %       ``make coverage
                                  of branches (3,319 of 3,380), two files        BLOCK=enc``
                                  excluded with reasons, 67 of 67 plan points
                                  hit
Proofs                            11 of 11 runs pass. The read DMA, the          ``make formal
                                  stream's emulation prevention and byte         BLOCK=enc``
                                  count, and each MB taken once are proved
                                  without a bound; write bursts to depth 17,
                                  frame order to depth 20 and the entropy
                                  coder's MB order to depth 16
Mutants, 30 one-line faults       27 killed, 1 proved equivalent (e28), 2        ``make mutants
                                  waived with their reasons (e07, e16)           BLOCK=enc``
Synthesized netlist from X        control outputs known after reset; a 48x16     ``make gate BLOCK=enc``
                                  I frame and P frame match the model and the
                                  decoder, in 981 s
Routed netlists equal to RTL      all seven layouts proved                       ``make equiv
                                                                                 PNR_UNIT=enc_<unit>``
================================  =============================================  ======================

The mutant table (``dv/tests/enc/mutants.tsv``) holds 30 rows. Rows e22 and
e23 left it because their lines are gone, and e31 and e32 were taken from
second draws in their place, as the table's header records.

Synthesis
---------

Synthesis of the default build (``make synth BLOCK=enc``, commit
``67a0962``) gives 219,107 cells and 77,524 um2, with 14 macros of 256x256
and 29 register files of 64x64. Every unit meets 2,222 ps with wires
estimated from the area. The worst slack is +45.1 ps, in the stream writer,
and +370.3 ps without wires. Before layout, flops on paths from input ports
miss hold by up to 15.7 ps, which layout repairs.

=========  ==========  =========  ==========  =========  ==========
Unit       Slack (ps)  Unit       Slack (ps)  Unit       Slack (ps)
=========  ==========  =========  ==========  =========  ==========
regs       +116.7      srcbuf     +82.5       decide     +174.4
ctrl       +280.0      side       +206.0      tq         +200.8
dma_rd     +241.4      mc         +292.7      cavlc      +360.2
dma_wr     +67.0       intra      +209.7      stream     +45.1
refwin     +79.1
=========  ==========  =========  ==========  =========  ==========

The synthesis run aims at 90 % of the period, so that the nets that it
leaves to layout without buffers still meet the full period in the timing
report. The clock of the constraints file stays at 2,222 ps.

Layout
------

The block is about 220,000 cells, so it is laid out unit by unit from the
config (``syn/pnr/config.mk``) and constraints file (``syn/sqb_top.sdc``)
that the BNN and HDR units use, at 450 MHz in ASAP7. Seven layouts cover the
thirteen units of ``sqb_enc_top``. Each has a flat-port wrapper
(``syn/sqb_enc_<unit>_flat.sv``) and a floorplan file
(``syn/pnr/units/enc_<unit>.mk``), and you run it with
``make pnr PNR_UNIT=enc_<unit>`` and prove it with
``make equiv PNR_UNIT=enc_<unit>``. An encoder unit takes the encoder file
list (``rtl/sqb_enc_default.f``) without its top, and synthesis keeps what
the wrapper instantiates. Ports are timed against a register of the layout
once its clock tree is built, as the BNN block sign-off describes under
Layout.

Layouts
~~~~~~~

The wrappers are written by ``syn/enc_flat.py`` from ``sqb_enc_top``. A
layout that holds several units wires them as the top does, and every
interface signal that crosses the layout's edge becomes a port named
``<interface>_<signal>`` (for example ``rd_win_req_addr``). Run
``python3 syn/enc_flat.py`` again after a change to an interface or to the
port list of a unit.

==============  ================================================  ==============================
Layout          Units                                             Reason for sharing
==============  ================================================  ==============================
enc_host        ``sqb_enc_regs``, ``sqb_enc_ctrl``                The frame queue and the control
                                                                  and status registers pass
                                                                  between them only.
enc_dma         ``sqb_enc_dma_rd``, ``sqb_enc_dma_wr``,           The source and side-information
                ``sqb_enc_srcbuf``, ``sqb_enc_side``              fetchers read through the read
                                                                  DMA, and the four share the file
                                                                  list ``rtl/enc/dma.f``.
enc_window      ``sqb_enc_refwin``, ``sqb_enc_mc``                Motion compensation reads the
                                                                  window banks every cycle.
enc_intra       ``sqb_enc_intra``                                 alone
enc_decide      ``sqb_enc_decide`` and its submodules             alone
enc_tq          ``sqb_enc_tq`` and its submodules                 alone
enc_coder       ``sqb_enc_cavlc``, ``sqb_enc_stream``             The entropy coder's code stream
                                                                  goes only to the stream writer.
==============  ================================================  ==============================

Memories
~~~~~~~~

Every RAM of the block sits behind the RAM wrappers of ``rtl/common``, which
map it to the platform's macros by its shape. No RAM of the encoder needs a
macro that the wrappers did not map before.

===========================  ==================  =================  ================================
Memory                       Unit                Shape (words x     Macros
                                                 bits)
===========================  ==================  =================  ================================
Reference window banks       ``sqb_enc_refwin``  12 x 108 x 128     12 fakeram7_256x256
Line store                   ``sqb_enc_intra``   128 x 307          2 fakeram7_256x256
Source buffer                ``sqb_enc_srcbuf``  3 x 64 x 128       6 fakeregfile_64x64
REC buffer                   ``sqb_enc_dma_wr``  3 x 64 x 128       6 fakeregfile_64x64
Side-information FIFO        ``sqb_enc_side``    64 x 128           2 fakeregfile_64x64
Coefficient buffer           ``sqb_enc_cavlc``   64 x 256           4 fakeregfile_64x64
Neighbour count store        ``sqb_enc_cavlc``   2 x 64 x 40        2 fakeregfile_64x64
Stream buffer                ``sqb_enc_stream``  64 x 145           3 fakeregfile_64x64
Transform hold FIFO          ``sqb_enc_tq``      24 x 340           6 fakeregfile_64x64
===========================  ==================  =================  ================================

A window bank fills less than a quarter of its 256x256 macro, because the
one-port wrapper maps every RAM of 65 to 256 words and more than 39 bits to
that macro. The 12 banks take 33,500 um2 of macro area.

Results
~~~~~~~

Every layout ran on commit ``088a598`` or ``2f06fe4``, whose encoder sources
are those of commit ``67a0962``.

==========  =========  ===============  =======  ======  ===========  ======================  ======================
Layout      Die (um)   Cell area (um2)  Cells    Macros  Nets routed  Slow setup / hold (ps)  Fast setup / hold (ps)
==========  =========  ===============  =======  ======  ===========  ======================  ======================
enc_host    100 x 100  2,686            22,051   0       21,427       +207.4 / +55.3          +671.7 / +14.7
enc_dma     150 x 150  5,133            18,303   14      17,209       +142.4 / +41.9          +678.5 / +17.4
enc_window  280 x 280  41,900           68,490   12      69,870       +84.9 / +28.7           +476.8 / +11.7
enc_intra   140 x 140  8,222            22,486   2       22,576       +658.4 / +31.7          +749.4 / +12.6
enc_decide  210 x 210  14,607           118,230  0       116,891      +181.4 / +54.2          +603.5 / +16.6
enc_tq      180 x 180  10,426           71,209   6       75,187       +568.3 / +68.9          +707.6 / +2.7
enc_coder   130 x 130  4,598            23,265   9       21,569       +256.7 / +41.3          +638.7 / +11.1
==========  =========  ===============  =======  ======  ===========  ======================  ======================

Every layout routes every net with no router DRC violation and meets setup
and hold at both corners. The worst slow-corner setup path of ``enc_window``
runs from the input ``fetch_win_pos`` to the output ``fetch_win_present``,
through the window, and keeps 84.9 ps of the 40 % of the period that the two
port budgets leave it.

The figures come from ``make pnr PNR_UNIT=enc_<unit>``, and
``tools/logs/pnr_enc_<unit>.txt`` keeps an excerpt of each run.

Equivalence
~~~~~~~~~~~

``make equiv PNR_UNIT=enc_<unit>`` proves every encoder layout equal to its
RTL, with exit 0. The references of all layouts but ``enc_tq`` hold x
values. The reference writer builds a register that an ``if`` and an
exclusive ``else if`` load, with no final ``else``, as a parallel select
whose default is x, behind the register's enable, and mode decision's
reference also holds an x at an index. The proof takes each x as free, so
the netlist must agree with the reference whatever the x holds, and a pass
shows that no x reaches a compared register or output.

===========  ==========================  ==========
Layout       Result                      Proof time
===========  ==========================  ==========
enc_host     equivalent, x values free   7 s
enc_dma      equivalent, x values free   13 s
enc_window   equivalent, x values free   41 s
enc_intra    equivalent, x values free   19 s
enc_decide   equivalent, x values free   54 s
enc_tq       equivalent, no x            26 s
enc_coder    equivalent, x values free   17 s
===========  ==========================  ==========