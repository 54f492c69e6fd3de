Encoder block design
====================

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
the previous one is sent. A level of magnitude up to 2,063 is coded with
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
beat with strobes on its live bytes and sets ``out.flushed``, which stays set
until the next ``frame.start``. ``stat.stream_bytes`` counts every byte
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
