Encoder block design
====================

The encoder block is built from eight units around a three-stage macroblock
pipeline. Fetch reads the source, the reference window and the side
information ahead of mode decision. Mode decision with intra prediction,
motion compensation and the transform unit chooses and reconstructs one MB at
a time, writes its reconstruction to the REC buffer and its header and levels
to one half of the coefficient buffer. The entropy coder codes the MB before
it from the other half, and the stream writer packs its codes into the stream
buffer, from which the write DMA writes the stream. The units meet through the
interfaces of ``rtl/enc`` and share the types of ``sqb_enc_pkg``.

.. list-table::
   :header-rows: 1
   :widths: 22 38 40

   * - Unit
     - Modules
     - Memories (default build)
   * - Host port
     - ``sqb_enc_regs``, ``sqb_enc_push_check``, ``sqb_frame_queue``
     - flops
   * - Frame control
     - ``sqb_enc_ctrl``
     - none
   * - DMA
     - ``sqb_enc_dma_rd``, ``sqb_enc_dma_wr``, ``sqb_enc_srcbuf``,
       ``sqb_enc_side``
     - source buffer 3 x 64 x 128 and REC buffer 3 x 64 x 128 (register
       files), side-information FIFO 64 x 128
   * - Reference window
     - ``sqb_enc_refwin``
     - 12 banks of 108 x 128 (one-port macros)
   * - Motion compensation
     - ``sqb_enc_mc``
     - none
   * - Intra prediction
     - ``sqb_enc_intra``, ``sqb_enc_intra_i4``
     - line store 128 x 307 (one-port macros)
   * - Mode decision
     - ``sqb_enc_decide``, ``sqb_enc_decide_cost``, ``sqb_enc_decide_intra``,
       ``sqb_enc_decide_final``, ``sqb_enc_decide_header``,
       ``sqb_enc_mvpred``, ``sqb_enc_satd``, ``sqb_enc_band``,
       ``sqb_enc_bitbound``
     - flops
   * - Transform and reconstruction
     - see below
     - none
   * - Entropy coder and stream writer
     - see below
     - see below

Host port
---------

``sqb_enc_regs`` holds the AXI4-Lite slave, every register of the
specification's map, the done record and the performance counters. The push
checks are in ``sqb_enc_push_check``. The two-entry frame queue, the push
status, the control pulses, the interrupts and the captured error are in
``sqb_frame_queue`` of ``rtl/common``, which the HDR block's register block
uses too. Like the other blocks it takes one write and one read at a time,
registers the address decode before a write takes effect, and registers the
read data from the read mux. A write to a read-only register or an unmapped
address completes with SLVERR.

The push checks are evaluated continuously on the staged frame (the queue
entry that a push would write) and registered. The REC and REF plane spans for the overlap check need the
product of a stride and the MB rows. The chroma span is half the luma span, so
only the REC and REF strides are multiplied, each as four products of a 16-bit
stride half and four bits of the MB rows, summed and shifted over a pipeline
of six stages. Every write of a frame register starts a settle count of seven
cycles, and a ``PUSH`` write is held in its commit cycle until the count has run out,
so that a push is always checked against the registers written before it.
The push status and the interrupt are therefore set before the write
response returns.

The queue is two entries of ``frame_cfg_t`` in flops, shifted towards the
head on a take. Frame control takes the head with ``queue.pop``. The done record is accumulated from the per-MB
results of mode decision (``stat`` interface) while a frame runs and copied to
the ``DONE_*`` registers in the cycle frame control reports the frame done.

Frame control
-------------

``sqb_enc_ctrl`` takes a frame from the queue when it is idle, enabled and
not halted, registers its settings for every unit (``frame.cfg``) and enters
its start state. ``frame.start`` is asserted for exactly that cycle and clears
the state of every unit on its closing edge. The units' flags still show the
previous frame in the start cycle, so frame control reads none of them there,
and it clears its own MB counts in that cycle. An abort in the start cycle
goes straight to teardown. ``frame.running`` and ``frame.stop`` come from
flops that are set together with the state, because they reach every unit.
From the next cycle, in RUN, frame control walks
the MBs in raster order and hands each to mode decision once every fetcher
reports its data present (``fetch_*.present``). The walk also forms each MB's
slice flags and neighbour availability: slices are whole MB rows, so only the
row above can lie in another slice.

