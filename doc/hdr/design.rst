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

The merge unit (``sqb_hdr_merge``) turns each slot into a 20-bit linear
value in 17 cycles. An input stage subtracts the black level of the pixel's
colour channel, flags saturated samples and produces the sample counts for
the statistics unit one cycle after the slot. Two merge stages of eight
cycles each follow, built from one module (``sqb_hdr_merge_stage``). The
first merges E0 with E1, and the second merges that result with E2, which
reaches it with E1 and the E1 saturation flag through an eight-cycle delay.
``cfg.frame.ratio[0]`` is taken as ``E1_RATIO`` and ``cfg.frame.ratio[1]`` as
``E2_RATIO``. The unit copies the ratios and the stage enables into
registers, so the multipliers start from flops. The frame settings change
only between frames, while the pipeline is empty, so the copy is current for
every slot.

.. list-table::
   :header-rows: 1
   :widths: 10 50 40

   * - Cycle
     - Work in a merge stage
     - Result width
   * - 1
     - ``v_s`` times each byte of ``r_s``, and the weight and ghost knots of
       ``v_l`` registered
     - 2 x 20 bits
   * - 2
     - ``S``, the two partial products added and rounded, and the step
       between the knots
     - 20 bits
   * - 3
     - ``D = L - S``, and the step times the fraction
     - 21 bits, signed
   * - 4
     - ``|D|``, and both curve values rounded
     - 20 bits
   * - 5
     - ``ghost(v_l) * r_l``
     - 28 bits
   * - 6
     - weight by the rules in order
     - 9 bits
   * - 7
     - ``w * D``
     - 31 bits, signed
   * - 8
     - ``M``, rounded
     - 20 bits

The whole 12x16 product of cycle 1 did not fit the slow corner, so it is
split into two 12x8 products whose sum is formed with the rounding in cycle
2. The rounding adds are folded into the adds that follow them. ``M`` is
formed as ``({S, 0x80} + w * D) >>> 8``, which equals ``S + ((w * D + 128)
>> 8)`` because the low byte of ``S << 8`` is zero. The curve interpolation
(``sqb_hdr_interp``, shared with the tone unit) adds the step product to
``{k[i], 0x80}`` in the same way.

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

Denoise
-------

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
