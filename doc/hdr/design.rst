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
cycle, so its ``rd.start`` comes 2 cycles after ``wr.done``.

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

Merge
-----

Tone
----

Window
------

Denoise
-------

Statistics
----------
