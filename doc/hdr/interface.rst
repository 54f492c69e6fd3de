HDR block interface specification
=================================

The HDR block merges two or three raw exposures of a Bayer sensor into one
high-dynamic-range frame, compresses it to 12 bits with a tone curve, removes
noise with a motion-adaptive temporal filter and a spatial sigma filter, and
writes the result and the frame's exposure statistics to DRAM. It works
memory to memory. The sensor receiver has already written each exposure to
its own buffer, and the previous output frame serves as the temporal
reference.

You describe a frame in the frame registers and push it into a two-entry
queue. The block takes frames from the queue in order, reads their exposures
and reference row by row, and writes the output rows and a statistics record.
A frame-done interrupt tells you that a frame is complete in memory.

This page describes everything that can be seen at the ports and registers.
It is the reference for the transaction-level model and the tests. Where it
and the RTL disagree, this page decides which one is fixed.

Build parameters
----------------

.. list-table::
   :header-rows: 1
   :widths: 20 15 65

   * - Parameter
     - Default
     - Meaning
   * - ``MAX_WIDTH``
     - 2,048
     - Widest frame in pixels, set by the line buffers. A build with 256 is
       tested. ``CONFIG.MAX_WIDTH`` reports it.

Frame limits are a width of 16 to ``MAX_WIDTH`` and a height of 8 to 4,096,
both even.

Normal operation
----------------

A typical session looks like this:

1. After reset, read ``ID`` and ``CONFIG``. Write the curves of bank 0 and
   the global settings (black levels, saturation and dark levels, ``SIGMA_K``).
   Set ``INT_ENABLE`` and ``CTRL.ENABLE``.
2. For each frame, write the frame registers that changed and write 1 to
   ``PUSH``. Read ``PUSH_STATUS`` or wait for the push-refused interrupt to
   learn whether the push was accepted. The queue holds two frames besides the
   running one, so you can push frame n+1 while frame n runs.
3. On the frame-done interrupt, read ``INT_STATUS`` and write the value back
   to clear the bits that you read. ``DONE_STATUS`` names the last completed
   frame. Its output rows and statistics record are in memory.
4. To change curves while frames run, write the bank that no running or
   queued frame names and name it in the next frames' ``FRAME_MODE.BANK``.

The global settings and frame registers are copied into the queue entry at
the push, so you can write them for the next frame at any time.

Ports
-----

The block has one clock and one synchronous, active-low reset. Signal names
follow the AXI specification.

.. list-table::
   :header-rows: 1
   :widths: 28 12 60

   * - Port
     - Direction
     - Description
   * - ``clk``
     - in
     - Clock, 450 MHz in the reference flow.
   * - ``rst_n``
     - in
     - Synchronous reset, active low.
   * - ``s_axil_aw*``, ``s_axil_w*``, ``s_axil_b*``, ``s_axil_ar*``,
       ``s_axil_r*``
     - slave
     - AXI4-Lite register port, 16-bit byte address, 32-bit data.
       ``awprot`` and ``arprot`` are ignored.
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``, ``m_axi_ar*``, ``m_axi_r*``
     - master
     - AXI4 memory port, 32-bit address, 128-bit data, 4-bit ID.
   * - ``irq``
     - out
     - Level interrupt, ``|(INT_STATUS & INT_ENABLE)``.

The memory port issues INCR bursts of 1 to 16 beats of 16 bytes
(``AxSIZE`` 4) with ID 0, ``AxCACHE`` 0011, ``AxPROT`` 000 and ``AxLOCK`` 0.
A burst never crosses a 4 KiB boundary. Up to eight read bursts are
outstanding. ``m_axi_rid`` and ``m_axi_bid`` are ignored, because every
transfer uses one ID and responses return in order. ``m_axi_rready`` is high
whenever a read burst is outstanding, because a read burst is issued only
when its stream buffer has room for every beat. A write burst is issued only
when every beat of it is ready, so ``m_axi_wvalid`` never drops inside a
burst once its first beat is sent.

Reset
-----

