Encoder block design
====================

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
     - Dequantization of one block, combinational, instantiated twice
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
reconstruction, which happens three cycles before that pass's ``rec_last``.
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
     - 11 cycles, in input order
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
   * - Dequantize
     - level times the scale, shifted by QP / 6, or the DC value placed at
       position 0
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
inverse core takes its halved odd inputs prepared one stage earlier, so that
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
scaling stages: the multiply by the level scale, the rounding add, and the
shift. The scaled DC values release the held blocks of their group, which
enter the inverse path in every cycle that carries no live block. A live
block (``TQ_I4``, ``TQ_INTER_LUMA`` or a DC block) never waits, which keeps
the I4x4 latency fixed. Both candidates are dequantized before the choice
between them, to keep that choice off the multiply.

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
