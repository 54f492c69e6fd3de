Encoder block design review
===========================

The encoder block's plan was reviewed against the requirements before design
work started, by a reviewer who had no part in it. The reviewer worked
concrete cases through the plan in ordinary operation, at limits, errors and
mode changes, and against the budgets. Each finding below is a case that
failed under the plan. The plan was then fixed, and the fixes are part of the
interface specification and the design.

Severity is serious where the case gives a wrong or non-conforming stream,
loses data or hangs the block, and minor where it misses a budget, leaves a
rule wrong in the plan's text or would let a check fail on correct output.
The last column names the tests that cover the case, by their path under
``dv/tests/enc`` and their test function. Each named test and proof exists
and runs in ``make test`` or ``make formal``, except the 640x360 throughput
tests of ENC-4 and the 640x360 case of ENC-8, which run in ``make test-all``
only.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test or run
   * - ENC-1
     - Colour bars at QP 0. The first magenta MB of row 0 predicts Cr 34
       where the source holds 222, so its chroma DC level is 2,406, which
       needs a ``level_prefix`` of 16 that Constrained Baseline forbids. An
       I4x4 MB of noise at QP 0 takes about 3,400 bits, over the 3,200-bit
       limit per MB. FFmpeg decodes both streams, so the decoder check alone
       would have passed them.
     - serious
     - Every level is clamped to 2,063. A conservative bound on each MB's
       CAVLC bits is added up in mode decision, and an MB whose bound
       exceeds 3,200 bits is coded I_PCM. The model asserts both profile
       limits on every MB that it codes.
     - ``model/test_enc_decode.py``: ``test_colour_bars_and_noise_at_qp0``.
       ``test_frames.py``: ``test_colour_bars_qp0``, ``test_noise_qp0``
       (stream and REC against the model, ``DONE_PCM`` nonzero).
   * - ENC-2
     - Deblocking on (idc 0). Frame 1's reads start within 64 cycles of
       frame 0's last write, so motion compensation uses the unfiltered
       reconstruction while a decoder predicts from the filtered one, and the
       two pictures drift apart from frame 1's first inter MB. A filter
       outside the block would also need per-MB QPs, types, nonzero flags and
       vectors that the block does not write.
     - serious
     - Every slice header carries ``disable_deblocking_filter_idc`` 1, and
       no register selects the filter.
     - ``model/test_enc_decode.py``: ``test_idr_p_i_p_frames`` (the
       decoder's pictures equal the model's reconstruction over four
       frames). ``test_frames.py``: ``test_idr_p_i_p``.
   * - ENC-3
     - 640x360 P frame, MB (39, 1). C lies outside the frame, so D = MB
       (38, 0) takes its place, but MB (38, 1) has already overwritten
       column 38 of the line store. With MB 38 intra, MB 39 at (0, 0) and MB
       78 at (8, 0), a decoder predicts (0, 0) and the block predicted
       (8, 0), so the vector difference and the P_Skip vector were wrong in
       the last column of every row from row 1 on.
     - serious
     - Neighbour D is the entry that MB ``mx - 1`` read as its B, kept in
       registers, and never a fresh read of the line store.
     - ``model/test_enc_decode.py``:
       ``test_last_column_with_intra_neighbour_d``. ``test_frames.py``:
       ``test_last_column_intra_d``.
   * - ENC-4
     - The I4x4 block chain (prediction, Hadamard, sum, choice, transform,
       quantization, inverse and reconstruction) takes 29 to 37 cycles at
       450 MHz, so sixteen blocks take 464 to 592 cycles against the 450
       budgeted, and a P MB about 880 cycles against the 1,000 target.
     - minor
     - The I4x4 loop is budgeted at 600 cycles, overlaps blocks whose
       neighbours are already reconstructed, and runs on its own hardware
       beside the inter and I16x16 evaluation, for about 700 cycles per MB
       in all.
     - ``test_perf.py``: ``test_throughput_i_frame``,
       ``test_throughput_p_frame`` (640x360 at QP 26, 120-cycle latency and
       30 % R stalls, at most 1,000 cycles per MB).
   * - ENC-5
     - The planned formal property "no ``00 00 0x`` with x at most 3" fails
       on a correct stream, because ``00 00 03`` is exactly what emulation
       prevention writes.
     - minor
     - The property is that the bytes of a slice after its start code hold
       no ``00 00 00``, ``00 00 01`` or ``00 00 02``, and that every ``00 00
       03`` among them is followed by a byte of at most 03.
     - ``formal/sqb_enc_stream.sby`` with the same property as concurrent
       SVA in ``checkers/sqb_enc_stream_chk.sv``.
       ``unit/stream/test_stream.py``: ``test_emulation_prevention``.
   * - ENC-6
     - An overflow or an AXI error while the stream buffer is full. The
       teardown waited for the entropy coder to reach an MB boundary, but no
       further stream burst was issued, so the coder never drained and the
       block hung.
     - minor
     - The entropy coder may stall inside an MB. After an error, an
       overflow or an abort the packer drops its bytes, so the coder reaches
       its MB boundary without waiting for buffer room.
     - ``test_errors.py``: ``test_overflow_buffer_full``,
       ``test_out_slverr_buffer_full`` (AW held until the stream buffer is
       full, then the error), ``test_abort_buffer_full``.
   * - ENC-7
     - Frame n overflows with frame n+1 queued. Firmware pushes n again
       behind n+1, which then runs against n's partial reconstruction.
     - minor
     - The specification has firmware abort, which empties the queue, and
       push frame n and frame n+1 again.
     - ``test_errors.py``: ``test_overflow_abort_push_again`` (both frames
       checked against the model after the second push).
   * - ENC-8
     - MB row 0 fetched 26 luma and 13 chroma rows before the REF plane
       bases, and the last MB row of 640x360 up to 27 rows past the coded
       height, which can draw DECERR or read another buffer.
     - minor
     - Fetch reads only rows inside the coded frame, and the lookup clamps
       coordinates as before.
     - ``test_frames.py``: ``test_reads_inside_planes`` (a memory model that
       answers DECERR outside the planes, 64x40 P frames with vectors at the
       window's reach) and ``test_long_reads_inside_planes`` (the same at
       640x360).
   * - ENC-9
     - Two 1080p30 streams at 1,000 cycles per MB need 490 M cycles a
       second, more than 450 MHz gives, so the claimed room for a second
       stream did not hold.
     - minor
     - The claim names a second stream of 640x360 at 30 frames a second
       (272 M cycles a second in all).
     - None, because the fix corrects a statement. The 1,000-cycle figure
       that it rests on is measured by ``test_perf.py``.

Checked and found to hold: the window's reach for the stated vector range
with the six-tap filter's extra samples, 432 beats per window group and 132
per MB, about 0.43 beats a cycle with 16 reads outstanding, a group landing
within two MB times in the ring of twelve banks, hidden row starts at
640x360, the memory sizes, the P_Skip and median vector rules,
``mb_qp_delta`` presence and wrap, the I4x4 mode fallback, skip runs without
look-ahead, the slice header fields for picture order count type 2, and the
1,838 cycles per MB that 1080p at 30 frames a second allows.