``rst_n`` resets every register of this page to its reset value, empties the
frame queue, and returns every state machine to idle. The curves and the line
buffers are not reset and hold undefined values until you write them (the
curves) or a frame fills them (the line buffers). While ``rst_n`` is low, the
register port holds ``awready``, ``wready`` and ``arready`` low and
``bvalid`` and ``rvalid`` low, and the memory port drives ``awvalid``,
``wvalid`` and ``arvalid`` low.

An AXI master cannot abandon bursts in flight, so ``rst_n`` must also reset
the AXI interconnect and the slaves attached to the memory port, and the
master on the register port. A slave that keeps returning data or responses
of bursts issued before the reset would hand stale beats to the next frame.
The first access after reset may come in the first cycle in which ``rst_n``
is high.

Register port
-------------

The register port handles one write and one read at a time. A write and a
read that are in progress together may take effect in either order. Write
strobes are ignored, so every write writes the whole register. Use
word-aligned addresses, because the outcome of other addresses is not
specified. Accesses to addresses that the map does not list complete with
SLVERR, and read data is 0. Writes to read-only registers are ignored and
complete with OKAY. Bits that no field names read as 0 and ignore writes.

Register map
------------

.. list-table::
   :header-rows: 1
   :widths: 12 22 10 56

   * - Offset
     - Register
     - Access
     - Fields and meaning
   * - 0x000
     - ``ID``
     - RO
     - 0x5148_4452.
   * - 0x004
     - ``CONFIG``
     - RO
     - [12:0] ``MAX_WIDTH``. [23:16] ``STREAM_BEATS``, the beats of each
       read stream buffer (64).
   * - 0x008
     - ``CTRL``
     - RW
     - [0] ``ENABLE``: frames are taken from the queue while set. [1]
       ``ABORT``: write 1 to abort, reads 0. [2] ``RESUME``: write 1 to leave
       the halted state, reads 0. Reset 0. ``ABORT`` and ``RESUME`` share
       the register with ``ENABLE``, so write them with ``ENABLE`` set unless
       you mean to clear it.
   * - 0x00C
     - ``STATUS``
     - RO
     - [0] ``BUSY``: a frame is running or being torn down. [1] ``HALTED``:
       stopped after a frame error. [2] ``ABORTING``: an abort is in
       progress. [5:4] ``QUEUE_LEVEL``: frames waiting in the queue (0 to 2).
   * - 0x010
     - ``INT_STATUS``
     - W1C
     - [0] ``FRAME_DONE``. [1] ``FRAME_ERROR``. [2] ``PUSH_REFUSED``. [3]
       ``ABORT_DONE``. Write 1 to clear a bit. Reset 0.
   * - 0x014
     - ``INT_ENABLE``
     - RW
     - [3:0], one enable for each bit of ``INT_STATUS``. Reset 0.
   * - 0x018
     - ``PUSH``
     - WO
     - Write 1 to bit 0 to push the frame registers and global settings into
       the queue. A write with bit 0 clear does nothing. Reads 0.
   * - 0x01C
     - ``PUSH_STATUS``
     - RO
     - [3:0] ``REASON`` of the last push (0 accepted, see `Push checks`_).
       [31:16] ``FRAME_ID`` of that push. Reset 0.
   * - 0x020
     - ``ERR_STATUS``
     - RO
     - [2:0] ``STREAM`` of the first error of the last failed frame (0 E0,
       1 E1, 2 E2, 3 REF, 4 OUT, 5 STATS). [5:4] ``RESP`` (2 SLVERR, 3
       DECERR). [8] ``VALID``, set by the first frame error since reset.
       [31:16] ``FRAME_ID`` of the failed frame. Reset 0.
   * - 0x024
     - ``DONE_STATUS``
     - RO
     - [15:0] ``FRAME_ID`` of the last completed frame. [31:16] ``COUNT`` of
       completed frames since reset, modulo 65,536. Reset 0.
   * - 0x030
     - ``PERF_CYCLES``
     - RO
     - Cycles of the running or last frame (see `Performance counters`_).
       Reset 0.
   * - 0x034 to 0x040
     - ``PERF_WAIT_E0``, ``PERF_WAIT_E1``, ``PERF_WAIT_E2``,
       ``PERF_WAIT_REF``
     - RO
     - Cycles in which the next slot waited for a pixel of that stream.
       Reset 0.
   * - 0x044
     - ``PERF_WAIT_OUT``
     - RO
     - Cycles in which the next slot waited for an output credit. Reset 0.
   * - 0x100
     - ``FRAME_WIDTH``
     - RW
     - [12:0] width in pixels. Reset 0.
   * - 0x104
     - ``FRAME_HEIGHT``
     - RW
     - [12:0] height in rows. Reset 0.
   * - 0x108
     - ``FRAME_MODE``
     - RW
     - [1:0] ``CFA`` phase (0 RGGB, 1 GRBG, 2 GBRG, 3 BGGR). [6:4]
       ``EXPOSURES`` (1 to 3). [8] ``REF_ENABLE``. [12] ``BANK``, the curve
       bank of the frame. Reset 0.
   * - 0x10C
     - ``FRAME_ID``
     - RW
     - [15:0] identifier copied into the statistics record and the status
       registers. Reset 0.
   * - 0x110, 0x114
     - ``E0_BASE``, ``E0_STRIDE``
     - RW
     - Byte address of row 0 and byte distance between rows of the longest
       exposure. Reset 0.
   * - 0x118, 0x11C
     - ``E1_BASE``, ``E1_STRIDE``
     - RW
     - The same for E1. Reset 0.
   * - 0x120, 0x124
     - ``E2_BASE``, ``E2_STRIDE``
     - RW
     - The same for E2. Reset 0.
   * - 0x128, 0x12C
     - ``REF_BASE``, ``REF_STRIDE``
     - RW
     - The same for the reference frame. Reset 0.
   * - 0x130, 0x134
     - ``OUT_BASE``, ``OUT_STRIDE``
     - RW
     - The same for the output frame. Reset 0.
   * - 0x138
     - ``STATS_BASE``
     - RW
     - Byte address of the statistics record. Reset 0.
   * - 0x13C
     - ``E1_RATIO``
     - RW
     - [15:0] exposure ratio of E1 to E0, unsigned 8.8. Reset 0x100.
   * - 0x140
     - ``E2_RATIO``
     - RW
     - [15:0] exposure ratio of E2 to E0, unsigned 8.8. Reset 0x100.
   * - 0x200 to 0x20C
     - ``BLACK_R``, ``BLACK_GR``, ``BLACK_GB``, ``BLACK_B``
     - RW
     - [11:0] black level of each colour channel. Reset 0.
   * - 0x210
     - ``SAT_LEVEL``
     - RW
     - [11:0] a raw sample at or above this level is saturated. Reset 0xFFF.
   * - 0x214
     - ``DARK_LEVEL``
     - RW
     - [11:0] a raw sample of the shortest exposure at or below this level
       counts as dark. Reset 0.
   * - 0x218
     - ``SIGMA_K``
     - RW
     - [7:0] sigma filter factor K, unsigned 4.4. Reset 0x20 (2.0).
   * - 0x1000 to 0x1FFF
     - curve bank 0
     - RW
     - See `Curves`_.
   * - 0x2000 to 0x2FFF
     - curve bank 1
     - RW
     - See `Curves`_.