The frame completes in two registered steps. First, frame control notes that
the entropy coder has taken the frame's last MB, that the stream writer has
handed its last beat to the write DMA and that no MB is in mode decision or
the coefficient buffer. From then on no beat or row can reach either DMA
direction, so their idle flags cannot fall back, and frame control samples
them only after this step. The frame completes in the cycle after both are
seen idle. ``FRAME_DONE`` is therefore set a few cycles after the last write
response, within the specification's limit of eight.

The first read or write error, or the stream writer's overflow, moves frame
control into teardown: ``frame.stop`` is held, no further MB is handed over,
mode decision and the entropy coder finish the MB they are on, the read DMA
discards the data of outstanding bursts, and the write DMA completes the
bursts it has issued. Teardown ends when all of them are idle, counted from
the second teardown cycle, when every unit has seen ``frame.stop``, and then
``FRAME_ERROR`` is set and the block halts. An abort runs the same teardown
and ends with ``ABORT_DONE``.

DMA
---

Reads
~~~~~

``sqb_enc_dma_rd`` serves three fetchers in fixed priority: the reference
window, the source buffer and the side information. Each fetcher raises a
request only when its destination has room for every beat, so ``rready`` is
tied high. A tag FIFO of 16 entries holds the destination of each
outstanding burst, since all reads use one ID and return in order. The first
error response of a frame is reported with the stream of its destination,
and from then on, and during a teardown, no request is issued and returned
data is dropped.

``sqb_enc_srcbuf`` fetches the source in groups of four MB columns, 16 luma
rows and 8 chroma rows of 64 bytes each (fewer bytes in the last group of a
row), into one of two slots. Rows at or past the height repeat the last row
by not advancing the row address. A slot is refilled once mode decision has
retired the last MB of the group it held. Mode decision reads the rows of the
MB it works on, and the data arrives two cycles after the request
(``SRC_LATENCY``).

``sqb_enc_side`` reads the side-information records in bursts of up to 16
beats, cut at 4 KiB pages, into a 64-beat FIFO, and hands one record to mode
decision at each MB handover (a zero record without side information).

Writes
~~~~~~

``sqb_enc_dma_wr`` holds the REC buffer, two slots of a four-MB group like
the source buffer. Mode decision writes an MB's 24 rows and commits it, and a
group is written out in 24 row bursts once its last MB is committed. The
stream is written in bursts of up to 16 beats from the stream writer's
buffer. A stream burst is issued only when all its beats are in the buffer
and not claimed by an earlier burst, or, at the frame's end, with the beats
that remain. REC and stream bursts alternate when both wait. A FIFO of the
issued bursts orders the W beats, and a second one attributes each write
response to its stream. After an error or a teardown the REC rows are
dropped, so that mode decision can finish its MB.

Reference window
----------------

``sqb_enc_refwin`` keeps the reference rows that the MB row's vectors can
reach in twelve strip banks of 16 columns, grouped in three sets of four. The
groups of an MB row are fetched in order into the sets in turn, so that the
next row's first group follows the current row's last in the next set. A set
is refilled when the MBs that need its group have retired: column ``mx``
releases group ``(mx - 6) / 4``, and the last column of a row releases the
rest of the row. An MB is ready when the group of column ``mx + 3`` (or the
last column) has landed. Only rows inside the coded frame are fetched.

A lookup clamps the run's columns and the row to the coded frame, reads the
three banks that hold the first clamped column and the two strips after it,
and selects each sample of the run. Lookups take four cycles
(``WIN_LATENCY``). The strip and sample selects read arrays that are padded
with zero rows to the full range of their index, so that no read can pass an
array end and the netlist has no free values there. The bank of a strip follows from the bank of the current
MB's own strip, which moves by one bank a column and starts each row at the
first bank of the set that row's first group landed in.

Motion compensation
-------------------

