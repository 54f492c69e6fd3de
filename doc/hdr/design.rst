HDR block design
================

The HDR block is built from eight units around one pixel pipeline. The host
port holds the registers, the frame queue and the curve banks. Frame control
takes frames from the queue, starts the DMA streams and issues one slot per
cycle into the pipeline. The read DMA fills four stream buffers, and the
pipeline (merge, tone, window, denoise) turns each slot into at most one
output pixel, which the write DMA packs into rows and the statistics unit
counts. The units meet through the interfaces of ``rtl/hdr`` and share the
types of ``sqb_hdr_pkg``.

Host port
---------

The host port is three modules. ``sqb_hdr_regs`` holds the AXI4-Lite slave,
every register of the specification's map and the push checks. The two-entry
frame queue, the push status, the control pulses, the interrupts and the
captured error and done count are in ``sqb_frame_queue`` of ``rtl/common``,
which the encoder's register block uses too. ``sqb_hdr_curves`` holds both
curve banks in flops (2,288 bits a bank) and drives the ``curve`` interface
with the bank that ``cfg.frame.bank`` names. The curve storage has no reset,
and only the request and read pipeline flags of ``sqb_hdr_curves`` are reset.

Register pipeline
~~~~~~~~~~~~~~~~~

The slave takes one write and one read at a time. Address and data are
accepted in either order and held until the response completes, so
``awready``, ``wready`` and ``arready`` are low while an access of their
channel is open. The decode of the address is registered before the access
takes effect, and the read data is registered from the read mux.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Access
     - Cycles from the last address or data handshake to the response
   * - Register write, curve write
     - 3 (hold, decode, commit)
   * - Register read
     - 3 (hold, decode, select)
   * - Curve read
     - 6 (hold, decode, request, three cycles in the curves)

A write and a read are independent, so a write may commit while a read waits
for its curve data. Writes have priority on ``table_bus``, and a curve read
waits one cycle when both meet.

Push and queue
~~~~~~~~~~~~~~

The six frame checks (width to stride) are evaluated on the staging
registers every cycle and registered. Only the full check and the priority
of the registered results are evaluated at the push. A push commits at least
three cycles after the last staging write, so the registered results always
belong to the staged frame. An accepted push copies the frame registers and
the global settings into the queue entry in its commit cycle.