Frames
------

Frame registers
~~~~~~~~~~~~~~~

A frame uses one, two or three exposures (``FRAME_MODE.EXPOSURES``). E0 is
the longest. E1 and E2 are shorter, and their ratios to E0 are given in
``E1_RATIO`` and ``E2_RATIO``. With ``REF_ENABLE`` set the block reads the
reference frame and filters in time, and otherwise it reads no reference and
filters in space only. The block reads only the streams that the frame uses
(E0 and OUT always, E1 with two or three exposures, E2 with three, REF with
``REF_ENABLE``), and the registers of the other streams are neither checked
nor used. REF may be the OUT frame itself (same base and stride), and the
block then updates it in place. No other overlap of REF with OUT is allowed.

Push checks
~~~~~~~~~~~

A write of 1 to ``PUSH`` checks the frame registers at once. The push is
refused for the first reason in the table that applies. A refused push sets
``PUSH_STATUS.REASON`` and ``INT_STATUS.PUSH_REFUSED`` and changes neither
the queue nor the running frame. An accepted push sets ``REASON`` to 0.

.. list-table::
   :header-rows: 1
   :widths: 10 18 72

   * - Code
     - Reason
     - Check
   * - 1
     - ``FULL``
     - The queue already holds two frames.
   * - 2
     - ``WIDTH``
     - ``FRAME_WIDTH`` is odd, below 16 or above ``MAX_WIDTH``.
   * - 3
     - ``HEIGHT``
     - ``FRAME_HEIGHT`` is odd, below 8 or above 4,096.
   * - 4
     - ``EXPOSURES``
     - ``FRAME_MODE.EXPOSURES`` is 0 or above 3.
   * - 5
     - ``RATIO``
     - A used ratio (``E1_RATIO`` with two or three exposures, ``E2_RATIO``
       with three) is below 0x100 (1.0).
   * - 6
     - ``ALIGN``
     - A used base or stride is not a multiple of 16, or ``STATS_BASE`` is
       not a multiple of 512.
   * - 7
     - ``STRIDE``
     - A used stride is below ``2 * FRAME_WIDTH`` bytes.

