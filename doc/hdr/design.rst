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

Frame control
-------------

DMA
---

Merge
-----

Tone
----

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
     - Interpolation products (step times the 7-bit fraction).
   * - 4
     - Inverse sigma, rounded. Sigma numerator ``num_sigma(c)``, unrounded.
   * - 5
     - ``m * inv_sigma`` and ``SIGMA_K * num_sigma``.
   * - 6
     - n saturated to 4,095. Inclusion of each tap (the centre always).
   * - 7
     - Motion knots registered (``i = n >> 8``). Count, and sums of three
       included taps.
   * - 8
     - Motion knot step. Filter sum. Reciprocal of the count.
   * - 9
     - Alpha product and ``sum * RECIP[count]``.
   * - 10
     - alpha rounded, or 64 with ``REF_ENABLE`` clear. sf rounded.
   * - 11
     - ``sf - r``.
   * - 12
     - ``alpha * (sf - r)``.
   * - 13
     - ``r * 64 + 32`` added to the product in one sum.
   * - 14
     - Shift by 6 and clamp to 0 to 4,095. Output registered.

Each stage holds at most one multiply of up to 16x16 bits or one add or
compare of up to 32 bits. The interpolation rounding constant ``2^(F-1)``
and the blend constant 32 sit below the shifted knot and reference values,
so they are joined by concatenation and cost no adder. The filtered value
sf never exceeds 4,095, because ``count * RECIP[count]`` is at most 32,770.
While alpha is at most 64, the blend lies between r and sf, so the final
clamp acts only on the data of empty pipeline slots, and you will find its
two branches covered only by those.

Statistics
----------