The queue holds two ``frame_t`` entries in flops, with the oldest at
``entry[0]`` (the queue core's ``entries[0]``). ``queue.valid`` is high while the level is not 0, and
``queue.frame`` is ``entry[0]``, which is undefined while ``queue.valid`` is
low. A take (``queue.valid && queue.ready``) and a push in one cycle see the
level before the take.

Frame control interface
~~~~~~~~~~~~~~~~~~~~~~~

The host port relies on frame control for these rules.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Signal
     - Rule
   * - ``ctl.run_valid``, ``ctl.run_bank``
     - High, with the frame's bank, from the cycle after the take until the
       frame completes or its teardown ends. The bank guard covers a queued
       frame up to and including the cycle of its take, so a gap after the
       take would let a curve write into the bank of a starting frame.
   * - ``ctl.done``, ``ctl.done_id``
     - One-cycle pulse at completion. It sets ``FRAME_DONE`` and updates
       ``DONE_STATUS`` in the same cycle.
   * - ``ctl.error``, ``ctl.error_stream``, ``ctl.error_resp``,
       ``ctl.error_id``
     - One-cycle pulse when the error teardown ends, with the first error's
       stream, response and frame id. ``ERR_STATUS`` is captured and
       ``FRAME_ERROR`` is set in that cycle, so ``ERR_STATUS`` changes only
       at the end of the teardown.
   * - ``ctl.abort_done``
     - One-cycle pulse. It empties the queue, including a frame pushed in
       the same cycle, and sets ``ABORT_DONE``.
   * - ``ctl.abort``, ``ctl.resume``
     - One-cycle pulses in the cycle after the ``CTRL`` write commits.
       ``resume`` is not raised when the same write sets ``ABORT``.
   * - ``ctl.perf_*``
     - Read live when a counter register is read.

Curve banks
~~~~~~~~~~~

``table_bus`` carries one request a cycle, with no back-pressure. The
register block sends only listed offsets, and only writes into a bank that no
running or queued frame names, so ``sqb_hdr_curves`` decodes without checks.
A write lands one cycle after its request. A read returns ``rsp_valid`` with
the formatted word three cycles after its request, and writes return no
response. Weight and motion knots are clamped on the write from their field
bits (``[8:0]`` to 256, ``[6:0]`` to 64), and bits outside the fields are
dropped.

``cfg.frame.bank`` selects the bank of the ``curve`` outputs through one
multiplexer level from the storage flops. It must be stable while a frame
runs.

Frame control
-------------

Frame control (``sqb_hdr_ctrl``) runs one frame at a time. It takes the
queue head, starts both DMA sides, issues one slot per cycle into the merge
unit, and ends the frame on completion or after a teardown.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - State
     - Meaning
   * - Idle
     - No frame runs. The queue head is taken (``queue.ready`` for one
       cycle) when ``ctl.enable`` is set, the block is neither halted nor
       aborting, no abort is requested in that cycle, and ``rd.idle`` and
       ``wr.idle`` are both high.
   * - Run
     - The frame is held in ``cfg.frame``. ``cfg.start``, ``rd.start`` and
       ``wr.start`` pulse in the cycle after the take, and slots are issued
       until the last one. The frame completes on ``wr.done``.
   * - Teardown
     - Entered on ``rd.error``, ``wr.error`` or ``ctl.abort`` while the
       frame runs. No slot is issued, and ``rd.stop`` and ``wr.stop`` are
       held high until the frame ends.

``cfg.active``, ``ctl.busy`` and ``ctl.run_valid`` are high in Run and
Teardown, from the cycle after the take until the cycle before the end
pulse. ``ctl.run_bank`` is the bank of ``cfg.frame``.

Issue
~~~~~

The raster position (x, y) of the next slot is held in registers together
with its flags: a flush column (x at least W), a flush row (y at least H),
the last column and the last row. The flags of the following slot are
set from one increment and one equality compare against W or H, so the issue
decision reads only registers and the stream valid signals. A slot is issued
when these hold:

* every used stream has a pixel (E0, E1 with two or more exposures, E2 with
  three, REF with ``REF_ENABLE``), or the slot is a flush slot;
* a credit is free, if the slot starts an output beat.

A slot at x and y of 2 or more with ``(x - 2) mod 8 = 0`` starts an output
beat. A pixel slot pulses ``take`` on every used stream in its issue cycle.
``slot.valid``, ``slot.pos`` and ``slot.sample`` are registered and follow
one cycle later, with 0 in the samples of unused streams and of flush slots.
Issue sustains one slot per cycle while inputs and credits allow.

Credits
~~~~~~~

The credit counter is set to ``OUT_BEATS`` (64) at the take. A slot that
starts an output beat takes one credit, and each ``wr.credit`` pulse returns
one. A return counts from the cycle after its pulse. Rows 0 and 1 emit no
output and take no credit, so a frame of any width fills the line buffers
before it needs a credit.

Completion and frame gap
~~~~~~~~~~~~~~~~~~~~~~~~

The frame completes in the cycle of ``wr.done``. ``ctl.done`` pulses in the
next cycle with ``ctl.done_id``, and a queued frame can be taken in that same
cycle, so its ``rd.start`` comes 2 cycles after ``wr.done`` when both DMA
sides are idle by then. Each cycle that ``rd.idle`` or ``wr.idle`` stays low
after ``wr.done`` delays the start by one, within the 32 cycles that the
frame gap allows.

Teardown
~~~~~~~~

The first error of the frame is captured, and on errors of both sides in
one cycle the read stream is taken. An abort may be requested before the
teardown, during it, or in the cycle of the error. The teardown ends in the
first cycle in which ``rd.idle`` and ``wr.idle`` are high and at least
``PIPE_DRAIN`` (64) cycles have passed since the last issued slot. In the
next cycle:

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Cause
     - Pulses
     - Halted
   * - Error
     - ``ctl.error``
     - set
   * - Abort
     - ``ctl.abort_done``
     - clear
   * - Error and abort
     - ``ctl.error`` and ``ctl.abort_done``
     - clear

An error that arrives during an abort teardown is captured in the same way.
``ctl.error_stream``, ``ctl.error_resp`` and ``ctl.error_id`` are valid with
the ``ctl.error`` pulse and hold until the next frame captures an error.

An abort while idle or halted pulses ``ctl.abort_done`` in the next cycle
and clears the halt. An abort in the cycle in which the frame completes
lets the frame complete, and ``ctl.done`` and ``ctl.abort_done`` pulse
together. ``ctl.aborting`` is high from the cycle after the request through
the ``ctl.abort_done`` pulse, so no frame is taken in the cycle in which the
host port empties the queue. ``ctl.resume`` clears the halt in the next
cycle. Abort and resume together act as an abort. Frame control takes
``ctl.abort`` and ``ctl.resume`` as one-cycle pulses, and the host port
empties the queue at the end of the ``ctl.abort_done`` cycle.

Performance counters
~~~~~~~~~~~~~~~~~~~~

The counters are cleared at the take and count while the frame runs or is
torn down. ``PERF_CYCLES`` thus equals the cycles from ``cfg.start`` to the
end pulse. A wait counter counts a cycle in Run in which slots remain and the
next slot cannot issue for its reason: a pixel slot for each used stream
without a pixel, and a slot that starts a beat for a missing credit. Both
kinds can count in one cycle.

DMA
---

The DMA is the block's only AXI4 master. The read side (``sqb_hdr_dma_rd``)
fetches the rows of E0, E1, E2 and REF into one ``sqb_hdr_stream`` buffer
each, and the write side (``sqb_hdr_dma_wr``) packs output pixels into beats
and writes the output rows and the statistics record. Both sides share the
port, with one ID, so reads return in order and writes complete in order.

Buffers
~~~~~~~

Each buffer is a ``sqb_ram_fifo`` of 64 rows with its bypass on (see RAM
FIFO in Snoqualmie-BNN design). It keeps its entries in 64x64 register files
side by side and reads three of them ahead into flops. Its reads are decided
from registered counts, so neither the pixel take of a stream nor
``m_axi_wready`` reaches the RAM's read enable, and its head passes one beat
per cycle. A stream beat holds at least two pixels of a row, so it leaves at
most every other cycle, and the W channel takes one OUT beat per cycle. A
beat written into an empty buffer shows in the next cycle, and any beat shows
within three cycles of its write once the beats ahead of it have left.

The FIFO could hold 67 beats, but the read side and the credits keep each
buffer at 64 or fewer, so a beat is never refused. The bound checkers assert
this, and ``sqb_ram_fifo_chk`` is bound to every buffer in the DMA and
top-level tests.

.. list-table::
   :header-rows: 1
   :widths: 20 15 15 50

   * - Buffer
     - Entries
     - Bits
     - Contents
   * - Stream (one per read stream)
     - 64
     - 128
     - Beats of the stream's rows in order. The unpacker hands out one
       12-bit pixel a cycle from the head beat.
   * - OUT
     - 64
     - 144
     - Output beats with their byte strobes, then the record's 17 beats.

The unpacker steps through the eight pixels of the head beat and pops the
beat after its last pixel, or after the row's last pixel when the width is not
a multiple of eight, so the extra pixels of a row's last beat are dropped.
``px.valid`` is low from a stop until the next ``rd.start``. A start drops
the beats that a stopped frame left in the buffer before the new frame's
first beat is shown, so ``rd.start`` needs no empty buffer.

The packer places pixel x in lane ``x % 8`` of the beat under assembly, with
bits 15:12 zero, and sets the two strobes of that lane. The beat goes to the
OUT buffer after lane 7 or after the row's last pixel, so a partial beat
carries the strobes of its live pixels only. After the frame's last output
beat the buffer takes the record from the statistics unit, one beat per
handshake.

Row walk
~~~~~~~~

Both DMA sides split their rows into bursts with one module,
``sqb_hdr_dma_walk``. The read side has one instance for each stream and the
write side has one. A load sets the base, the stride, the beats of a row and
the row count. The walk then keeps the address of the next burst, the address
of the current row, the beats left in the row and the rows left. Each burst
holds at most 16 beats and ends at the row end or at a 4 KiB boundary,
whichever comes first.

The size of the next burst is registered in the cycle after a load or a step,
from the walk's own flops, and ``ready`` is high from the following cycle
until the next step. A step (the side's grant) moves the address past the
burst, or to the next row (row address plus stride) after the row's last
burst. The step on the last burst of the last row ends the walk, unless a
load in the same cycle starts a new one. ``sqb_hdr_dma_walk_chk`` asserts the
burst limits, that a burst is cut short only by the row or the page end, that
the beats of each row add up to the row and that rows lie one stride apart.

Read bursts
~~~~~~~~~~~

Each stream walks its rows from its base in its own row walk, loaded at
``rd.start`` with ``ceil(W / 8)`` beats a row and H rows. A stream whose
exposure or reference the frame does not use is loaded idle. The room check
of a stream's next burst is registered in the cycle after the walk's size is
ready, so one stream requests at most every third cycle.

A stream may request a burst only when its buffer can hold every beat of it.
The read side keeps a count for each stream of the beats requested and not
yet popped by the unpacker, and requests a burst only while this count plus
the burst's beats is at most 64. A returning beat therefore always finds room,
and ``m_axi_rready`` stays high.

Among the streams that may request, the one with the fewest beats requested
in the frame goes first, and ties go to the lower stream number. The order is
compared in registers, one cycle behind the counts. A burst is issued when the
address register is free and the tag FIFO has room. The tag FIFO holds the
stream and length of up to eight outstanding bursts and routes each R beat to
its stream, so at most eight reads are outstanding. At 0.5 beats per output
pixel and about 150 cycles of latency, about 75 beats are in flight, which
eight bursts of 16 beats cover.

Bursts end at the row end, so rows under 128 pixels give bursts under 16
beats, and eight outstanding bursts then cover fewer beats than the latency
needs. The unit test measures these read rates with all four streams taken
together, 120 cycles of read latency and 30 % R stalls:

.. list-table::
   :header-rows: 1
   :widths: 30 30

   * - Width (pixels)
     - Pixels per cycle
   * - 640
     - 1.00
   * - 128
     - 1.00
   * - 64
     - 0.95
   * - 32
     - 0.53

Write bursts
~~~~~~~~~~~~

The write side walks the output rows in its row walk, loaded at ``wr.start``,
and the step on the last output burst loads the record as one row of 17 beats
at ``STATS_BASE``, which splits into bursts of 16 and 1 beats. A burst can be
issued from the cycle in which the walk's size is ready, and only when all of
its beats are in the OUT buffer. A beat counts towards a burst two cycles after it
is written, so a burst sends it four cycles after the write at the earliest,
at least a cycle after the buffer can show it, and ``m_axi_wvalid`` never drops
inside a burst. W beats follow the order of the addresses through a FIFO of
burst lengths, and up to eight bursts may wait for their responses.

Credits
~~~~~~~

``wr.credit`` pulses once for each output beat sent on W, and never for a
record beat. Frame control starts each frame with 64 credits and takes one
for each slot that starts an output beat. A beat under assembly and the beats
in the buffer together never exceed 64, so the buffer cannot overflow.

``wr.done`` pulses once, two cycles after the response of the frame's last
burst (the record's second burst), and only if the frame saw no error and no
stop.

Errors and teardown
~~~~~~~~~~~~~~~~~~~

The first SLVERR or DECERR of a frame on either side pulses ``rd.error`` or
``wr.error`` once, with the stream (E0 to REF for reads, OUT or STATS for
writes) and the response. From that cycle the side issues no new burst, as it
does after ``rd.stop`` or ``wr.stop``.

After a stop or an error the read side keeps ``m_axi_rready`` high and drops
every returning beat, returning its reserved room to the stream. ``rd.idle``
is high when no read is outstanding and no beat is on its way to a buffer.

The write side completes the bursts whose addresses are already out, with
their real data, drops later pixels and record beats, and then drops the beats
left in the OUT buffer that no burst took. No credit is returned for dropped
beats, and no record is written. A stop that comes after the record's first
burst is issued lets that burst complete, so stop the write side before the
record if no part of it may reach memory. ``wr.idle`` is high when every
issued burst has its response and the OUT buffer is empty, so it can come a
few cycles after the last response of a stopped frame.

An error response on a burst that completes after a stop is still reported,
if it is the frame's first, so frame control decides whether an error during
an abort counts.

Both sides take the frame from ``cfg.frame`` in the cycle of their start
pulse, so ``cfg.frame`` must hold the new frame in that cycle. Pixels are
taken and output pixels accepted from the following cycle.

Merge
-----

The merge unit (``sqb_hdr_merge``) turns each slot into a 20-bit linear
value in 17 cycles. An input stage subtracts the black level of the pixel's
colour channel, flags saturated samples and produces the sample counts for
the statistics unit one cycle after the slot. Two merge stages of eight
cycles each follow, built from one module (``sqb_hdr_merge_stage``). The
first merges E0 with E1, and the second merges that result with E2, which
reaches it with E1 and the E1 saturation flag through an eight-cycle delay.
``cfg.frame.ratio[0]`` is taken as ``E1_RATIO`` and ``cfg.frame.ratio[1]`` as
``E2_RATIO``.

The unit works from its own copy of the frame settings it uses (CFA phase,
exposure count, both ratios, black levels, saturation and dark levels), which
follows ``cfg.frame`` one cycle late. Every multiply therefore starts at a
register of the unit. The copy is correct because ``cfg.frame`` holds still
while a frame runs and no slot arrives in the cycle of ``cfg.start``.

.. list-table::
   :header-rows: 1
   :widths: 10 50 40

   * - Cycle
     - Work in a merge stage
     - Result width
   * - 1
     - ``v_s`` times each byte of ``r_s``, and the weight and ghost knots of
       ``v_l`` registered
     - 20 bits each
   * - 2
     - ``S``, joined and rounded, and the step between the knots
     - 20 bits
   * - 3
     - ``D = L - S``, and the step times the fraction
     - 21 bits, signed
   * - 4
     - ``|D|``, and both curve values rounded
     - 20 bits
   * - 5
     - ``ghost(v_l)`` times each byte of ``r_l``, and ``weight(v_l) * D`` in
       two parts
     - 20 bits each, 23 and 17 bits
   * - 6
     - ``ghost(v_l) * r_l`` and ``weight(v_l) * D``, each joined
     - 28 bits, 31 bits signed
   * - 7
     - ``w * D``, picked by the rules in order
     - 31 bits, signed
   * - 8
     - ``M``, rounded
     - 20 bits

Every multiply is at most 12 by 8 bits, or 10 by 13 bits for the high part of
the weight product, and no path passes through two. The high part of
``weight(v_l) * D`` takes the upper 13 bits of ``D``, signed, and the low part
its lower 8 bits, unsigned. The product with the curve weight is formed before
the rules run, because the other two outcomes (``w = 0`` and ``w = 256``) need
no multiply, so the rules only select a finished product.

The rounding adds are folded into the adds that follow them. ``S`` is formed
as ``({v_s * r_s[15:8], 0x80} + v_s * r_s[7:0]) >> 8``, so joining the two
bytes and rounding take one adder. ``M`` is formed as ``({S, 0x80} + w * D)
>>> 8``, which equals ``S + ((w * D + 128) >> 8)`` because the low byte of
``S << 8`` is zero. The curve interpolation (``sqb_hdr_interp``, shared with
the tone unit) adds the step product to ``{k[i], 0x80}`` in the same way.

A stage whose exposure is not used forces ``w = 256``, which returns ``L``
exactly, so both stages always run and the latency does not depend on the
exposure count. Flush slots and idle cycles enter with zero samples, so
their linear value and reference are 0. ``lin.reference`` is the REF sample
of the slot.

Tone
----

The tone unit (``sqb_hdr_tone``) maps the linear value to 12 bits in 5
cycles. The first stage finds the leading one, forms the 7-bit segment index
and the 8-bit fraction, and registers them. One barrel shift of the linear
value by the leading-one position gives both the two segment bits and the
fraction for every segment. The next four stages are the interpolation:
the two knots of the segment are selected from the 74 and registered, then
the step, the step times the fraction and the rounded sum each take one
cycle. A flush slot gives ``current = 0``. ``tone.reference`` is
``lin.reference`` delayed with the pixel.

Window
------

The window (``sqb_hdr_window``) turns the slot stream into the nine
same-colour taps of the pixel two rows and two columns back. For a slot at
(x, y) it assembles column x from rows y-4 and y-2, read from the line
buffers, and row y from the slot itself, and shifts that column into a
register of five columns. Only the three same-colour rows of a column are
kept, because the two rows between them reach no tap. The difference
``|cur - ref|`` of each of the three cells is taken as the column enters, so
it is never stored in the line buffers. With ``REF_ENABLE`` clear, the
reference is forced to 0 at the input.

Line buffers
~~~~~~~~~~~~

The four line buffers are ``sqb_ram_1p`` arrays of ``LINE_WORDS`` words of
192 bits, each word holding eight ``{cur, ref}`` cells (a 256x256 macro in
the default build, a 64x256 macro in the 256-pixel build). Row y is written
into buffer ``y mod 4``, over row y-4, whose words are read before they are
overwritten. A slot makes at most one access to each buffer:

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Slot
     - Access
   * - Pixel at lane 7 (``x mod 8``), or the last pixel of the row
     - Write the gathered word ``x >> 3`` into buffer ``y mod 4``.
   * - Lane 0, with ``x + 8 < W``
     - Read word ``(x >> 3) + 1`` of row y-2 (from y = 2) and of row y-4
       (from y = 4).
   * - First flush slot of a row (x = W), up to y = H
     - Read word 0 of row y-1 (from y = 1) and of row y-3 (from y = 3) for
       the next row.

Every access is made in the cycle after its slot, and writes never fall on
lane 0 or a flush slot. One-port macros therefore see at most one access per
cycle, and a read never meets a write, whatever gaps frame control leaves
between slots. Read data waits in a next-word register until the slot at
lane 0 of that word moves it into a shift register, which presents one cell
per slot. Rows above the frame are never read, so a frame never sees the
lines of the frame before it, and nothing needs clearing at ``cfg.start``.
The cells of a partial last word past column W-1 are written but never
selected.

Mirrors
~~~~~~~

Row mirrors are applied to each column as it enters, and column mirrors to
each output from the five columns. With cx = x-2 and cy = y-2 the centre:

.. list-table::
   :header-rows: 1
   :widths: 30 25 45

   * - Tap
     - Normally
     - At the edges
   * - Top (row cy-2)
     - row y-4
     - row y at y = 2, row y-2 at y = 3
   * - Bottom (row cy+2)
     - row y
     - row y-2 at y = H, row y-4 at y = H+1
   * - Left (column cx-2)
     - column x-4
     - column x at x = 2, column x-2 at x = 3
   * - Right (column cx+2)
     - column x
     - column x-2 at x = W, column x-4 at x = W+1

The flush slots and flush rows carry no data of their own. Their column and
row are only ever replaced by a mirror.

Pipeline
~~~~~~~~

Counting from the cycle in which ``tone.valid`` is high:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Work
   * - 0
     - Line buffer requests, gather lane, mirror and edge flags.
   * - 1
     - Line buffer access.
   * - 2
     - Read data into the next-word registers. Cell selection and row
       mirror.
   * - 3
     - Differences. The column shifts into the window.
   * - 4
     - Column mirror. Output registered.

``win.valid`` follows ``tone.valid`` by 5 cycles for every slot at x >= 2 and
y >= 2, with position (x-2, y-2). Slots at x < 2 or y < 2 emit nothing.
Every stage moves only on a valid slot, so the window keeps its place when
issue pauses. ``cfg.start`` clears the valid flags, and the bound checker
asserts that no slot is in flight then.

Denoise
-------

The denoise unit (``sqb_hdr_denoise``) computes the output pixel from the
nine taps with the integer steps of the specification. It has no state
besides its pipeline, and ``out.valid`` follows ``win.valid`` by 14 cycles
with the position carried along, so an output pixel leaves 19 cycles after
its slot enters the window.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - 1
     - Sigma and inverse sigma knots ``i`` and ``i+1`` registered (``i =
       c >> 7``). Motion sums of three taps. Tap deltas ``t_j - c``.
   * - 2
     - Knot steps. Motion metric m. Tap distances ``|t_j - c|``.
   * - 3
     - Interpolation products (step times the 7-bit fraction). The inverse
       sigma step takes two, with the low 4 and the high 3 bits of the
       fraction.
   * - 4
     - Inverse sigma, rounded, from its knot and both partial products.
       Sigma numerator ``num_sigma(c)``, unrounded.
   * - 5
     - Partial products of ``m * inv_sigma`` with the low and the high byte
       of inv_sigma. ``SIGMA_K * num_sigma``, with K taken from a register
       that copies the frame settings every cycle.
   * - 6
     - Sum of the two partial products. Inclusion of each tap (the centre
       always).
   * - 7
     - n saturated to 4,095. Count, and sums of three included taps.
   * - 8
     - Motion knots registered (``i = n >> 8``). Filter sum. Reciprocal of
       the count.
   * - 9
     - Motion knot step. Partial products of ``sum * RECIP[count]`` with the
       low and the high byte of the reciprocal.
   * - 10
     - Alpha product. Sum of the two partial products and 16,384, shifted to
       sf.
   * - 11
     - alpha rounded, or 64 with ``REF_ENABLE`` clear. ``sf - r``.
   * - 12
     - ``alpha * (sf - r)``.
   * - 13
     - ``r * 64 + 32`` added to the product in one sum.
   * - 14
     - Shift by 6 and clamp to 0 to 4,095. Output registered.

No path through a stage passes more than one multiply or one add or compare
of up to 32 bits. The two 16x16 products, ``m * inv_sigma`` and ``sum *
RECIP[count]``, do not fit one stage at the slow corner, so each is formed
as two 16x8 partial products in one stage and added in the next. The 17x8
signed interpolation product of inverse sigma leaves too little margin in
one stage, so it is also split, over the fraction, and its two partial
products are added to the knot in stage 4. The threshold product of 8x19
bits, the sigma interpolation product and the blend product take one stage
each. The rounding constant of sf overlaps both partial products, so it
enters their sum as a third operand. That sum, and the inverse sigma sum of
three, cost one row of carry-save adders ahead of the carry chain. The
motion path takes its extra stage in the cycle in which alpha would
otherwise wait for sf, and the filter path rounds in the same stage as it
adds, so neither split adds to the latency.

The interpolation rounding constant ``2^(F-1)`` and the blend constant 32
sit below the shifted knot and reference values, so they are joined by
concatenation and cost no adder. The filtered value sf never exceeds 4,095,
because ``count * RECIP[count]`` is at most 32,770. While alpha is at most
64, the blend lies between r and sf, so the final clamp acts only on the
data of empty pipeline slots, and you will find its two branches covered
only by those.

Statistics
----------

The statistics unit (``sqb_hdr_stats``) keeps the 64 bins in flops. An
output pixel takes two cycles to count. The first registers its bin, and
the second reads the bin's count. The incremented count is written at the
end of the second cycle. When the next pixel falls in the same bin, it takes
the incremented count from the write stage instead of the histogram, which
still holds the old one, so runs of equal bins at one pixel per cycle are
counted exactly. The pixel count is kept in the write stage, so it always
equals the sum of the bins. The saturated and dark counters add the count
interface's flags directly.

``cfg.start`` clears the bins, the counters and any record in progress, so
a record that was not taken by the next frame start is dropped. When the
pixel at ``(W - 1, H - 1)`` has been written, the unit presents the record on
the statistics interface. The first beat is valid 4 cycles after that
pixel's ``out.valid``. Each beat is held in a register until ``ready`` takes
it, and ``last`` marks beat 16.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Beat
     - Content, from bit 0 up
   * - 0 to 15
     - Bins ``4k`` to ``4k + 3``, 32 bits each.
   * - 16
     - ``FRAME_ID`` zero-extended to 32 bits, saturated count, dark count,
       pixel count.

Formal proofs
-------------

``make formal`` (``BLOCK=hdr``) proves five properties of the architecture
in SymbiYosys on the ``MAX_WIDTH`` 16 build, with the harnesses of
``dv/tests/hdr/formal``. The DMA buffer RAMs return free data there, since no
property depends on pixel values. Each property is also a concurrent
assertion in a bound checker, so it runs in every simulation.

.. list-table::
   :header-rows: 1
   :widths: 30 35 20 15

   * - Property
     - Proof
     - Result
     - Checker
   * - No read of frame n + 1 starts before the last write response of
       frame n, and done follows the last response
     - Frame control with the write DMA as free inputs that keep the write
       DMA's frame rules. A second proof shows the write DMA keeps them: idle
       and done only with no burst open, done and addresses only inside a
       frame.
     - both proved, no depth bound
     - ``a_start_responses``, ``a_read_start_write_start``,
       ``a_done_responses``
   * - No read request of frame n + 1 before the response of frame n's
       last write burst (rows and record), and no write request outside its
       frame, at the memory port
     - Frame control with the read and the write DMA (``sqb_hdr_order``),
       with free queue frames, host controls, output pixels, record beats and
       memory handshakes
     - proved, no depth bound
     - ``a_read_after_writes``, ``a_writes_in_frame``, ``a_take_quiet``
   * - Every write burst carries awlen + 1 beats, wlast on the last, in
       address order
     - Write DMA alone, free frames, pixels and memory handshakes, one burst
       followed at random
     - proved, no depth bound
     - ``a_wlast``, ``a_w_has_address``
   * - Each bin holds the output pixels that fell in it since the frame
       start, so the bins add up to the pixels counted
     - Statistics unit, one bin chosen at random
     - proved, no depth bound. The sum itself is checked to depth 7 only.
     - ``a_bin_counts``, ``a_bins_add_up_pixels``
   * - No curve write lands in a bank that the running frame or a queued
       frame names
     - Register block, curve banks and frame control, free register port and
       DMA status
     - proved, no depth bound
     - ``a_bank_free``, ``a_bank_free_landing``

Two more proofs cover unit rules. Frame control alone, on the ``MAX_WIDTH``
256 build, keeps its output beats at or below 64, starts only with the write
side idle, pulses the three starts together, takes and issues only by its
rules, and keeps its slots inside the frame (``sqb_hdr_ctrl_rules``, proved
by induction). The statistics unit never reads a stale count for a bin that
is being written (``sqb_hdr_stats_read``, proved by induction).

The port ordering proof marks frame n + 1 from its take from the queue
(``queue.valid`` and ``queue.ready``) to its end pulse (``ctl.done``,
``ctl.error`` or ``ctl.abort_done``). Every write burst whose address was
accepted before the take belongs to an earlier frame, because write requests
only come inside their frame, and responses return in order, so the first
responses after the take close those bursts. The proof shows that
``m_axi_arvalid`` is never high while one of them is open and that no
request is pending at the take. The read part closes by induction, with the
write DMA's pending count tied to the bursts open on the port, and the write
part by PDR. The pixel pipeline is left out, so output pixels can reach the
write DMA at any time there, and a frame can complete with rows still
unread. That reads, too, stay inside their frame (``a_reads_in_frame``) is
therefore checked in simulation only. ``sqb_hdr_top_chk`` holds the four
assertions and is bound to the block top in every top-level test.