Frame queue and ordering
~~~~~~~~~~~~~~~~~~~~~~~~

An accepted frame waits in the queue with its copy of the frame registers and
the global settings. While ``CTRL.ENABLE`` is set and the block is neither
halted nor aborting, frame control takes the oldest frame when no frame is
running. A frame runs until every write of its output rows and statistics
record has its response. It then completes: ``DONE_STATUS`` is updated and
``INT_STATUS.FRAME_DONE`` is set in the same cycle, so the frame is in memory
when you see the interrupt. Only then can the next frame start, and its
first read request follows within 32 cycles. A frame therefore can use the
previous frame's output as its reference.

Clearing ``CTRL.ENABLE`` stops frames from being taken. A running frame
completes.

Pixel formats in memory
-----------------------

Every frame in memory is RAW16: one 12-bit sample in bits 11:0 of a
little-endian 16-bit word, eight pixels per 16-byte beat, pixel x of row y at
``BASE + y * STRIDE + 2 * x``. Bits 15:12 are ignored on read and written as
0. A row of a width that is not a multiple of eight ends with a partial beat.
It is read whole and its extra pixels are dropped. It is written with the
byte strobes of its live pixels only, so the bytes past the last pixel of a
row are never written.

The statistics record is 17 beats (272 bytes) at ``STATS_BASE``:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bytes
     - Content
   * - 0 to 255
     - 64 histogram bins of 32 bits. Bin i counts the output pixels with
       ``pixel >> 6 == i``.
   * - 256 to 259
     - ``FRAME_ID`` in bits 15:0, bits 31:16 zero.
   * - 260 to 263
     - Count of E0 raw samples at or above ``SAT_LEVEL``.
   * - 264 to 267
     - Count of raw samples of the shortest exposure used (E0, E1 or E2) at
       or below ``DARK_LEVEL``.
   * - 268 to 271
     - Count of output pixels (``FRAME_WIDTH * FRAME_HEIGHT``).

Processing
----------

Every output pixel is computed from the inputs as follows. All arithmetic is
on integers. ``>>`` is an arithmetic shift, so it rounds towards minus
infinity on negative values.

Colour channels and black level
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The colour channel of pixel (x, y) is ``ch = 2 * ((y & 1) ^ CFA[1]) +
((x & 1) ^ CFA[0])``, with 0 R, 1 Gr, 2 Gb and 3 B, and ``black`` is the
matching ``BLACK_*`` register. For each exposure e used, with ``raw_e`` the
12-bit sample:

* ``v_e = max(raw_e - black, 0)``
* ``sat_e = (raw_e >= SAT_LEVEL)``

Curve interpolation
~~~~~~~~~~~~~~~~~~~

A curve of N knots ``k[0]`` to ``k[N-1]`` over a 12-bit input ``u`` has
segments of ``2^F`` inputs, with F = 8 for 17 knots and F = 7 for 33 knots.
With ``i = u >> F`` and ``f = u & (2^F - 1)``:

* ``num(u) = k[i] * 2^F + (k[i+1] - k[i]) * f``
* ``interp(u) = (num(u) + 2^(F-1)) >> F``

Merge
~~~~~

