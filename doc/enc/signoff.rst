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
the wrapper instantiates. Ports are timed against the virtual clock at
100 ps of latency.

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

The layouts of ``enc_host``, ``enc_dma`` and ``enc_coder`` ran on the RTL of
commit ``67a0962``. ``enc_intra`` ran on ``8c83f1e``, ``enc_decide`` on
``9f3726e``, and ``enc_tq`` and ``enc_window`` on ``53e332c``, and the
sources of these four units are the same at ``67a0962``.

==========  =========  ===============  =======  ======  ===========  ======================  ======================
Layout      Die (um)   Cell area (um2)  Cells    Macros  Nets routed  Slow setup / hold (ps)  Fast setup / hold (ps)
==========  =========  ===============  =======  ======  ===========  ======================  ======================
enc_host    100 x 100  2,696            22,215   0       21,591       +285.1 / +35.3          +676.9 / +8.9
enc_dma     150 x 150  5,689            24,392   14      23,298       -34.8 / +41.5           +577.5 / +18.2
enc_window  280 x 280  42,526           75,819   12      77,188       -53.3 / +64.5           +453.5 / +10.6
enc_intra   140 x 140  8,455            25,164   2       25,254       +670.1 / +32.2          +755.3 / +10.4
enc_decide  210 x 210  16,500           141,255  0       139,890      +154.8 / +50.3          +532.7 / +17.0
enc_tq      180 x 180  10,650           74,187   6       78,165       +524.5 / +75.4          +702.8 / +7.0
enc_coder   130 x 130  4,752            25,146   9       23,450       +249.7 / +43.3          +615.1 / +14.6
==========  =========  ===============  =======  ======  ===========  ======================  ======================

Every layout routes every net with no router DRC violation. Five of the
seven meet setup and hold at both corners. The window and the DMA miss setup
at the slow corner, both on input paths from the frame settings
(``frame_cfg``) that hold repair padded. The DMA misses by 34.8 ps at the
source fetcher's address register, and met (+112.7 ps) on its RTL before the
last change to the error responses of the two DMA units. The window misses
by 53.3 ps on two ends, at ``stride10`` in ``sqb_enc_refwin``. Its registers see 166 to 521 ps of clock
tree at the slow corner and 101 to 296 ps at the fast corner, far more than
the 100 ps of the port clock, so hold repair put 22 buffers on the worst of
these input paths, and about 22,000 hold buffers in all. Its register-to-register paths
meet with 71.8 ps to spare. A ``PORT_CLOCK_LATENCY`` in the floorplan files of
the two units, as the scratchpad has, should remove that padding, but was
not tried. The
run before commit ``e4b4584`` missed by 58.5 ps, from ``stride10`` through
the window top subtract to ``top_luma``, which that commit moved to a stage
of its own.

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
enc_host     equivalent, x values free   6 s
enc_dma      equivalent, x values free   6 s
enc_window   equivalent, x values free   75 s
enc_intra    equivalent, x values free   58 s
enc_decide   equivalent, x values free   94 s
enc_tq       equivalent, no x            59 s
enc_coder    equivalent, x values free   12 s
===========  ==========================  ==========