``sqb_enc_mc`` forms one prediction per command: 21 window rows of 21 luma
samples for a 16x16 luma prediction, or 9 rows of Cb and Cr pairs for the
8x8 chroma prediction. The six-tap filter runs horizontally on each row as it
arrives (pair sums, then the weighted sum), and a six-row history feeds the
vertical filter for the integer columns and for the horizontal half samples.
Rounding, clipping and the average of the phase's two neighbours follow in
their own stages, so a luma prediction row leaves every cycle once six rows
are in. A chroma command waits until the luma rows of earlier commands have
left the pipeline, so that the two kinds of rows never meet at the output.

Intra prediction
----------------

``sqb_enc_intra`` holds the line store (one entry a column: the bottom luma
and chroma rows, the vector, the bottom four I4x4 modes and the MB kind) and
the left neighbour in registers. At an MB start it reads the entries of B and
C, keeps the entry the previous MB read as its B as D (ENC-3), and then forms
the DC values and the plane parameters for the 16x16 and chroma predictors
over seven cycles before it reports the neighbours valid. The bottom row and
right column of each MB are taken from the reconstruction rows that mode
decision writes to the REC buffer, and the line store entry and the left
neighbour are written at the MB's commit.

16x16 and chroma predictions leave one row a cycle. A 4x4 block prediction
takes three cycles from its request, and requests for blocks can follow each
other every cycle. ``sqb_enc_intra_i4`` forms all nine modes from the 13
neighbour samples, with the last top sample substituted for an unavailable
top-right, and reports whether the mode's samples are available. The
neighbours of a block come from the reconstruction of the current MB that
the I4x4 loop writes back block by block.

Mode decision
-------------

``sqb_enc_decide`` takes an MB, loads its source (24 reads), its side record
and its neighbours, computes its QP, lambda, the median predictor and the
P_Skip vector (``sqb_enc_mvpred``), and lists its inter candidates. The
vector predictor takes three cycles. It then runs two evaluations side by
side:

* ``sqb_enc_decide_cost``: the inter candidates through motion compensation,
  each prediction row turned into differences, grouped into 4x4 blocks
  (``sqb_enc_band``) and summed by the first SATD unit (``sqb_enc_satd``),
* ``sqb_enc_decide_intra``: the I16x16 modes, then the I4x4 loop, on the
  second SATD unit and the transform unit.

The I4x4 loop requests the nine modes of a block on consecutive cycles, takes
their SATDs four cycles later, chooses, sends the block through the
transform unit and writes its reconstruction back to intra prediction, about
30 cycles a block. The best I16x16 mode is taken by comparing every pair of
mode SATDs at once, so the choice is one comparator deep.

A candidate's cost is its SATD plus lambda times the bits of its vector
difference. The vector cost runs over five stages from the drop count: the
differences from the predictor, their Exp-Golomb code numbers, the position
of each leading one, the bits, and the product with lambda. The costs are
read only at the choice, which comes at least 16 cycles after the drop
count, so the stages need no valid flags. The choice then takes the lowest
cost in the tie order, one comparison a cycle.

An intra winner first chooses its chroma mode on the first SATD unit. The
final pass (``sqb_enc_decide_final``) requests the winner's predictions again,
sends its luma and chroma blocks through the transform unit one a cycle and
collects the levels (to the coefficient buffer), the counts and the
reconstruction. ``sqb_enc_bitbound`` sums the bit bound of the rows as they
pass, and ``sqb_enc_decide_header`` makes the MB I_PCM when the bound exceeds
3,200 bits, and forms the kind, the coded block pattern and the header row.
Finally the MB's PCM rows and header row are written and committed, its 24
reconstruction rows are written to the REC buffer, and the line store, the
results and frame control are told.

The bit bound takes the longest code of each level over the suffix lengths
that it can reach as the maximum of a tree of pairs, with the lengths out of
reach masked to 0.

The bound checker of the candidate costs (``sqb_enc_decide_cost_chk``)
asserts that the vector costs have passed all stages when the choice reads
them, that the choice always finds a winner and finds exactly one kind, that
candidate and chroma requests are held until taken, and that the first SATD
unit returns only candidate and chroma tags.

Transform and reconstruction
----------------------------

The transform unit ``sqb_enc_tq`` turns residual blocks into quantized levels
and reconstructed samples. It is one pipeline that takes one 4x4 block a
cycle and serves both users of the mode decision unit: the I4x4 loop, which
sends a single block and waits for its reconstruction, and the final pass,
which streams the luma and chroma blocks of a whole MB. The unit holds no
frame state. Its only frame setting is ``frame.cfg.chroma_qp_offset``, and
``frame.stop`` has no effect on it, because a pass that has started always
completes.