With one exposure the merged value is ``M = v_0``. Two exposures take stage
1, and three take stage 1 and then stage 2. Each stage merges a longer value
L with a shorter sample ``v_s`` of ratio ``r_s`` (8.8), using the longer
exposure's own sample ``v_l``, flag ``sat_l`` and ratio ``r_l``:

.. list-table::
   :header-rows: 1
   :widths: 14 20 20 16 15 15

   * - Stage
     - L
     - Shorter
     - Longer
     - ``r_s``
     - ``r_l``
   * - 1
     - ``v_0``
     - ``v_1``
     - ``v_0``, ``sat_0``
     - ``E1_RATIO``
     - 0x100
   * - 2
     - result of stage 1
     - ``v_2``
     - ``v_1``, ``sat_1``
     - ``E2_RATIO``
     - ``E1_RATIO``

A stage computes:

1. ``S = (v_s * r_s + 128) >> 8``, the shorter sample in E0 units.
2. ``D = L - S``.
3. The weight w, by these rules in order. If ``sat_l`` is set, ``w = 0`` and
   nothing else is tested, because a clipped sample is never right.
   Otherwise, if ``256 * |D| > ghost(v_l) * r_l``, ``w = 256``, so that a
   moving edge takes one exposure and not a double image. Otherwise ``w =
   weight(v_l)``. ``ghost`` and ``weight`` are ``interp`` of the ghost and
   merge weight curves.
4. ``M = S + ((w * D + 128) >> 8)``.

M lies between L and S, so it stays below 2^20.

Tone
~~~~

The 20-bit merged value x maps to the 12-bit value ``cur`` through the 74
knots of the tone curve. For x below 4, ``i = 0`` and ``f = x << 6``.
Otherwise, with p the position of the leading one of x (2 to 19), ``n =
(x >> (p - 2)) & 3`` and ``low = x & (2^(p-2) - 1)``:

* ``i = 4 * (p - 2) + 1 + n`` (1 to 72)
* ``f = low << (10 - p)`` for p up to 10, else ``f = low >> (p - 10)``

Then ``cur = k[i] + (((k[i+1] - k[i]) * f + 128) >> 8)``. Segment i thus
covers 4 inputs for i = 0 and ``2^(p-2)`` inputs above.

Window
~~~~~~

The reference pixel ``ref`` of (x, y) is the 12-bit REF sample, or 0 with
``REF_ENABLE`` clear. The nine same-colour taps of output pixel (x, y) are at
``(x + dx, y + dy)`` for dx and dy in {-2, 0, 2}. Tap j = 3 * (dy/2 + 1) +
(dx/2 + 1), so tap 4 is the centre. A tap outside the frame takes the
mirrored same-colour pixel: a column u below 0 becomes ``-u`` and one above
``W - 1`` becomes ``2 * (W - 1) - u``, and rows likewise with H. Each tap
has its ``cur`` value ``t_j`` and difference ``d_j = |cur - ref|`` at the tap
position. ``c = t_4`` and ``r`` is ``ref`` at the centre.

Denoise
~~~~~~~

The sigma and inverse sigma curves (33 knots, over c) and the motion curve
(17 knots) give:

1. Motion: ``m = d_0 + ... + d_8`` and ``n = min((m * interp_inv(c)) >> 8,
   4095)``, where ``interp_inv`` interpolates the inverse sigma knots.
2. Blend factor: ``alpha = interp_motion(n)`` (0 to 64) with ``REF_ENABLE``
   set, else ``alpha = 64``.
3. Sigma filter: tap j is included when ``|t_j - c| * 2^15 <= SIGMA_K *
   num_sigma(c)``, where ``num_sigma`` is ``num`` of the sigma knots (so the
   threshold is not rounded). The centre is always included. With ``count``
   the number of included taps (1 to 9) and ``sum`` their ``t_j``, ``sf =
   (sum * RECIP[count] + 16384) >> 15``, where RECIP is 32768, 16384, 10923,
   8192, 6554, 5461, 4681, 4096 and 3641 for count 1 to 9.
4. Output: ``out = clamp(r + ((alpha * (sf - r) + 32) >> 6), 0, 4095)``.

With ``REF_ENABLE`` clear, ``out = sf``.

Statistics
~~~~~~~~~~

