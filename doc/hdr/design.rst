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

The DMA is the block's only AXI4 master. The read side (``sqb_hdr_dma_rd``)
fetches the rows of E0, E1, E2 and REF into one ``sqb_hdr_stream`` buffer
each, and the write side (``sqb_hdr_dma_wr``) packs output pixels into beats
and writes the output rows and the statistics record. Both sides share the
port, with one ID, so reads return in order and writes complete in order.

Buffers
~~~~~~~

Each buffer is a 64-entry register file behind ``sqb_ram_2p`` with a
two-entry read-ahead head in flops, so a beat can leave in every cycle.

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

Read bursts
~~~~~~~~~~~

Each stream walks its rows from its base, adding the stride once per row, and
splits each row of ``ceil(W / 8)`` beats into bursts of at most 16 beats that
end at a 4 KiB boundary and at the row end. The size of a stream's next burst
is computed in the cycle after each burst, from registers.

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

Write bursts
~~~~~~~~~~~~

The write side walks the output rows like a read stream (16 beats, 4 KiB, row
end) and then the record as one row of 17 beats at ``STATS_BASE``, which
splits into bursts of 16 and 1 beats. A burst is issued only when all of its
beats are in the OUT buffer. A beat counts towards a burst two cycles after it
is written, once it can reach the buffer head, so ``m_axi_wvalid`` never drops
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
beats, and no record is written. ``wr.idle`` is high when every issued burst
has its response and the OUT buffer is empty, so it can come a few cycles
after the last response of a stopped frame.

Both sides take the frame from ``cfg.frame`` in the cycle of their start
pulse, so ``cfg.frame`` must hold the new frame in that cycle. Pixels are
taken and output pixels accepted from the following cycle.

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
