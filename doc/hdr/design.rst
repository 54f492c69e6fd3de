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

The host port is two modules. ``sqb_hdr_regs`` holds the AXI4-Lite slave,
every register of the specification's map, the push checks, the two-entry
frame queue and the interrupt logic. ``sqb_hdr_curves`` holds both curve
banks in flops (2,288 bits a bank) and drives the ``curve`` interface with the
bank that ``cfg.frame.bank`` names. The curve storage has no reset, and only
the request and read pipeline flags of ``sqb_hdr_curves`` are reset.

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
``entry[0]``. ``queue.valid`` is high while the level is not 0, and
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