The histogram, the counts and the pixel count of the record are gathered
over the whole frame as described in `Pixel formats in memory`_. The record
is written after the last output row, in two bursts of 16 beats and 1 beat.
After an error or an abort a record burst is issued only as `Errors, abort
and halt`_ allows, and every issued record burst completes, so a frame that
ends in an error or an abort can leave no record or a partly written one.

Model check tolerance
~~~~~~~~~~~~~~~~~~~~~

The transaction-level model computes exactly the integers above. The
independent check evaluates the same algorithm in double precision, with no
rounding except that w is a multiple of 1/256 and alpha a multiple of 1/64,
as the algorithm defines them, and compares in two stages. The float merge and
tone, from the raw samples, must match the model's ``cur`` within ``1 +
ceil(2 * s)`` codes, where s is the largest step per linear unit of the tone
curve (``|k[i+1] - k[i]|`` over the segment's width) among the segments that
the inputs ``x - 2`` to ``x + 2`` fall in. The float denoise, from the model's
``cur`` and ``ref`` values, must match the model's ``out`` within ``2 +
ceil(|sf - r| / 64)`` codes, with sf and r the model's values, which allows
one step of alpha.

The model lists every pixel where a decision falls within its worst-case
rounding band, and the tolerance is not required there:

* ghost, in either stage with ``sat_l`` clear: ``|256 * |D| - ghost(v_l) *
  r_l|`` is at most ``512 + r_l`` (the difference is up to two linear units from rounding S and L,
  and half a code of the ghost curve times ``r_l``);
* motion curve: the unrounded motion curve changes by more than 1 between
  ``min(u - b, 4095)`` and ``min(u + b, 4095)``, where u is n before its
  clamp to 4095 and ``b = 1 + m / 512`` (the inverse sigma is rounded by up
  to half a unit of 4.12, which moves n by up to ``m / 512``, and the shift
  drops up to 1);
* saturation, sigma-filter inclusion and tone segments: none, because the
  first two compare exact values and the tone curve is continuous, with the
  slopes of its segments in the tolerance.

On each test frame, listed pixels must stay under 10 % of the pixels.

Curves
------

Every curve exists in two banks, and each frame names one in
``FRAME_MODE.BANK``. Bank b sits at ``0x1000 * (b + 1)``. Each knot is one
32-bit word.

.. list-table::
   :header-rows: 1
   :widths: 18 22 10 50

   * - Offset in bank
     - Curve
     - Knots
     - Format
   * - 0x000 to 0x040
     - merge weight
     - 17
     - [8:0] weight in 1/256, 0 to 256. A value of 257 to 511 is stored
       as 256.
       Input ``v_l``.
   * - 0x080 to 0x0C0
     - ghost threshold
     - 17
     - [11:0] threshold in codes of the longer exposure. Input ``v_l``.
   * - 0x100 to 0x224
     - tone
     - 74
     - [11:0] output code. Input x.
   * - 0x300 to 0x380
     - sigma and inverse sigma
     - 33
     - [11:0] sigma, unsigned 8.4 codes. [31:16] inverse sigma, unsigned
       4.12. Input c. You program the two as a pair.
   * - 0x400 to 0x440
     - motion
     - 17
     - [6:0] alpha in 1/64, 0 to 64. A value of 65 to 127 is stored as
       64.
       Input n.

Other offsets in a bank complete with SLVERR. Curve reads are always
allowed. A write into a bank that the running frame or a queued frame names
completes with SLVERR and changes nothing, so no frame ever sees a
half-written curve. A frame names its bank from its push until it completes
or ends in an error or abort.

Errors, abort and halt
----------------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Condition
     - Action
   * - SLVERR or DECERR on any read or write burst
     - The frame stops issuing pixels. Outstanding read bursts complete and
       their data is dropped. Issued write bursts complete. Bursts can still
       be issued after the error response (at most one read burst, and write
       bursts, each of whose requests starts within 4 cycles of the
       response), and no other burst is. The first error is captured in
       ``ERR_STATUS``. When every outstanding burst has its last beat or
       response, ``INT_STATUS.FRAME_ERROR`` and ``STATUS.HALTED`` are set,
       and the queued frames are kept.
   * - ``CTRL.RESUME`` while halted
     - ``HALTED`` is cleared and the next queued frame, if any, starts. Its
       reference can be the failed frame's partly written output, so abort
       instead if you cannot accept that. ``RESUME`` while not halted is
       ignored.
   * - ``CTRL.ABORT`` while a frame runs
     - The frame is torn down as for an error, without ``ERR_STATUS`` or
       ``FRAME_ERROR``. The abort takes effect no later than the cycle of its
       write response, and bursts then follow the rule for an error response
       in that cycle. Then the queue is emptied and
       ``INT_STATUS.ABORT_DONE`` is set. ``STATUS.ABORTING`` is set from the
       write until then. An error response that arrives during the teardown
       is captured and reported as for an error in the cycle of the abort
       (see `Requests that meet`_).
   * - ``CTRL.ABORT`` while idle or halted
     - The queue is emptied, ``HALTED`` is cleared and ``ABORT_DONE`` is set.
   * - Refused push
     - See `Push checks`_.
   * - Write to a curve bank in use
     - SLVERR, no change.
   * - Register access to an unmapped address
     - SLVERR.

Interrupts
----------

``INT_STATUS`` bits are set by the events above whatever ``INT_ENABLE``
holds, and ``irq`` is high while any bit is set in both.

Performance counters
--------------------

The counters are cleared when a frame starts and count until it completes or
its teardown ends. They then hold their values until the next frame starts.
A slot is the unit of issue (see `Issue`_).

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Counter
     - Counts the cycles
   * - ``PERF_CYCLES``
     - of the frame, from its start to its completion or the end of its
       teardown.
   * - ``PERF_WAIT_E0`` to ``PERF_WAIT_REF``
     - in which the next slot needs a pixel and that stream has none.
   * - ``PERF_WAIT_OUT``
     - in which the next slot needs an output credit and none is free.

Issue
-----

Frame control issues one slot per cycle, either a pixel taken from every
stream that the frame uses or a flush cycle. A frame has ``H + 2`` rows of
``W + 2`` slots: each row ends with two flush cycles for the right mirror, and
two flush rows follow the last row for the bottom mirror. The slot at row y
and column x emits output pixel (x - 2, y - 2) when both are 2 or more. A
pixel is issued only when every used stream holds it, and a slot that emits
an output pixel starting a new output beat is issued only when the output
buffer has room for that beat. A stalled input or a full output therefore
stops issue, never the pixel pipeline. The throughput target is 0.95 output
pixels per cycle over a frame with three exposures and the reference on.

Requests that meet
------------------

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Requests
     - Outcome
   * - A push in the cycle in which frame control takes the oldest frame
     - The push sees the queue level before the take, so it is refused with
       ``FULL`` if the queue held two frames.
   * - A curve write into a bank that a queued frame names, in the cycle in
       which that frame starts
     - SLVERR, because the frame names the bank from its push.
   * - A curve write into the running frame's bank in the cycle in which the
       frame completes or its teardown ends
     - Either SLVERR with no change or OKAY with the write done. The order is
       free.
   * - ``CTRL.ABORT`` in the cycle in which a frame completes
     - The frame completes with ``FRAME_DONE``, and the abort then finds no
       frame running.
   * - ``CTRL.ABORT`` in the cycle of a burst error, or during an error
       teardown
     - The teardown completes, ``ERR_STATUS`` and ``FRAME_ERROR`` are set,
       then the queue is emptied and ``ABORT_DONE`` is set. The block is not
       halted.
   * - ``CTRL.ABORT`` and ``CTRL.RESUME`` in one write
     - The abort wins. The queue is emptied and the block is not halted.
   * - A push while ``ABORTING`` is set
     - Accepted or refused as usual, also in the cycle in which the abort
       completes. An accepted frame is emptied with the queue when the abort
       completes, although ``PUSH_STATUS`` shows it accepted, so push after
       ``ABORT_DONE``.
   * - A write of 1 to an ``INT_STATUS`` bit in the cycle in which the bit is
       set again
     - The bit stays set.
   * - Errors on two streams in the same cycle
     - The lower stream number is captured.
   * - A read of a performance counter while a frame runs
     - The live value.