The unit is built from these modules:

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Module
     - Function
   * - ``sqb_enc_tq``
     - Input register, chroma QP, DC groups, hold FIFO, level and
       reconstruction outputs, DC scaling
   * - ``sqb_enc_tq_fwd``
     - Forward 4x4 core transform or 4x4 Hadamard, rows then columns, two
       stages
   * - ``sqb_enc_tq_quant``
     - Magnitude and multiplier selection, carry-save multiply with the
       rounding offset, carry-propagate add, shift with clamp, four stages
   * - ``sqb_enc_tq_deq``
     - Dequantization of the chosen block, carry-save multiply with the
       shift by QP / 6, carry-propagate add, two stages
   * - ``sqb_enc_tq_inv``
     - Inverse 4x4 core transform or Hadamard, three stages
   * - ``sqb_enc_tq_pkg``
     - Widths, block shapes and the constant tables

Block port
~~~~~~~~~~

The mode decision unit drives ``sqb_enc_tq_if``. A block moves when
``in_valid`` and ``in_ready`` are both high. Every block of a pass carries
the same kind and luma QP, and ``in_last`` marks the last block of the pass.

.. list-table::
   :header-rows: 1
   :widths: 25 25 50

   * - Kind
     - Blocks
     - Rounding and DC
   * - ``TQ_I4``
     - any one of 0 to 15
     - intra, no separate DC
   * - ``TQ_INTER_LUMA``
     - 0 to 15
     - inter, no separate DC
   * - ``TQ_I16_LUMA``
     - 0 to 15
     - intra, luma DC group
   * - ``TQ_INTRA_CHROMA``
     - 16 to 23
     - intra, chroma DC group
   * - ``TQ_INTER_CHROMA``
     - 16 to 23
     - inter, chroma DC group

Blocks 16 to 19 are Cb and 20 to 23 are Cr, in raster order within each
8x8 component. The residual is source minus prediction in raster order as
9-bit two's complement values, and the prediction is the 8-bit sample that
the reconstruction adds back.

``in_ready`` is low during reset and in the first cycle after it, for one
cycle whenever a DC block enters the pipeline, and while a block would start
a DC group whose previous pass has not yet moved its last block into
reconstruction, which happens four cycles before that pass's ``rec_last``.
The last rule depends on ``in_kind``, so ``in_ready`` can change with it. A
refused block must stay offered unchanged until it is taken.

Outputs have no ready signal, and you must take every ``lvl`` and ``rec``
beat. The latencies below count from the cycle in which a block moved.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Output
     - Timing
   * - ``lvl`` row of a 4x4 block
     - 8 cycles, in input order
   * - ``rec`` of ``TQ_I4`` and ``TQ_INTER_LUMA``
     - 12 cycles, in input order
   * - Luma or chroma DC row
     - after the AC rows of its group, 11 cycles after the group's last
       block moved
   * - ``rec`` of a block with a DC group
     - after the group's DC values are known, in input order, in cycles that
       no ``TQ_I4`` or ``TQ_INTER_LUMA`` block uses

``rec_last`` marks the reconstruction of the last block of a pass. By then
every ``lvl`` beat of that pass has been sent. An I16x16 MB whose sixteen
luma and eight chroma blocks are sent back to back returns its last
reconstruction about 60 cycles after its first block moved, and an inter MB
about 50 cycles.

Levels leave as coefficient buffer rows: ``COEF_ROW_LUMA`` plus the block
number for luma, ``COEF_ROW_CB`` or ``COEF_ROW_CR`` plus the chroma block,
``COEF_ROW_LUMA_DC`` and ``COEF_ROW_CHROMA_DC``. Scan position k sits in
``lvl_data[16*k+:16]``. Luma rows and the luma DC row are in zig-zag order
(ITU-T H.264, Table 8-13), and position 0 of an I16x16 or chroma AC row
holds 0. The chroma DC row holds the Cb levels in positions 0 to 3 and the
Cr levels in positions 4 to 7, each in raster order of its 2x2 matrix.
``lvl_count`` is the number of nonzero levels of the row, which for the
chroma DC row covers Cb and Cr together. The coded block pattern follows
from the counts, so the unit does not form it.

Pipeline
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Stage
     - Work
   * - Input
     - chroma QP, group counts, or a DC block from a group
   * - Forward rows, columns
     - core transform, Hadamard for the luma DC, pass for the chroma DC
   * - Magnitude
     - absolute value, halving for the luma DC, multiplier and rounding
       index
   * - Multiply
     - partial products and the rounding offset through a tree of 3:2
       compressors into a sum and a carry word
   * - Add
     - sum plus carry
   * - Shift
     - shift by ``qbits``, clamp to 2,063, sign
   * - Dequantize, multiply
     - level shifted by QP / 6 times the scale as a sum and a carry word,
       or the DC value placed at position 0
   * - Dequantize, add
     - sum plus carry
   * - Inverse rows, columns
     - core transform, Hadamard for the luma DC, pass for the chroma DC
   * - Reconstruct
     - ``(h + 32) >> 6`` plus prediction, clipped to 0 to 255

QP / 6, QP % 6 and the chroma QP of ITU-T H.264, Table 8-15, come from
constant tables padded to 64 entries, so no divider is needed. The chroma
QP is taken at ``clip(QP + chroma_qp_offset, 0, 51)`` as the block enters.
The multiplier, scale and rounding tables are padded to powers of two with
rows that a legal QP never reads.

The quantizer keeps the product and the rounding offset in carry-save form
and adds them in the next stage, because a full 16x14 multiply with its
carry-propagate add does not fit one cycle at the slow corner. The
dequantizer is split the same way: the level is shifted by QP / 6 before the
multiply, and the partial products are reduced to a sum and a carry word
whose add follows in the next stage. The inverse core takes its halved odd inputs prepared one stage earlier, so that
no mode select sits in front of its adders.

DC groups
~~~~~~~~~

The DC coefficient of every block of an I16x16 or chroma pass is written
into a group register as it leaves the forward transform. Luma DCs are
placed by block position (ITU-T H.264, 6.4.3), so the DC matrix is spatial.
When the group's last block leaves the forward transform, the unit requests
a DC block, which takes the input register in the next free cycle while
``in_ready`` is low. The luma DC block passes the forward core as a
Hadamard. The chroma DC block is formed by the 2x2 transforms of Cb and Cr
on its way into the input register and passes the core unchanged. Both then
use the shared quantizer with their own multiplier, offset and shift.

AC blocks of a group are held in a 24-entry FIFO (``sqb_ram_fifo``) with
their levels and prediction. The DC block runs through the inverse core as
a Hadamard (luma) or after a 2x2 transform (chroma) and then through three
scaling stages: the multiply by the level scale with the rounding term in
carry-save form, the carry-propagate add, and the shift. The scaled DC values release the held blocks of their group, which
enter the inverse path in every cycle that carries no live block. A live
block (``TQ_I4``, ``TQ_INTER_LUMA`` or a DC block) never waits, which keeps
the I4x4 latency fixed. The choice between the live and the held block is
made by a register (the quantizer's ``out_live``) ahead of the dequantizer.
Level scales come from registers that are loaded with the block (in the
quantizer's output stage and beside the hold register), so no table lookup
sits ahead of the multiplier.

A group closes when its last block is taken and opens again when its last
held block leaves the FIFO. While it is closed, ``in_ready`` refuses a block
of the same group, so a group register and the DC values are never
overwritten before use, and the FIFO never holds more than one luma and one
chroma group.

Ranges
~~~~~~

Residuals of up to 255 in magnitude give forward coefficients within 18
bits. Levels are clamped to 2,063 in magnitude, which only the DC groups
reach at low QP. Dequantized coefficients and DC values are carried in 18
bits and the inverse core in 21 bits. The standard's limit of 16 bits for
the dequantized values holds for every residual of this range, and the
checker asserts it for the DC values.

Verification
~~~~~~~~~~~~

The unit testbench (``dv/tests/enc/unit/tq``) drives the unit through a
harness with flat ports and compares every row, count and reconstruction
with a Python reference of the integer formulas of ITU-T H.264, clauses
8.5.6 to 8.5.12, and the forward rules of the specification. It runs every
QP from 0 to 51, intra and inter rounding, every kind of pass, random
chroma QP offsets, uniform and noise residuals, and residuals of plus and
minus 255, checkerboards and stripes, which reach the level clamp. It checks
the latencies of rows and live blocks exactly, the order of DC rows and
held blocks, back-to-back passes that stall on a closed group, idle gaps,
and a reset in the middle of a pass followed by a block offered in the
first cycle after it. The bound checker (``sqb_enc_tq_chk``) asserts the
block handshake, the legal kinds, blocks and QPs, the output latencies, the
level bound, the DC value range and that the hold FIFO never refuses a
block. ``make test`` runs the tests on the simulator, and ``make
test-verilator`` on Verilator.

Entropy coder and stream writer
-------------------------------

The last stage of the MB pipeline is two units. ``sqb_enc_cavlc`` takes each
MB from the coefficient buffer and turns it into the syntax elements of the
MB layer and its residual blocks, one code of up to 32 bits a cycle.
``sqb_enc_stream`` adds the start code, the NAL header and the slice header,
packs the codes into bytes, inserts the emulation prevention bytes and hands
16-byte beats to the write DMA through a stream buffer. The code tables
(ITU-T Recommendation H.264, Tables 9-4, 9-5 and 9-7 to 9-10) and the
Exp-Golomb functions are in ``sqb_enc_vlc_pkg``. The file lists are
``rtl/enc/cavlc.f`` and ``rtl/enc/stream.f``.

Coefficient buffer
~~~~~~~~~~~~~~~~~~

The buffer belongs to the coder. It has two halves of 32 rows of 256 bits in
four 64x64 register files, and mode decision writes one half while the coder
reads the other. A row holds sixteen 16-bit levels in scan order, level ``i``
in bits ``16*i+15`` to ``16*i``.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Row
     - Contents
   * - 0
     - The MB header, ``coef_header_t`` of ``sqb_enc_pkg``.
   * - 1 to 16
     - Luma 4x4 blocks in ``luma4x4BlkIdx`` order. For I16x16 they are the AC
       blocks and level 0 is ignored.
   * - 17
     - The I16x16 luma DC block.
   * - 18 to 21, 22 to 25
     - The Cb and Cr AC blocks in block order. Level 0 is ignored.
   * - 26
     - Chroma DC, Cb in levels 0 to 3 and Cr in levels 4 to 7.
   * - 1 to 12 (I_PCM)
     - The 384 samples, 32 a row, sample ``k`` of a row in bits ``8*k+7`` to
       ``8*k``: luma in raster order in rows 1 to 8, then Cb in rows 9 and
       10 and Cr in rows 11 and 12.

Mode decision writes the rows of an MB with ``coef.wr_valid`` and then
pulses ``coef.commit``. It can start an MB only while ``coef.space`` is high,
which means that a half is free. The coder pulses ``coef.taken`` when it has
sent the MB's last code, and ``coef.taken_last`` with it for the frame's last
MB. Every MB passes through the buffer, P_Skip included. The rows of blocks
that the coded block pattern leaves out are not read, so they need not be
written.

The header's ``luma_counts`` and ``chroma_counts`` give the nonzero levels of
each luma block and chroma AC block. For I16x16 they count the AC levels
only. The coder takes the neighbour counts from them rather than from its
own scan, so that the table of a block is known before the block is
scanned. Counts of blocks that the coded block pattern leaves out are taken
as 0, those of an I_PCM MB as 16 and those of a P_Skip MB as 0. The bound
checker asserts that the count of every block that is read equals its
nonzero levels.

Macroblock layer
~~~~~~~~~~~~~~~~

The coder reads the header row and then steps through the MB layer, one
element a cycle. The residual rows are read and scanned while the header
elements go out, so the blocks follow the header without a gap.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Element
     - When it is sent
   * - ``BITS_SLICE_START``
     - Before the first MB of a slice, with ``first_mb`` set to its address.
       The coder also resets ``QP_pred`` to the frame QP and the skip run.
   * - ``mb_skip_run``
     - Before every coded MB of a P slice, and after the last MB of a slice
       that ends in P_Skip MBs.
   * - ``mb_type`` to ``mb_qp_delta``
     - As the specification's MB layer lists them. ``mb_qp_delta`` is
       ``QP - QP_pred`` wrapped into -26 to 25, and ``QP_pred`` becomes the
       MB's QP only when the delta is sent.
   * - ``BITS_ALIGN`` and 96 codes of 32 bits
     - The I_PCM alignment bits and samples, four samples a code.
   * - Residual blocks
     - From the block coder, in the standard's order.
   * - ``BITS_SLICE_END``, ``BITS_FRAME_END``
     - After the last MB of a slice and of the frame.
   * - End of MB
     - A ``BITS_CODE`` of length 0 with ``mb_end`` set, the last item of
       every MB, P_Skip included. ``coef.taken`` pulses as it is accepted.

Codes are right-aligned and every bit above ``length`` is 0. The codes go
out through a two-entry FIFO, so ``bits.valid`` and the code come from
flops. ``stat.wait_stream`` is high in every cycle in which a code waits for
``bits.ready``. This includes the cycles in which the packer is busy with
the bytes of a long code, not only those in which the stream buffer is full.

Residual blocks
~~~~~~~~~~~~~~~

``sqb_enc_cavlc_block`` codes one block in two steps. The scan takes the
highest remaining nonzero level in each cycle and stores its position, its
magnitude and its level code (with the first-level offset already applied)
in one of two entry sets, and counts the trailing ones as it goes. The emit
step then sends ``coeff_token``, the trailing one signs as one code, one
level a cycle with the suffix length adapting after each level,
``total_zeros`` and one ``run_before`` a cycle. A block takes one scan cycle
per nonzero level (one for an empty block), and the next block scans while
the previous one is sent. The emit step reads each entry into registers a
cycle before it is coded, with the entry set taken from its own register.
The step therefore idles for one cycle between two blocks, and a block whose
scan still runs when it is reached sends its first code one cycle after the
scan closes. A level of magnitude up to 2,063 is coded with
``level_prefix`` at most 15, and the checker asserts that every level that
reaches the block coder is within that clamp.

The table of ``coeff_token`` is chosen by nC from the left and upper blocks,
in ``sqb_enc_cavlc_counts``. Neighbours inside the MB come from the header
counts. Across the left MB edge the coder keeps the right column of the
previous MB in registers, and across the upper edge it keeps the bottom row
of each MB column in a store of 128 entries of 40 bits (four luma counts and
two counts of each chroma component), in two 64-entry register files. ``avail_a`` and ``avail_b`` of
the header say whether those MBs are available. The coder counts the MB
column itself from the frame width, because every MB of the frame passes
through it in raster order.

Stream writer
~~~~~~~~~~~~~

On ``BITS_SLICE_START`` the writer waits until its accumulator is empty,
then sends the start code, the NAL header byte and the slice header fields
from ``frame.cfg``, one field a cycle. ``idr_pic_id`` can need 33 bits, so
its leading zeros go out as a separate code. The coder's codes follow.

The packer holds up to 64 bits, most significant first, and takes a code
while it holds at most 32. It hands on one byte a cycle. The emulation
prevention stage writes a 03 before any byte of 00 to 03 that follows two
zero bytes of the NAL payload. The five bytes of the start code and the NAL
header are marked so that they are neither escaped nor counted as zeros.
``BITS_ALIGN`` pads with zero bits and ``BITS_SLICE_END`` with a 1 and zero
bits to the byte boundary.

The beat assembler collects 16 bytes, byte ``k`` of a beat in lane ``k``, and
holds a full beat until the next byte or the frame end, so that the frame's
last beat always carries ``beat_last``. ``BITS_FRAME_END`` pushes the last
beat with strobes on its live bytes and sets ``out.final_beat``.
``out.flushed`` rises once that beat has left the stream buffer. Both stay
set until the next ``frame.start``. ``stat.stream_bytes`` counts every byte
written.

The stream buffer is a ``sqb_ram_fifo`` of 64 beats in two register files
and three beats at its head, so ``out.level`` can reach 67. When the buffer
is full the writer stops taking codes, and the coder stalls inside its MB.

Overflow, stop and reset
~~~~~~~~~~~~~~~~~~~~~~~~

The writer never writes a byte past ``OUT_SIZE``. When a byte would pass
it, the bytes before it go out as the last beat, ``out.overflow`` is set
until the next ``frame.start``, and ``stat.stream_bytes`` stays at
``OUT_SIZE``. From then on, and while ``frame.stop`` is high, the writer
drops every code and holds ``bits.ready`` high, so the coder can always
finish its MB. While ``frame.stop`` is high the coder finishes the MB it has
started, then releases every committed MB without coding it, each with a
``coef.taken`` pulse and without ``coef.taken_last``. Frame control must
keep ``frame.stop`` high until every committed MB has been taken, and start
the next frame only then. Beats of a stopped
frame that are still in the stream buffer are dropped at the next
``frame.start``, and ``out.level`` reads 0 until they are gone.

``rst_n`` resets the control state of both units. ``coef.space`` and
``bits.ready`` are low while ``rst_n`` is low, and the buffers' contents are
not reset.

Verification
~~~~~~~~~~~~

The unit testbenches (``dv/tests/enc/unit/cavlc`` and ``stream``, entries
``enc_cavlc`` and ``enc_stream`` of ``make test``) compare the units with a
CAVLC and slice writer in the coder's test folder, written from the
standard. That writer is itself checked against FFmpeg's H.264 decoder
(entry ``enc_cavlc_writer``): frames of coded MBs between I_PCM MBs must
decode without error and give back every I_PCM sample, and a length planted
wrong in its ``coeff_token`` table must be caught.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Test
     - What it covers
   * - ``test_random_frames``
     - IDR, I and P frames of random MBs of every kind, slices of 0 to 3
       rows, random QPs, gaps in the writes and random ``bits.ready``.
   * - ``test_table_sweep``
     - Every ``coeff_token`` entry of the five nC classes, every
       ``total_zeros`` and ``run_before`` entry, and levels at every suffix
       length with and without the escape. The test fails if an entry was
       not reached.
   * - ``test_long_skip_runs``, ``test_qp_delta_wrap``
     - Skip runs across and at the end of slices, and ``mb_qp_delta`` around
       its wrap.
   * - ``test_stop_releases_every_mb``, ``test_reset_in_mid_frame``
     - A stop with MBs waiting, a reset in mid-frame, and a frame that starts
       after each.
   * - ``test_emulation_prevention``
     - Zero runs that end at every bit offset in IDR, I and P slices.
   * - ``test_decoder_reads_the_stream``
     - Three frames through the writer, decoded by FFmpeg's decoder.
   * - ``test_overflow_at_every_offset``
     - ``OUT_SIZE`` at each of the 16 bytes of the last beat, and a stream of
       exactly ``OUT_SIZE`` bytes.
   * - ``test_full_buffer_and_stop``
     - A full stream buffer that stalls the codes, then a stop that drains
       them.
   * - ``test_frames_decode`` (entry ``enc_entropy``)
     - Both units together, from coefficient rows to beats: IDR, I and P
       frames equal to the writer's bytes and decoded by FFmpeg's decoder.

The bound checkers (``dv/tests/enc/checkers``) assert the handshakes, the
exactly-once and in-order release of MBs, the header counts, the level
clamp, the byte count, the ``OUT_SIZE`` limit and the emulation prevention
rules in every test. ``make formal BLOCK=enc`` runs the proofs of
``dv/tests/enc/formal``:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Proof
     - Result sought
   * - ``sqb_enc_stream`` ``bytes``
     - Unbounded (k-induction) with a four-beat buffer and any ``OUT_SIZE``
       above 0: after each start code no 00 00 00, 00 00 01 or 00 00 02, every
       00 00 03 followed by a byte of at most 03, the byte count equal to the
       bytes written, and never more than ``OUT_SIZE`` bytes.
   * - ``sqb_enc_cavlc`` ``once``
     - Unbounded: every committed MB is taken exactly once and no more than
       two are held.
   * - ``sqb_enc_cavlc`` ``order_bmc``
     - Bounded, 16 cycles from reset: MBs are coded in the order they were
       committed. MBs in this proof carry no residual, so the block coder is
       idle.
   * - ``cover`` tasks
     - An inserted prevention byte, an overflow, three coded MBs and a
       release under stop are reachable.
